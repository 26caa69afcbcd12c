module port_dec_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] watch_index_i,
    input logic syn_req_valid_i,
    input slp_syn_req_t syn_req_i,
    input logic syn_rsp_ready_i,
    input logic drain_i,
    input logic head_valid_i,
    input logic [JobTagW-1:0] head_tag_i,
    input logic job_start_i,
    input logic job_active_i,
    input slp_job_cfg_t job_cfg_i,
    input logic abort_i,
    input logic unit_ready_i,
    input logic snap_ready_i,
    input logic snap_busy_i,
    input logic avc_resid_ready_i,
    input logic hevc_resid_ready_i,
    input logic avc_done_valid_i,
    input logic avc_done_cbf_i,
    input logic [SbCountW-1:0] avc_done_sb_count_i,
    input logic hevc_done_valid_i,
    input logic hevc_done_cbf_i,
    input logic [SbCountW-1:0] hevc_done_sb_count_i,
    input logic rec_hdr_done_i,
    input logic rec_hdr_fits_i,
    input logic trail_done_i,
    input logic bin_req_ready_i,
    input slp_bin_res_t bin_res_i,
    input logic bin_res_valid_i,
    input slp_bin_req_t avc_bin_req_i,
    input logic avc_bin_req_valid_i,
    input slp_bin_req_t hevc_bin_req_i,
    input logic hevc_bin_req_valid_i,
    input logic eng_idle_i,
    input logic mem_wait_i,
    input logic eng_window_i,
    input logic eng_init_i,
    input logic init_wait_i,
    input logic init_fail_i
);

  // owed responses never exceed the input queue, reorder buffer and response register
  localparam int unsigned OwedMax = 11;

  // encodings of the port's job states
  localparam logic [2:0] PortIdle = 3'd0;
  localparam logic [2:0] PortStarting = 3'd1;
  localparam logic [2:0] PortFailed = 3'd4;

  logic syn_req_ready;
  logic syn_rsp_valid;
  slp_syn_rsp_t syn_rsp;
  logic idle;
  logic begin_job;
  logic job_end;
  slp_err_ev_t err;
  logic [15:0] blocks;
  logic wait_syn;
  slp_unit_t unit;
  logic unit_valid;
  logic snap_valid;
  slp_snap_e snap_kind;
  slp_resid_t resid;
  logic avc_resid_valid;
  logic hevc_resid_valid;
  logic trail_check;
  slp_bin_req_t bin_req;
  logic bin_req_valid;
  logic avc_bin_req_ready;
  logic hevc_bin_req_ready;
  slp_stall_t stall_cause;
  logic [6:0] stall_bits;
  logic snap_offer_q;

  assign stall_bits = stall_cause;

  slp_port_dec u_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .syn_req_valid_i     (syn_req_valid_i),
      .syn_req_ready_o     (syn_req_ready),
      .syn_req_i           (syn_req_i),
      .syn_rsp_valid_o     (syn_rsp_valid),
      .syn_rsp_ready_i     (syn_rsp_ready_i),
      .syn_rsp_o           (syn_rsp),
      .drain_i             (drain_i),
      .idle_o              (idle),
      .head_valid_i        (head_valid_i),
      .head_tag_i          (head_tag_i),
      .begin_o             (begin_job),
      .job_start_i         (job_start_i),
      .job_active_i        (job_active_i),
      .job_cfg_i           (job_cfg_i),
      .abort_i             (abort_i),
      .job_end_o           (job_end),
      .err_o               (err),
      .blocks_o            (blocks),
      .wait_o              (wait_syn),
      .unit_o              (unit),
      .unit_valid_o        (unit_valid),
      .unit_ready_i        (unit_ready_i),
      .snap_valid_o        (snap_valid),
      .snap_kind_o         (snap_kind),
      .snap_ready_i        (snap_ready_i),
      .snap_busy_i         (snap_busy_i),
      .resid_o             (resid),
      .avc_resid_valid_o   (avc_resid_valid),
      .avc_resid_ready_i   (avc_resid_ready_i),
      .hevc_resid_valid_o  (hevc_resid_valid),
      .hevc_resid_ready_i  (hevc_resid_ready_i),
      .avc_done_valid_i    (avc_done_valid_i),
      .avc_done_cbf_i      (avc_done_cbf_i),
      .avc_done_sb_count_i (avc_done_sb_count_i),
      .hevc_done_valid_i   (hevc_done_valid_i),
      .hevc_done_cbf_i     (hevc_done_cbf_i),
      .hevc_done_sb_count_i(hevc_done_sb_count_i),
      .rec_hdr_done_i      (rec_hdr_done_i),
      .rec_hdr_fits_i      (rec_hdr_fits_i),
      .trail_check_o       (trail_check),
      .trail_done_i        (trail_done_i),
      .bin_req_o           (bin_req),
      .bin_req_valid_o     (bin_req_valid),
      .bin_req_ready_i     (bin_req_ready_i),
      .bin_res_i           (bin_res_i),
      .bin_res_valid_i     (bin_res_valid_i),
      .avc_bin_req_i       (avc_bin_req_i),
      .avc_bin_req_valid_i (avc_bin_req_valid_i),
      .avc_bin_req_ready_o (avc_bin_req_ready),
      .hevc_bin_req_i      (hevc_bin_req_i),
      .hevc_bin_req_valid_i(hevc_bin_req_valid_i),
      .hevc_bin_req_ready_o(hevc_bin_req_ready),
      .eng_idle_i          (eng_idle_i),
      .mem_wait_i          (mem_wait_i),
      .eng_window_i        (eng_window_i),
      .eng_init_i          (eng_init_i),
      .init_wait_i         (init_wait_i),
      .init_fail_i         (init_fail_i),
      .stall_cause_o       (stall_cause)
  );

  // handshakes seen at the ports
  logic req_take;
  logic rsp_take;
  logic avc_take;
  logic hevc_take;
  logic walk_take;
  logic own_take;

  assign req_take = syn_req_valid_i && syn_req_ready;
  assign rsp_take = syn_rsp_valid && syn_rsp_ready_i;
  assign avc_take = avc_bin_req_valid_i && avc_bin_req_ready;
  assign hevc_take = hevc_bin_req_valid_i && hevc_bin_req_ready;
  assign walk_take = (avc_take || hevc_take) && !abort_i;
  assign own_take = bin_req_valid && bin_req_ready_i && !abort_i && !avc_take && !hevc_take;

  // start in reset, watched index held constant
  logic first_cycle_q = 1'b1;
  logic [3:0] watch_hold_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    watch_hold_q  <= watch_index_i;
  end

  // neighbor state: job sequencer, soft reset, error unit and engine
  logic begin_taken_q;
  logic drain_q;
  logic drain_low_seen_q;
  logic abort_q;
  logic job_start_q;
  logic aborted_q;
  logic [3:0] own_out_q;
  logic [3:0] walk_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begin_taken_q <= 1'b0;
      drain_q <= 1'b0;
      drain_low_seen_q <= 1'b0;
      abort_q <= 1'b0;
      job_start_q <= 1'b0;
      aborted_q <= 1'b0;
      own_out_q <= '0;
      walk_out_q <= '0;
    end else begin
      begin_taken_q <= begin_job && head_valid_i;
      drain_q <= drain_i;
      drain_low_seen_q <= drain_low_seen_q || !drain_i;
      abort_q <= abort_i;
      job_start_q <= job_start_i;

      if (job_start_i) begin
        aborted_q <= 1'b0;
      end else if (abort_i) begin
        aborted_q <= 1'b1;
      end

      // results return in order, so the oldest outstanding requester owns each one
      if (job_start_i || abort_i) begin
        own_out_q  <= '0;
        walk_out_q <= '0;
      end else begin
        own_out_q  <= own_out_q + 4'(own_take) - 4'(bin_res_valid_i && own_out_q != '0);
        walk_out_q <= walk_out_q + 4'(walk_take) - 4'(bin_res_valid_i && own_out_q == '0);
      end
    end
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_index_i == watch_hold_q);
    end

    if (rst_ni) begin
      // a job starts one cycle after a begin that met an offered head
      assume (job_start_i == begin_taken_q);

      // a drain stays high until the engine reset, and may still be high just after it
      if (drain_q && drain_low_seen_q) begin
        assume (drain_i);
      end

      // abort stays high until the next job start
      if (abort_q && !job_start_q) begin
        assume (abort_i);
      end

      // the engine answers accepted requests only and holds at most three
      if (bin_res_valid_i) begin
        assume (own_out_q != '0 || walk_out_q != '0);
      end
      if (bin_req_ready_i && !abort_i) begin
        assume (4'(own_out_q + walk_out_q) <= 4'd2);
      end

`ifdef EXCLUDE_START_DRAIN
      // no soft reset while the begin handshake is in flight
      if (u_port.u_front.state_q == PortStarting) begin
        assume (!drain_i);
      end
`endif
    end
  end

  // request and response counters, watched request
  logic [3:0] req_count_q;
  logic [3:0] rsp_count_q;
  logic watch_valid_q;
  slp_syn_op_e watch_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
      rsp_count_q <= '0;
      watch_valid_q <= 1'b0;
      watch_op_q <= SynBegin;
    end else begin
      if (req_take) begin
        req_count_q <= req_count_q + 1'b1;
        if (req_count_q == watch_index_i) begin
          watch_valid_q <= 1'b1;
          watch_op_q <= syn_req_i.op;
        end
      end
      if (rsp_take) begin
        rsp_count_q <= rsp_count_q + 1'b1;
      end
    end
  end

  logic [3:0] owed;

  assign owed = req_count_q - rsp_count_q;

  // position of the watched request among the owed ones, oldest first
  logic [3:0] out_count;
  logic [3:0] starting;
  logic [3:0] watch_pos;
  logic [3:0] rob_pos;
  logic [3:0] in_pos;
  slp_syn_op_e watch_place_op;
  slp_syn_req_t in_entry;
  slp_syn_op_e in_op;

  assign in_entry =
      u_port.u_front.u_in_fifo.mem_q[1'(u_port.u_front.u_in_fifo.rd_ptr_q + in_pos)];
  assign in_op = in_entry.op;

  assign out_count = 4'(u_port.u_front.u_rob.rsp_valid_q);
  assign starting = 4'(u_port.u_front.state_q == PortStarting);
  assign watch_pos = watch_index_i - rsp_count_q;
  assign rob_pos = watch_pos - out_count;
  assign in_pos = rob_pos - u_port.u_front.u_rob.rob_count_q - starting;

  always_comb begin
    if (watch_pos < out_count) begin
      watch_place_op = u_port.u_front.u_rob.rsp_q.op;
    end else if (rob_pos < u_port.u_front.u_rob.rob_count_q) begin
      watch_place_op = u_port.u_front.u_rob.rob_q[3'(u_port.u_front.u_rob.rob_rd_q + rob_pos)].op;
    end else if (rob_pos < 4'(u_port.u_front.u_rob.rob_count_q + starting)) begin
      watch_place_op = SynBegin;
    end else begin
      watch_place_op = in_op;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      // a response only for an owed request, and none forgotten in a drain
      assert (owed <= 4'(OwedMax));
      if (syn_rsp_valid) begin
        assert (owed != '0);
      end
      if (idle && drain_i) begin
        assert (owed == '0);
      end

      // the watched request gets its own response, in request order
      if (rsp_take && rsp_count_q == watch_index_i) begin
        assert (watch_valid_q);
        assert (syn_rsp.op == watch_op_q);
      end

      // engine requests come from one requester at a time
      assert (!(avc_take && hevc_take));
      if (own_take) begin
        assert (walk_out_q == '0);
      end
      if (walk_take) begin
        assert (own_out_q == '0);
        assert (bin_req_valid);
        assert (bin_req == (avc_take ? avc_bin_req_i : hevc_bin_req_i));
      end

      // a snapshot offer holds until taken, unless an abort or drain withdraws it, and nothing
      // is issued from the offer until the copy is done
      if (snap_offer_q) begin
        assert (snap_valid || abort_i || drain_i);
      end
      if (u_port.u_front.u_snap.phase_q != '0) begin
        assert (!own_take && !walk_take);
      end

      // one stall cause per cycle of a job, none outside
      if (job_active_i) begin
        assert (stall_cause != '0);
        assert ((stall_bits & (stall_bits - 7'd1)) == '0);
      end else begin
        assert (stall_cause == '0);
      end

      // auxiliary invariants: queue pointers and counts
      assert (u_port.u_front.u_rob.rob_count_q <= 4'd8);
      assert (u_port.u_front.u_rob.rob_wr_q ==
              3'(u_port.u_front.u_rob.rob_rd_q + u_port.u_front.u_rob.rob_count_q));
      assert (u_port.u_front.u_in_fifo.count_q <= 2'd2);
      assert (u_port.u_front.u_in_fifo.wr_ptr_q ==
              1'(u_port.u_front.u_in_fifo.rd_ptr_q + u_port.u_front.u_in_fifo.count_q));
      assert (owed == 4'(out_count + u_port.u_front.u_rob.rob_count_q + starting +
                         u_port.u_front.u_in_fifo.count_q));
      if (u_port.u_front.state_q == PortStarting) begin
        assert (u_port.u_front.u_rob.rob_count_q <= 4'd7);
      end
      assert (u_port.u_front.state_q <= PortFailed);
      if (u_port.u_front.more_groups_q) begin
        assert (u_port.u_front.resid_open_q == '0);
      end

      // auxiliary invariants: where the watched request waits
      if (watch_pos < owed) begin
        assert (watch_valid_q);
        assert (watch_place_op == watch_op_q);
      end

      // auxiliary invariants: a drain held since reset leaves the port without a job
      if (!drain_low_seen_q) begin
        assert (u_port.u_front.state_q == PortIdle && u_port.outstanding_q == '0);
      end

      // auxiliary invariants: engine ownership
      assert (6'(own_out_q) + 6'(walk_out_q) <= u_port.outstanding_q);
      assert (u_port.outstanding_q <= 6'd4);
      assert (4'(own_out_q + walk_out_q) <= 4'd3);
      assert (!aborted_q || abort_q);
      if (!aborted_q) begin
        assert (6'(own_out_q) + 6'(walk_out_q) == u_port.outstanding_q);
      end
      if (!u_port.owner_walk_q) begin
        assert (walk_out_q == '0);
      end else begin
        assert (own_out_q == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_offer_q <= 1'b0;
    end else begin
      snap_offer_q <= snap_valid && !snap_ready_i;
    end
  end

  // reachability of the cases above
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      cover (rsp_take && rsp_count_q == watch_index_i && syn_rsp.op == SynBypass &&
             syn_rsp.status == RspOk && watch_index_i == 4'd2);
      cover (rsp_take && rsp_count_q == watch_index_i && syn_rsp.op == SynResidual &&
             syn_rsp.status == RspOk);
      cover (walk_take && own_out_q == '0 && u_port.owner_walk_q == 1'b0);
      cover (own_take && u_port.owner_walk_q);
      cover (job_end && !aborted_q);
      cover (owed == 4'(OwedMax));
      cover (rsp_take && syn_rsp.op == SynSnapshot && syn_rsp.status == RspOk);
    end
  end

endmodule
