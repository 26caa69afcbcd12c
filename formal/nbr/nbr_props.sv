module nbr_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] watch_word_i,
    input logic [31:0] ram_noise_i,
    input logic job_start_i,
    input logic job_end_i,
    input slp_nbr_req_t req_i
);

  logic req_ready;
  logic rsp_valid;
  logic [NbrFlagsW-1:0] rsp;
  logic idle;

  slp_nbr u_nbr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_start_i(job_start_i),
      .job_end_i  (job_end_i),
      .req_i      (req_i),
      .req_ready_o(req_ready),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .idle_o     (idle)
  );

  // start in reset, watched word held constant, the walk never reads and writes at once
  logic first_cycle_q = 1'b1;
  logic [7:0] watch_hold_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    watch_hold_q  <= watch_word_i;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_word_i == watch_hold_q);
    end
    assume (!(req_i.rd && req_i.wr));
  end

  // last flags written to both columns of the watched word
  logic req_any;
  logic take;
  logic watch_take;
  logic [1:0] shadow_valid_q;
  logic [1:0][NbrFlagsW-1:0] shadow_q;
  logic [1:0] shadow_valid_d;
  logic [1:0][NbrFlagsW-1:0] shadow_d;
  logic read_take_q;
  logic read_watch_q;
  logic read_odd_q;

  assign req_any = req_i.rd || req_i.wr;
  assign take = req_any && req_ready;
  assign watch_take = take && (req_i.col[8:1] == watch_word_i);

  always_comb begin
    shadow_valid_d = shadow_valid_q;
    shadow_d = shadow_q;
    if (watch_take && req_i.wr) begin
      shadow_valid_d[req_i.col[0]] = 1'b1;
      shadow_d[req_i.col[0]] = req_i.flags;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      shadow_q <= '0;
      read_take_q <= 1'b0;
      read_watch_q <= 1'b0;
      read_odd_q <= 1'b0;
    end else begin
      shadow_valid_q <= shadow_valid_d;
      shadow_q <= shadow_d;
      read_take_q <= take && req_i.rd;
      read_watch_q <= watch_take && req_i.rd;
      read_odd_q <= req_i.col[0];
    end
  end

  // memory port use and the macro's copy of the watched word
  logic ram_read;
  logic ram_write;
  logic ram_read_q;
  logic [7:0] ram_read_addr_q;
  logic [31:0] ram_word;
  logic ram_exact;

  assign ram_read = u_nbr.ram_req && !u_nbr.ram_we;
  assign ram_write = u_nbr.ram_req && u_nbr.ram_we;
  assign ram_word = u_nbr.u_ram.g_macro.g_256x32.u_macro.watch_data_q;
  assign ram_exact = u_nbr.u_ram.g_macro.g_256x32.u_macro.exact_q;

  always_ff @(posedge clk_i) begin
    ram_read_q <= ram_read;
    ram_read_addr_q <= u_nbr.ram_addr;
  end

  // cycles an unchanged request has waited
  logic req_wait_q;
  slp_nbr_req_t req_hold_q;
  logic [2:0] stall_q;

  always_ff @(posedge clk_i) begin
    req_wait_q <= rst_ni && req_any && !req_ready;
    req_hold_q <= req_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (!req_any || req_ready) begin
      stall_q <= '0;
    end else if (!req_wait_q || req_i != req_hold_q) begin
      stall_q <= 3'd1;
    end else if (stall_q != '1) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // requests come only inside a job, as the walk sends them
  logic job_active_q;
  logic in_protocol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q  <= 1'b0;
      in_protocol_q <= 1'b1;
    end else begin
      if (job_start_i) begin
        job_active_q <= 1'b1;
      end else if (job_end_i) begin
        job_active_q <= 1'b0;
      end
      if ((job_start_i && (job_active_q || job_end_i)) || (job_end_i && !job_active_q) ||
          (req_any && (!job_active_q || job_start_i || job_end_i))) begin
        in_protocol_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      // a read answers in the next cycle with the last flags written to its column
      assert (rsp_valid == read_take_q);
      if (read_watch_q && shadow_valid_q[read_odd_q]) begin
        assert (rsp == shadow_q[read_odd_q]);
      end

      // a write of the watched word carries the last flags of both columns
      if (ram_write && u_nbr.ram_addr == watch_word_i) begin
        if (shadow_valid_d[0]) begin
          assert (u_nbr.ram_wdata[10:0] == shadow_d[0]);
        end
        if (shadow_valid_d[1]) begin
          assert (u_nbr.ram_wdata[26:16] == shadow_d[1]);
        end
      end

      // a miss reads its word in the cycle it is taken, and a fill uses the read before it
      if (take && !u_nbr.hit) begin
        assert (ram_read && u_nbr.ram_addr == req_i.col[8:1]);
      end
      if (u_nbr.fill_q) begin
        assert (ram_read_q && ram_read_addr_q == u_nbr.fill_idx_q);
      end

      // inside a job a request held unchanged is taken within two cycles
      if (in_protocol_q) begin
        assert (stall_q <= 3'd2);
      end

      // auxiliary invariants: held word, fill and the memory copy
      if (u_nbr.held_q && u_nbr.word_idx_q == watch_word_i) begin
        if (shadow_valid_q[0]) begin
          assert (u_nbr.word_q[0] == shadow_q[0]);
        end
        if (shadow_valid_q[1]) begin
          assert (u_nbr.word_q[1] == shadow_q[1]);
        end
      end
      assert (!u_nbr.dirty_q || u_nbr.held_q);
      assert (!u_nbr.fill_q || !u_nbr.held_q);
      if (u_nbr.fill_q && u_nbr.fill_idx_q == watch_word_i) begin
        assert (ram_exact);
      end
      if (shadow_valid_q[1]) begin
        assert (ram_word[26:16] == shadow_q[1] ||
                (u_nbr.fill_q && u_nbr.fill_wr_q && u_nbr.fill_odd_q &&
                 u_nbr.fill_idx_q == watch_word_i && u_nbr.fill_flags_q == shadow_q[1]));
      end
      if (shadow_valid_q[0]) begin
        assert (ram_word[10:0] == shadow_q[0] ||
                (u_nbr.held_q && u_nbr.word_idx_q == watch_word_i && u_nbr.dirty_q) ||
                (u_nbr.fill_q && u_nbr.fill_wr_q && !u_nbr.fill_odd_q &&
                 u_nbr.fill_idx_q == watch_word_i && u_nbr.fill_flags_q == shadow_q[0]));
      end
      if (read_watch_q) begin
        assert (u_nbr.fill_q || u_nbr.rsp_valid_q);
        if (u_nbr.fill_q) begin
          assert (u_nbr.fill_idx_q == watch_word_i && u_nbr.fill_odd_q == read_odd_q);
        end else if (shadow_valid_q[read_odd_q]) begin
          assert (u_nbr.rsp_q == shadow_q[read_odd_q]);
        end
      end
    end
  end

  // reachability of the cases above
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      cover (read_watch_q && u_nbr.fill_q && shadow_valid_q == 2'b11);
      cover (read_watch_q && !u_nbr.fill_q && shadow_valid_q == 2'b11);
      cover (ram_write && u_nbr.ram_addr == watch_word_i && u_nbr.dirty_q &&
             shadow_valid_d == 2'b11);
      cover (in_protocol_q && stall_q == 3'd2);
      cover (u_nbr.flush_q && u_nbr.dirty_q && job_active_q);
    end
  end

endmodule
