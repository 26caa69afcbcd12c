module slp_port_enc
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
    output slp_enc_bin_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input slp_enc_bin_t avc_bin_req_i,
    input logic avc_bin_req_valid_i,
    output logic avc_bin_req_ready_o,
    input slp_enc_bin_t hevc_bin_req_i,
    input logic hevc_bin_req_valid_i,
    output logic hevc_bin_req_ready_o,
    input logic bits_done_i,
    input logic eng_idle_i,
    input logic walk_idle_i,
    input logic arith_idle_i,
    input logic mem_wait_i,
    input logic eng_window_i,
    output slp_stall_t stall_cause_o

);

  `include "slp_assert.svh"

  localparam int unsigned RobDepth = 8;
  localparam int unsigned RobW = $clog2(RobDepth);

  slp_syn_req_t in_req;
  logic more_groups;
  logic [4:0] group_count;
  logic own_issue;
  logic own_new;
  logic [RobW-1:0] rob_wr_idx;
  slp_syn_op_e unused_update_op;
  logic [15:0] update_value;
  slp_enc_bin_t own_req;
  logic unused_running;
  logic unused_kill;
  logic unused_walk_accept;
  logic unused_req;

  // later bypass groups of a request already taken from the input
  logic [15:0] later_value_q;
  logic [RobW-1:0] later_idx_q;
  logic later_last;

  logic bypass_long;
  logic term_ends;
  logic term_zero;
  logic term_save;
  logic unused_save_done;
  logic unused_rec_open;
  logic [3:0] group_value;
  logic [15:0] echo_value;

  slp_port_front #(
      .BinReqW($bits(slp_enc_bin_t))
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
      .rec_hdr_done_i      (1'b0),
      .rec_hdr_fits_i      (1'b0),
      .rec_open_o          (unused_rec_open),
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
      .eng_init_i          (1'b0),
      .init_wait_i         (1'b0),
      .init_fail_i         (1'b0),
      .stall_cause_o       (stall_cause_o),
      .in_req_o            (in_req),
      .running_o           (unused_running),
      .kill_o              (unused_kill),
      .more_groups_o       (more_groups),
      .group_count_o       (group_count),
      .own_ok_i            (1'b1),
      .own_req_i           (own_req),
      .own_issue_o         (own_issue),
      .own_new_o           (own_new),
      .issue_done_i        (!bypass_long && !term_ends),
      .issue_value_i       (echo_value),
      .hold_i              (1'b0),
      .bad_term_i          (term_zero),
      .settled_i           (arith_idle_i),
      .save_first_i        (term_save),
      .save_start_i        (1'b0),
      .save_idx_i          ('0),
      .save_done_o         (unused_save_done),
      .walk_ok_i           (1'b1),
      .walk_accept_o       (unused_walk_accept),
      .rob_wr_o            (rob_wr_idx),
      .update_valid_i      (later_last),
      .update_idx_i        (later_idx_q),
      .update_done_i       (1'b1),
      .update_status_i     (RspOk),
      .update_value_i      (update_value),
      .update_op_o         (unused_update_op),
      .update_value_o      (update_value),
      .end_valid_i         (own_new && term_ends),
      .end_idx_i           (rob_wr_idx),
      .finish_i            (bits_done_i),
      .fail_i              ('0)
  );

  assign bypass_long = (in_req.op == SynBypass) && (in_req.count > 5'd4);
  assign term_ends = (in_req.op == SynTerminate) && (in_req.term != TermPcm) && in_req.value[0];
  assign term_save = term_ends && (in_req.term == TermEndOfSlice) && in_req.save_end;
  assign term_zero = (in_req.op == SynTerminate) && (in_req.term == TermMustEnd) && !in_req.value[0];
  assign group_value = more_groups ? later_value_q[3:0] : in_req.value[3:0];
  assign later_last = more_groups && own_issue && bin_req_ready_i && (group_count <= 5'd4);

  // the response repeats the bins that were coded
  always_comb begin
    logic [4:0] bin_count;
    bin_count = (in_req.op == SynBypass || in_req.op == SynRaw) ? in_req.count : 5'd1;
    echo_value = in_req.value &
        ((bin_count >= 5'd16) ? 16'hFFFF : 16'((17'd1 << bin_count) - 17'd1));
  end

  // own bin request
  always_comb begin
    own_req = '0;
    own_req.ctx[0] = in_req.ctx;
    own_req.ctx[1] = in_req.ctx;
    own_req.term = in_req.term;
    own_req.raw_align = in_req.align;
    own_req.raw_reinit = in_req.reinit;
    if (more_groups || in_req.op == SynBypass) begin
      own_req.kind  = BinBypass;
      own_req.count = (group_count > 5'd4) ? 5'd4 : group_count;
      own_req.value = {12'd0, group_value & 4'((5'd1 << own_req.count) - 5'd1)};
    end else begin
      unique case (in_req.op)
        SynTerminate: begin
          own_req.kind  = BinTerminate;
          own_req.count = 5'd1;
          own_req.value = {15'd0, in_req.value[0]};
        end
        SynRaw: begin
          own_req.kind  = BinRaw;
          own_req.count = in_req.count;
          own_req.value = echo_value;
        end
        default: begin
          own_req.kind  = BinRegular;
          own_req.count = 5'd1;
          own_req.value = {15'd0, in_req.value[0]};
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      later_value_q <= '0;
      later_idx_q   <= '0;
    end else if (own_issue && bin_req_ready_i) begin
      later_value_q <= more_groups ? (later_value_q >> 4) : (in_req.value >> 4);
      if (own_new) begin
        later_idx_q <= rob_wr_idx;
      end
    end
  end

  assign unused_req = ^{in_req.tag, in_req.unit, in_req.resid, in_req.abort_code, in_req.snap,
                        unused_running, unused_kill, unused_walk_accept, unused_update_op,
                        unused_save_done, unused_rec_open};

  // checks
  slp_enc_bin_t bin_req_used;

  // a later bypass group carries the context, terminate and raw fields of the next request,
  // which the engine ignores, so they are left out of the payload check
  always_comb begin
    bin_req_used = bin_req_o;
    if (bin_req_o.kind == BinBypass) begin
      bin_req_used.ctx = '0;
      bin_req_used.term = slp_term_e'(0);
      bin_req_used.raw_align = 1'b0;
      bin_req_used.raw_reinit = 1'b0;
    end
  end

  `SLP_ASSERT(bin_req_stable, bin_req_valid_o && !bin_req_ready_i |=> $stable(bin_req_used)
                              || !bin_req_valid_o)

endmodule
