module slp_port_dec
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic syn_req_valid_i,
    output logic syn_req_ready_o,
    input slp_syn_req_t syn_req_i,
    output logic syn_rsp_valid_o,
    input logic syn_rsp_ready_i,
    output slp_syn_rsp_t syn_rsp_o,
    input logic drain_i,
    output logic idle_o,
    input logic head_valid_i,
    input logic [JobTagW-1:0] head_tag_i,
    output logic begin_o,
    input logic job_start_i,
    input logic job_active_i,
    input slp_job_cfg_t job_cfg_i,
    input logic abort_i,
    output logic job_end_o,
    output slp_err_ev_t err_o,
    output logic [15:0] blocks_o,
    output logic block_o,
    output logic wait_o,
    output slp_unit_t unit_o,
    output logic unit_valid_o,
    input logic unit_ready_i,
    output logic snap_valid_o,
    output slp_snap_e snap_kind_o,
    input logic snap_ready_i,
    input logic snap_busy_i,
    output slp_resid_t resid_o,
    output logic avc_resid_valid_o,
    input logic avc_resid_ready_i,
    output logic hevc_resid_valid_o,
    input logic hevc_resid_ready_i,
    input logic avc_done_valid_i,
    input logic avc_done_cbf_i,
    input logic [SbCountW-1:0] avc_done_sb_count_i,
    input logic hevc_done_valid_i,
    input logic hevc_done_cbf_i,
    input logic [SbCountW-1:0] hevc_done_sb_count_i,
    input logic rec_hdr_done_i,
    input logic rec_hdr_fits_i,
    output logic trail_check_o,
    input logic trail_done_i,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input slp_bin_res_t bin_res_i,
    input logic bin_res_valid_i,
    input slp_bin_req_t avc_bin_req_i,
    input logic avc_bin_req_valid_i,
    output logic avc_bin_req_ready_o,
    input slp_bin_req_t hevc_bin_req_i,
    input logic hevc_bin_req_valid_i,
    output logic hevc_bin_req_ready_o,
    input logic eng_idle_i,
    input logic walk_idle_i,
    input logic mem_wait_i,
    input logic eng_window_i,
    input logic eng_init_i,
    input logic init_wait_i,
    input logic init_fail_i,
    output slp_stall_t stall_cause_o

);

  `include "slp_assert.svh"

  localparam int unsigned RobDepth = 8;
  localparam int unsigned RobW = $clog2(RobDepth);
  localparam int unsigned RobCountW = $clog2(RobDepth + 1);
  localparam int unsigned OutstandingW = 6;

  // what a result needs of its own request, beside the reorder buffer entry
  typedef struct packed {
    slp_term_e term;
    logic save_end;
    logic [1:0] group;
    logic [1:0] group_last;
  } own_info_t;

  typedef struct packed {
    slp_syn_op_e op;
    logic done;
    slp_rsp_status_e status;
    logic [15:0] value;
    slp_term_e term;
    logic save_end;
    logic [1:0] group;
    logic [1:0] group_last;
  } own_entry_t;

  slp_syn_req_t in_req;
  logic running;
  logic kill;
  logic more_groups;
  logic [4:0] group_count;
  logic own_issue;
  logic own_new;
  logic own_accept;
  logic walk_accept;
  logic [RobW-1:0] rob_wr_idx;
  slp_syn_op_e update_op;
  logic [15:0] update_value;
  slp_bin_req_t own_req;

  // engine ownership: results return in order, so only one requester has results in flight
  logic owner_walk_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic term_wait_q;
  logic trail_q;
  logic trail_d;
  logic trail_now;
  logic rec_open;
  logic segment_ends;
  logic save_start;
  logic save_done;
  own_info_t own_info_q[RobDepth];
  own_entry_t entry;
  slp_err_ev_t fail_ev;

  // results of own requests
  logic own_result;
  logic result_idx_valid;
  logic result_idx_pop;
  logic [RobW-1:0] result_idx;
  logic unused_result_idx_ready;
  logic [RobCountW-1:0] unused_result_idx_count;
  logic unused_req;

  // Own bins and snapshots also wait until every earlier block has passed its record check, so
  // that an overflow fails the job before a later request is carried out.
  logic own_ok;
  logic settled;

  assign own_ok  = (!owner_walk_q || outstanding_q == '0) && !rec_open;
  assign settled = (outstanding_q == '0) && !rec_open;

  slp_port_front #(
      .BinReqW    ($bits(slp_bin_req_t)),
      .RecordCheck(1'b1)
  ) u_front (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .syn_req_valid_i     (syn_req_valid_i),
      .syn_req_ready_o     (syn_req_ready_o),
      .syn_req_i           (syn_req_i),
      .syn_rsp_valid_o     (syn_rsp_valid_o),
      .syn_rsp_ready_i     (syn_rsp_ready_i),
      .syn_rsp_o           (syn_rsp_o),
      .drain_i             (drain_i),
      .idle_o              (idle_o),
      .head_valid_i        (head_valid_i),
      .head_tag_i          (head_tag_i),
      .begin_o             (begin_o),
      .job_start_i         (job_start_i),
      .job_active_i        (job_active_i),
      .job_cfg_i           (job_cfg_i),
      .abort_i             (abort_i),
      .job_end_o           (job_end_o),
      .err_o               (err_o),
      .blocks_o            (blocks_o),
      .block_o             (block_o),
      .wait_o              (wait_o),
      .unit_o              (unit_o),
      .unit_valid_o        (unit_valid_o),
      .unit_ready_i        (unit_ready_i),
      .snap_valid_o        (snap_valid_o),
      .snap_kind_o         (snap_kind_o),
      .snap_ready_i        (snap_ready_i),
      .snap_busy_i         (snap_busy_i),
      .resid_o             (resid_o),
      .avc_resid_valid_o   (avc_resid_valid_o),
      .avc_resid_ready_i   (avc_resid_ready_i),
      .hevc_resid_valid_o  (hevc_resid_valid_o),
      .hevc_resid_ready_i  (hevc_resid_ready_i),
      .avc_done_valid_i    (avc_done_valid_i),
      .avc_done_cbf_i      (avc_done_cbf_i),
      .avc_done_sb_count_i (avc_done_sb_count_i),
      .hevc_done_valid_i   (hevc_done_valid_i),
      .hevc_done_cbf_i     (hevc_done_cbf_i),
      .hevc_done_sb_count_i(hevc_done_sb_count_i),
      .rec_hdr_done_i      (rec_hdr_done_i),
      .rec_hdr_fits_i      (rec_hdr_fits_i),
      .rec_open_o          (rec_open),
      .bin_req_o           (bin_req_o),
      .bin_req_valid_o     (bin_req_valid_o),
      .bin_req_ready_i     (bin_req_ready_i),
      .avc_bin_req_i       (avc_bin_req_i),
      .avc_bin_req_valid_i (avc_bin_req_valid_i),
      .avc_bin_req_ready_o (avc_bin_req_ready_o),
      .hevc_bin_req_i      (hevc_bin_req_i),
      .hevc_bin_req_valid_i(hevc_bin_req_valid_i),
      .hevc_bin_req_ready_o(hevc_bin_req_ready_o),
      .eng_idle_i          (eng_idle_i),
      .walk_idle_i         (walk_idle_i),
      .mem_wait_i          (mem_wait_i),
      .eng_window_i        (eng_window_i),
      .eng_init_i          (eng_init_i),
      .init_wait_i         (init_wait_i),
      .init_fail_i         (init_fail_i),
      .stall_cause_o       (stall_cause_o),
      .in_req_o            (in_req),
      .running_o           (running),
      .kill_o              (kill),
      .more_groups_o       (more_groups),
      .group_count_o       (group_count),
      .own_ok_i            (own_ok),
      .own_req_i           (own_req),
      .own_issue_o         (own_issue),
      .own_new_o           (own_new),
      .issue_done_i        (1'b0),
      .issue_value_i       (16'd0),
      .hold_i              (term_wait_q),
      .bad_term_i          (1'b0),
      .settled_i           (settled),
      .save_first_i        (1'b0),
      .save_start_i        (save_start),
      .save_idx_i          (result_idx),
      .save_done_o         (save_done),
      .walk_ok_i           (owner_walk_q || outstanding_q == '0),
      .walk_accept_o       (walk_accept),
      .rob_wr_o            (rob_wr_idx),
      .update_valid_i      (own_result),
      .update_idx_i        (result_idx),
      .update_done_i       (entry.done),
      .update_status_i     (entry.status),
      .update_value_i      (entry.value),
      .update_op_o         (update_op),
      .update_value_o      (update_value),
      .end_valid_i         (trail_now),
      .end_idx_i           (result_idx),
      .finish_i            (trail_done_i),
      .fail_i              (fail_ev)
  );

  assign own_accept = own_issue && bin_req_ready_i;

  // own bin request
  always_comb begin
    own_req = '0;
    own_req.cond = CondAlways;
    own_req.sel = SelNone;
    own_req.ctx_a[0] = in_req.ctx;
    own_req.ctx_a[1] = in_req.ctx;
    own_req.next = {4{NextNone}};
    own_req.term = in_req.term;
    own_req.raw_count = in_req.count;
    own_req.raw_align = in_req.align;
    own_req.raw_reinit = in_req.reinit;
    own_req.count = (group_count > 5'd4) ? 3'd4 : group_count[2:0];
    for (int p = 0; p < 16; p++) begin
      own_req.commit[p] = own_req.count;
    end
    if (more_groups) begin
      own_req.kind = BinBypass;
    end else begin
      case (in_req.op)
        SynBypass: own_req.kind = BinBypass;
        SynTerminate: own_req.kind = BinTerminate;
        SynRaw: own_req.kind = BinRaw;
        default: own_req.kind = BinRegular;
      endcase
    end
  end

  assign own_result = bin_res_valid_i && !owner_walk_q && (outstanding_q != '0) && running &&
      !drain_i && result_idx_valid;

  // result of the oldest own request
  always_comb begin
    logic [3:0] count_mask;
    logic [3:0] result_bins;

    entry.op = update_op;
    entry.done = 1'b0;
    entry.status = RspOk;
    entry.value = update_value;
    entry.term = own_info_q[result_idx].term;
    entry.save_end = own_info_q[result_idx].save_end;
    entry.group = own_info_q[result_idx].group;
    entry.group_last = own_info_q[result_idx].group_last;
    trail_now = 1'b0;
    segment_ends = 1'b0;
    save_start = 1'b0;
    fail_ev = '0;
    count_mask = 4'((5'd1 << bin_res_i.count) - 5'd1);
    result_bins = bin_res_i.value[3:0] & count_mask;
    if (own_result) begin
      unique case (entry.op)
        SynBypass: begin
          entry.value[4*entry.group+:4] = result_bins;
          entry.done = (entry.group == entry.group_last);
          entry.group = entry.group + 2'd1;
        end
        SynTerminate: begin
          entry.value = {15'd0, bin_res_i.value[0]};
          entry.done  = 1'b1;
          if (entry.term != TermPcm && bin_res_i.value[0]) begin
            // a segment end with save_end stores the dependent-slice set before the trailing check
            entry.done   = 1'b0;
            segment_ends = 1'b1;
            if (entry.term == TermEndOfSlice && entry.save_end) begin
              if (job_cfg_i.save_en[SnapDep]) begin
                save_start = 1'b1;
              end else begin
                entry.done = 1'b1;
                entry.status = RspAborted;
                fail_ev = '{valid: 1'b1, code: ErrSnapshotInvalid};
              end
            end else begin
              trail_now = 1'b1;
            end
          end else if (entry.term == TermMustEnd) begin
            entry.status = RspAborted;
            fail_ev = '{valid: 1'b1, code: ErrTermValue};
          end
        end
        SynRaw: begin
          entry.value = bin_res_i.value;
          entry.done  = 1'b1;
        end
        default: begin
          entry.value = {15'd0, bin_res_i.value[0]};
          entry.done  = 1'b1;
        end
      endcase
    end
    result_idx_pop = own_result && (entry.done || segment_ends);
  end

  assign trail_d = trail_now || save_done;

  // the oldest own request still owed a result
  slp_fifo #(
      .PushUnchecked(1'b1),
      .Width(RobW),
      .Depth(RobDepth)
  ) u_result_idx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill || job_start_i),
      .push_valid_i(own_new),
      .push_ready_o(unused_result_idx_ready),
      .push_data_i (rob_wr_idx),
      .pop_valid_o (result_idx_valid),
      .pop_ready_i (result_idx_pop),
      .pop_data_o  (result_idx),
      .count_o     (unused_result_idx_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RobDepth; i++) begin
        own_info_q[i] <= '0;
      end
      owner_walk_q <= 1'b0;
      outstanding_q <= '0;
      term_wait_q <= 1'b0;
      trail_q <= 1'b0;
    end else begin
      trail_q <= trail_d && !kill;

      if (own_new) begin
        own_info_q[rob_wr_idx].term <= in_req.term;
        own_info_q[rob_wr_idx].save_end <= in_req.save_end;
        own_info_q[rob_wr_idx].group <= 2'd0;
        own_info_q[rob_wr_idx].group_last <=
            2'(((in_req.op == SynBypass) ? in_req.count - 5'd1 : 5'd0) >> 2);
      end
      if (own_result) begin
        own_info_q[result_idx].group <= entry.group;
      end

      if (own_new) begin
        term_wait_q <= (in_req.op == SynTerminate) && (in_req.term != TermPcm);
      end
      if (own_result && entry.op == SynTerminate && entry.term != TermPcm) begin
        term_wait_q <= 1'b0;
      end
      if ((kill && !drain_i) || job_start_i) begin
        term_wait_q <= 1'b0;
      end

      if (own_accept) begin
        owner_walk_q <= 1'b0;
      end else if (walk_accept) begin
        owner_walk_q <= 1'b1;
      end

      if (job_start_i) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + OutstandingW'(own_accept || walk_accept) -
            OutstandingW'(bin_res_valid_i && outstanding_q != '0);
      end
    end
  end

  assign trail_check_o = trail_q;
  assign unused_req = ^{in_req.tag, in_req.value, in_req.unit, in_req.resid, in_req.abort_code,
                        in_req.snap, in_req.save_end};

  // checks
  slp_bin_req_t bin_req_used;

  // a later bypass group carries the context, terminate and raw fields of the next request,
  // which the engine ignores, so they are left out of the payload check
  always_comb begin
    bin_req_used = bin_req_o;
    if (bin_req_o.kind == BinBypass) begin
      bin_req_used.ctx_a = '0;
      bin_req_used.next = {4{NextNone}};
      bin_req_used.ctx_b = '0;
      bin_req_used.term = slp_term_e'(0);
      bin_req_used.raw_count = '0;
      bin_req_used.raw_align = 1'b0;
      bin_req_used.raw_reinit = 1'b0;
    end
  end

  `SLP_ASSERT(bin_req_stable, bin_req_valid_o && !bin_req_ready_i && running |=> $stable
                              (bin_req_used) || !bin_req_valid_o)
  `SLP_ASSERT(
      own_result_has_entry,
      bin_res_valid_i && !owner_walk_q && outstanding_q != '0 && running && !drain_i |-> result_idx_valid)
  `SLP_ASSERT(own_result_not_dropped, own_result |-> !bin_res_i.dropped)
  `SLP_ASSERT(result_expected, bin_res_valid_i && running |-> outstanding_q != '0)
  `SLP_ASSERT(outstanding_no_wrap, outstanding_q != '1)

endmodule
