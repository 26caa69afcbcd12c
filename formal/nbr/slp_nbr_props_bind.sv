module slp_nbr_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic job_end_i,
    input slp_nbr_req_t req_i,
    input logic req_ready_o,
    input logic rsp_valid_o,
    input logic [NbrFlagsW-1:0] rsp_o,
    input logic ram_req,
    input logic ram_we,
    input logic [7:0] ram_addr,
    input logic [31:0] ram_wdata,
    input logic hit,
    input logic fill_q,
    input logic [7:0] fill_idx_q
);

  logic req_any;
  logic take;

  assign req_any = req_i.rd || req_i.wr;
  assign take = req_any && req_ready_o;

  // last flags written to every column
  logic [NbrFlagsW-1:0] shadow_q[NbrCols];
  logic [NbrCols-1:0] shadow_valid_q;
  logic read_take_q;
  logic [8:0] read_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      read_take_q <= 1'b0;
      read_col_q <= '0;
    end else begin
      if (take && req_i.wr) begin
        shadow_q[req_i.col] <= req_i.flags;
        shadow_valid_q[req_i.col] <= 1'b1;
      end
      read_take_q <= take && req_i.rd;
      read_col_q  <= req_i.col;
    end
  end

  // the flags a memory write must carry, with the write taken in the same cycle
  logic [1:0][NbrFlagsW-1:0] word_expect;
  logic [1:0] word_known;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      word_expect[h] = shadow_q[{ram_addr, 1'(h)}];
      word_known[h] = shadow_valid_q[{ram_addr, 1'(h)}];
      if (take && req_i.wr && req_i.col == {ram_addr, 1'(h)}) begin
        word_expect[h] = req_i.flags;
        word_known[h] = 1'b1;
      end
    end
  end

  // cycles an unchanged request has waited, and whether requests stay inside jobs
  int unsigned stall_q;
  logic job_active_q;
  logic in_protocol_q;
  logic req_wait_q;
  slp_nbr_req_t req_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 0;
      job_active_q <= 1'b0;
      in_protocol_q <= 1'b1;
      req_wait_q <= 1'b0;
      req_hold_q <= '0;
    end else begin
      if (!req_any || req_ready_o) begin
        stall_q <= 0;
      end else if (!req_wait_q || req_i != req_hold_q) begin
        stall_q <= 1;
      end else begin
        stall_q <= stall_q + 1;
      end
      if (job_start_i) begin
        job_active_q <= 1'b1;
      end else if (job_end_i) begin
        job_active_q <= 1'b0;
      end
      if ((job_start_i && (job_active_q || job_end_i)) || (job_end_i && !job_active_q) ||
          (req_any && (!job_active_q || job_start_i || job_end_i))) begin
        in_protocol_q <= 1'b0;
      end
      req_wait_q <= req_any && !req_ready_o;
      req_hold_q <= req_i;
    end
  end

  // a read answers in the next cycle with the last flags written to its column
  read_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o == read_take_q)
  else $error("%m: read_answered");

  read_last_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_take_q && shadow_valid_q[read_col_q] |-> rsp_o == shadow_q[read_col_q])
  else $error("%m: read_last_written");

  // a memory write carries the last flags of both columns of its word
  write_even_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_req && ram_we && word_known[0] |-> ram_wdata[10:0] == word_expect[0])
  else $error("%m: write_even_half");

  write_odd_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_req && ram_we && word_known[1] |-> ram_wdata[26:16] == word_expect[1])
  else $error("%m: write_odd_half");

  // a miss reads its word in the cycle it is taken, and a fill uses the read before it
  miss_reads_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && !hit |-> ram_req && !ram_we && ram_addr == req_i.col[8:1])
  else $error("%m: miss_reads_word");

  fill_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_q |-> $past(ram_req && !ram_we) && $past(ram_addr) == fill_idx_q)
  else $error("%m: fill_after_read");

  // inside a job a request held unchanged is taken within two cycles
  taken_within_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_protocol_q |-> stall_q <= 2)
  else $error("%m: taken_within_two");

  // walk contract the proof assumes
  one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_i.rd && req_i.wr))
  else $error("%m: one_op");

endmodule

`ifndef SLP_GATES
bind slp_nbr slp_nbr_props u_nbr_props (.*);
`endif
