module slp_port_front
  import slp_pkg::*;
#(
    parameter int unsigned BinReqW = $bits(slp_bin_req_t),
    parameter bit RecordCheck = 1'b0,
    localparam int unsigned RobDepth = 8,
    localparam int unsigned RobW = $clog2(RobDepth)
) (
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
    output logic rec_open_o,
    output logic [BinReqW-1:0] bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input logic [BinReqW-1:0] avc_bin_req_i,
    input logic avc_bin_req_valid_i,
    output logic avc_bin_req_ready_o,
    input logic [BinReqW-1:0] hevc_bin_req_i,
    input logic hevc_bin_req_valid_i,
    output logic hevc_bin_req_ready_o,
    input logic eng_idle_i,
    input logic walk_idle_i,
    input logic mem_wait_i,
    input logic eng_window_i,
    input logic eng_init_i,
    input logic init_wait_i,
    input logic init_fail_i,
    output slp_stall_t stall_cause_o,
    output slp_syn_req_t in_req_o,
    output logic running_o,
    output logic kill_o,
    output logic more_groups_o,
    output logic [4:0] group_count_o,
    input logic own_ok_i,
    input logic [BinReqW-1:0] own_req_i,
    output logic own_issue_o,
    output logic own_new_o,
    input logic issue_done_i,
    input logic [15:0] issue_value_i,
    input logic hold_i,
    input logic bad_term_i,
    input logic settled_i,
    input logic save_first_i,
    input logic save_start_i,
    input logic [RobW-1:0] save_idx_i,
    output logic save_done_o,
    input logic walk_ok_i,
    output logic walk_accept_o,
    output logic [RobW-1:0] rob_wr_o,
    input logic update_valid_i,
    input logic [RobW-1:0] update_idx_i,
    input logic update_done_i,
    input slp_rsp_status_e update_status_i,
    input logic [15:0] update_value_i,
    output slp_syn_op_e update_op_o,
    output logic [15:0] update_value_o,
    input logic end_valid_i,
    input logic [RobW-1:0] end_idx_i,
    input logic finish_i,
    input slp_err_ev_t fail_i
);

  `include "slp_assert.svh"

  localparam int unsigned InDepth = 2;
  localparam int unsigned ResidDepth = 4;

  typedef enum logic [2:0] {
    JobIdle,
    JobStarting,
    JobRunning,
    JobEnding,
    JobFailed
  } job_state_e;

  // the fields of a new reorder buffer entry
  typedef struct packed {
    slp_syn_op_e op;
    logic done;
    logic held;
    slp_rsp_status_e status;
    logic [15:0] value;
  } rob_push_t;

  // outputs left open
  logic [$clog2(InDepth+1)-1:0] unused_in_count;
  logic unused_inputs;

  // request input, closed until the first cycle after reset and during a drain
  logic in_valid;
  logic in_pop;
  slp_syn_req_t in_req;
  logic in_ready;
  logic open_q;
  logic req_open;

  slp_fifo #(
      .Width($bits(slp_syn_req_t)),
      .Depth(InDepth)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(syn_req_valid_i && req_open),
      .push_ready_o(in_ready),
      .push_data_i (syn_req_i),
      .pop_valid_o (in_valid),
      .pop_ready_i (in_pop),
      .pop_data_o  (in_req),
      .count_o     (unused_in_count)
  );

  assign req_open = open_q && !drain_i;
  assign syn_req_ready_o = in_ready && req_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // job state
  job_state_e state_q;
  job_state_e state_d;
  logic abort_seen_q;
  logic unit_seen_q;
  logic begin_q;
  logic begin_d;
  logic job_end_q;
  logic job_end_d;
  slp_err_ev_t err_q;
  slp_err_ev_t err_d;
  logic [RobW-1:0] end_idx_q;
  logic [15:0] blocks_q;
  logic block_q;
  logic block_enter;
  logic block_rejected;
  logic block_done;
  logic block_failed;
  logic [1:0] block_count;
  logic [16:0] blocks_sum;
  logic [ResidDepth:0] walk_held;
  logic walk_ok_q;
  logic parser_abort;

  // snapshot copy
  logic snap_idle;
  logic snap_start;
  logic snap_start_owed;
  logic snap_start_first;
  slp_snap_e snap_start_kind;
  logic snap_owed_done;
  logic save_done;
  logic [RobW-1:0] snap_idx;
  logic end_saved;

  // later bypass groups of a request already taken from the input
  logic more_groups_q;
  logic more_groups_d;
  logic [4:0] bins_left_q;
  logic [4:0] bins_left_d;
  logic [4:0] group_take;
  logic [ResidDepth:0] resid_open_q;

  // reorder buffer
  logic rob_push;
  rob_push_t rob_push_entry;
  logic rob_free;
  logic rob_empty;
  logic check_failed;
  logic [RobW-1:0] rob_wr_idx;
  logic job_finish;

  // control
  logic kill;
  logic running;
  logic own_issue;
  logic own_new;
  logic walk_grant;
  logic walk_valid;
  logic walk_done;
  logic walk_done_cbf;
  logic [SbCountW-1:0] walk_done_sb_count;
  logic is_hevc;
  logic ordered;
  logic req_bad;
  logic bin_op;
  logic [4:0] bin_total;
  logic [4:0] group_count;

  logic done_idx_push;
  logic resid_push;
  logic resid_valid;
  logic resid_ready;
  logic resid_room;
  logic [$clog2(ResidDepth+1)-1:0] resid_count;

  assign is_hevc = (job_cfg_i.standard == StdHevc);
  assign running = (state_q == JobRunning);
  assign ordered = rob_empty && walk_idle_i && !init_wait_i && !check_failed;

  // Abort, own error or drain ends every owed response of the job, except that a decoder
  // block waiting for its header check and a held unit keep their own outcome unless the drain
  // ends them. A SynAbort is taken only when nothing is owed and must keep its RspOk, so it
  // does not kill.
  assign kill = drain_i ||
      (abort_i && (state_q == JobRunning || state_q == JobEnding ||
                   (state_q == JobFailed && !abort_seen_q))) ||
      (err_d.valid && !parser_abort && state_q == JobRunning);

  // request checks
  slp_port_check u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (in_valid),
      .req_i      (in_req),
      .hevc_i     (is_hevc),
      .unit_seen_i(unit_seen_q),
      .bad_o      (req_bad),
      .bin_o      (bin_op),
      .bin_total_o(bin_total)
  );

  assign group_count = more_groups_q ? bins_left_q : bin_total;
  assign group_take  = (group_count > 5'd4) ? 5'd4 : group_count;

  // issue stage
  always_comb begin
    state_d = state_q;
    begin_d = 1'b0;
    snap_start = 1'b0;
    snap_start_owed = 1'b0;
    snap_start_first = 1'b0;
    snap_start_kind = in_req.snap;
    err_d = '0;
    parser_abort = 1'b0;
    in_pop = 1'b0;
    rob_push = 1'b0;
    rob_push_entry = '0;
    rob_push_entry.op = in_req.op;
    rob_push_entry.done = 1'b1;
    rob_push_entry.status = RspAborted;
    more_groups_d = more_groups_q;
    bins_left_d = bins_left_q;
    own_issue = 1'b0;
    own_new = 1'b0;
    done_idx_push = 1'b0;
    resid_push = 1'b0;
    unit_valid_o = 1'b0;

    if (state_q == JobStarting) begin
      // the begin is owed from its pop, so it takes the reorder buffer ahead of any request
      // still queued; a drain answers it at once because job_start_i may never come
      if (job_start_i || drain_i) begin
        state_d = JobRunning;
        rob_push = 1'b1;
        rob_push_entry = '0;
        rob_push_entry.op = SynBegin;
        rob_push_entry.done = 1'b1;
        rob_push_entry.status = drain_i ? RspAborted : RspOk;
      end
    end else if (drain_i) begin
      more_groups_d = 1'b0;
      if (in_valid && rob_free) begin
        in_pop   = 1'b1;
        rob_push = 1'b1;
      end
    end else if (more_groups_q) begin
      // later bypass groups of the request in flight
      own_issue = running && own_ok_i && snap_idle;
      if (own_issue && bin_req_ready_i) begin
        bins_left_d   = bins_left_q - group_take;
        more_groups_d = (bins_left_q > 5'd4);
      end
    end else if (in_valid) begin
      unique case (state_q)
        JobIdle: begin
          if (in_req.op == SynBegin) begin
            if (head_valid_i && rob_free && !job_end_q) begin
              in_pop = 1'b1;
              if (head_tag_i == in_req.tag) begin
                begin_d = 1'b1;
                state_d = JobStarting;
              end else begin
                rob_push = 1'b1;
              end
            end
          end else if (rob_free) begin
            in_pop   = 1'b1;
            rob_push = 1'b1;
          end
        end

        JobRunning: begin
          if (hold_i || !snap_idle) begin
          end else if (in_req.op == SynBegin || in_req.op == SynAbort || req_bad) begin
            // Every earlier request is answered, the walk has handed on its records and the
            // engine has read its initial bits first, so the kill cuts no earlier request and
            // the error position counts the bits read. A begin fails the job and then starts
            // as usual.
            if (ordered) begin
              if (in_req.op == SynAbort) begin
                in_pop = 1'b1;
                rob_push = 1'b1;
                rob_push_entry.status = RspOk;
                parser_abort = 1'b1;
                err_d = '{valid: 1'b1, code: ErrParserAbort};
              end else begin
                in_pop = in_req.op != SynBegin;
                rob_push = in_req.op != SynBegin;
                err_d = '{valid: 1'b1, code: ErrRequest};
              end
            end
          end else if (bad_term_i) begin
            if (rob_free && resid_open_q == '0) begin
              in_pop = 1'b1;
              rob_push = 1'b1;
              err_d = '{valid: 1'b1, code: ErrTermValue};
            end
          end else if (save_first_i && !end_saved) begin
            // the dependent-slice set is saved before the terminate bin that ends the job
            if (rob_free && resid_open_q == '0 && settled_i) begin
              if (job_cfg_i.save_en[SnapDep]) begin
                snap_start = 1'b1;
                snap_start_first = 1'b1;
                snap_start_kind = SnapDep;
              end else begin
                in_pop = 1'b1;
                rob_push = 1'b1;
                err_d = '{valid: 1'b1, code: ErrSnapshotInvalid};
              end
            end
          end else if (bin_op) begin
            own_issue = rob_free && (resid_open_q == '0) && own_ok_i;
            if (own_issue && bin_req_ready_i) begin
              in_pop = 1'b1;
              rob_push = 1'b1;
              own_new = 1'b1;
              rob_push_entry.done = issue_done_i;
              rob_push_entry.status = RspOk;
              rob_push_entry.value = issue_value_i;
              more_groups_d = (bin_total > 5'd4);
              bins_left_d = bin_total - 5'd4;
            end
          end else if (in_req.op == SynUnit) begin
            // held in the reorder buffer until the entries ahead of it are complete
            rob_push_entry.done   = 1'b0;
            rob_push_entry.held   = 1'b1;
            rob_push_entry.status = RspOk;
            if (is_hevc) begin
              if (rob_free && !init_wait_i) begin
                in_pop   = 1'b1;
                rob_push = 1'b1;
              end
            end else begin
              unit_valid_o = rob_free && !resid_valid && !init_wait_i;
              if (unit_valid_o && unit_ready_i) begin
                in_pop   = 1'b1;
                rob_push = 1'b1;
              end
            end
          end else if (in_req.op == SynResidual) begin
            if (rob_free && resid_room) begin
              in_pop = 1'b1;
              rob_push = 1'b1;
              rob_push_entry.done = 1'b0;
              rob_push_entry.status = RspOk;
              done_idx_push = 1'b1;
              resid_push = 1'b1;
            end
          end else begin
            // snapshot, after every earlier bin; answered once the copy is complete
            if (rob_free && resid_open_q == '0 && settled_i && !init_wait_i && !check_failed) begin
              in_pop   = 1'b1;
              rob_push = 1'b1;
              if (job_cfg_i.save_en[in_req.snap]) begin
                rob_push_entry.done = 1'b0;
                rob_push_entry.status = RspOk;
                snap_start = 1'b1;
                snap_start_owed = 1'b1;
              end else begin
                err_d = '{valid: 1'b1, code: ErrSnapshotInvalid};
              end
            end
          end
        end

        default: begin
          // ending or failed: the job takes no more work, and a begin waits for its end
          if (in_req.op != SynBegin && rob_free) begin
            in_pop   = 1'b1;
            rob_push = 1'b1;
          end
        end
      endcase
    end

    if (end_valid_i || save_done) begin
      state_d = JobEnding;
    end

    if (err_d.valid || fail_i.valid) begin
      state_d = JobFailed;
    end
  end

  // job end
  assign job_finish = (state_q == JobEnding) && finish_i && !abort_i;
  assign job_end_d = job_finish || (state_q == JobFailed && abort_seen_q && eng_idle_i && snap_idle);

  // reorder buffer and response register
  slp_port_rob #(
      .RobDepth   (RobDepth),
      .RecordCheck(RecordCheck)
  ) u_rob (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drain_i         (drain_i),
      .kill_i          (kill),
      .job_start_i     (job_start_i),
      .push_i          (rob_push),
      .push_op_i       (rob_push_entry.op),
      .push_done_i     (rob_push_entry.done),
      .push_held_i     (rob_push_entry.held),
      .push_status_i   (rob_push_entry.status),
      .push_value_i    (rob_push_entry.value),
      .free_o          (rob_free),
      .empty_o         (rob_empty),
      .wr_idx_o        (rob_wr_idx),
      .update_valid_i  (update_valid_i),
      .update_idx_i    (update_idx_i),
      .update_done_i   (update_done_i),
      .update_status_i (update_status_i),
      .update_value_i  (update_value_i),
      .update_op_o     (update_op_o),
      .update_value_o  (update_value_o),
      .snap_done_i     (snap_owed_done),
      .snap_idx_i      (snap_idx),
      .block_push_i    (done_idx_push),
      .block_done_i    (walk_done && running),
      .block_cbf_i     (walk_done_cbf),
      .block_sb_count_i(walk_done_sb_count),
      .check_valid_i   (rec_hdr_done_i),
      .check_fits_i    (rec_hdr_fits_i),
      .check_open_o    (rec_open_o),
      .check_failed_o  (check_failed),
      .end_i           (job_finish),
      .end_idx_i       (end_idx_q),
      .syn_rsp_valid_o (syn_rsp_valid_o),
      .syn_rsp_ready_i (syn_rsp_ready_i),
      .syn_rsp_o       (syn_rsp_o)
  );

  // residual queue to the walks
  slp_fifo #(
      .Width($bits(slp_resid_t)),
      .Depth(ResidDepth)
  ) u_resid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill || job_start_i),
      .push_valid_i(resid_push),
      .push_ready_o(resid_room),
      .push_data_i (in_req.resid),
      .pop_valid_o (resid_valid),
      .pop_ready_i (resid_ready),
      .pop_data_o  (resid_o),
      .count_o     (resid_count)
  );

  assign avc_resid_valid_o = resid_valid && running && !is_hevc;
  assign hevc_resid_valid_o = resid_valid && running && is_hevc;
  assign resid_ready = is_hevc ? hevc_resid_ready_i : avc_resid_ready_i;

  assign walk_done = is_hevc ? hevc_done_valid_i : avc_done_valid_i;
  assign walk_done_cbf = is_hevc ? hevc_done_cbf_i : avc_done_cbf_i;
  assign walk_done_sb_count = is_hevc ? hevc_done_sb_count_i : avc_done_sb_count_i;

  assign unit_o = in_req.unit;

  // bin request mux: the walk owns the engine while one of its blocks is open
  assign walk_grant = running && !abort_i && (resid_open_q != '0) && walk_ok_i && snap_idle;
  assign walk_valid = is_hevc ? hevc_bin_req_valid_i : avc_bin_req_valid_i;

  always_comb begin
    if (own_issue) begin
      bin_req_o = own_req_i;
      bin_req_valid_o = 1'b1;
    end else begin
      bin_req_o = is_hevc ? hevc_bin_req_i : avc_bin_req_i;
      bin_req_valid_o = walk_grant && walk_valid;
    end
  end

  assign avc_bin_req_ready_o = walk_grant && !is_hevc && bin_req_ready_i;
  assign hevc_bin_req_ready_o = walk_grant && is_hevc && bin_req_ready_i;

  // a residual request that fails its checks counts as a block
  assign block_rejected = err_d.valid && err_d.code == ErrRequest && in_req.op == SynResidual;

  // The watchdog counts a block from the cycle after it is queued, so its budget pulse goes
  // out then rather than when the walk takes it.
  assign block_enter = resid_push || block_rejected;

  // Word 6 counts the blocks carried out: those done, one rejected, and the block held by the
  // walk when an abort ends the job. A decoder walk gets the engine only once the results of
  // earlier own requests are in, so the walk_ok of the cycle before the abort tells a failing
  // own request from a failing block. A failed initialization is no block's error, even when
  // the walk already holds the block it is charged to.
  assign block_done = walk_done && resid_open_q != '0 && running;
  assign walk_held = resid_open_q - (ResidDepth + 1)'(resid_count);
  assign block_failed = abort_i && !drain_i && walk_ok_q && !init_fail_i &&
      (walk_held > (ResidDepth + 1)'(block_done));
  assign block_count = 2'(block_done) + 2'(block_rejected) + 2'(block_failed);
  assign blocks_sum = 17'(blocks_q) + 17'(block_count);

  // state registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JobIdle;
      abort_seen_q <= 1'b0;
      unit_seen_q <= 1'b0;
      begin_q <= 1'b0;
      job_end_q <= 1'b0;
      err_q <= '0;
      end_idx_q <= '0;
      blocks_q <= '0;
      block_q <= 1'b0;
      walk_ok_q <= 1'b0;
      more_groups_q <= 1'b0;
      bins_left_q <= '0;
      resid_open_q <= '0;
    end else begin
      begin_q <= begin_d;
      err_q <= fail_i.valid ? fail_i : err_d;
      job_end_q <= job_end_d;
      more_groups_q <= more_groups_d && !kill;
      bins_left_q <= bins_left_d;
      state_q <= state_d;
      if (save_done) begin
        end_idx_q <= snap_idx;
      end else if (end_valid_i) begin
        end_idx_q <= end_idx_i;
      end

      if (kill && !drain_i) begin
        state_q <= JobFailed;
      end
      if (abort_i && (state_q inside {JobRunning, JobEnding, JobFailed})) begin
        abort_seen_q <= 1'b1;
      end
      if (job_end_d) begin
        state_q <= JobIdle;
        abort_seen_q <= 1'b0;
      end

      walk_ok_q <= walk_ok_i;
      block_q   <= block_enter && !job_start_i;
      if (job_start_i) begin
        resid_open_q <= '0;
        blocks_q <= '0;
        unit_seen_q <= 1'b0;
      end else begin
        if (kill) begin
          resid_open_q <= '0;
        end else begin
          resid_open_q <= resid_open_q + (ResidDepth + 1)'(resid_push) -
              (ResidDepth + 1)'(block_done);
        end
        blocks_q <= blocks_sum[16] ? '1 : blocks_sum[15:0];
        if (unit_valid_o && unit_ready_i) begin
          unit_seen_q <= 1'b1;
        end
      end
    end
  end

  // snapshot copy
  slp_port_snap #(
      .RobW(RobW)
  ) u_snap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .running_i    (running),
      .kill_i       (kill),
      .own_new_i    (own_new),
      .start_i      (snap_start),
      .start_kind_i (snap_start_kind),
      .start_owed_i (snap_start_owed),
      .start_first_i(snap_start_first),
      .start_idx_i  (rob_wr_idx),
      .save_start_i (save_start_i),
      .save_idx_i   (save_idx_i),
      .snap_valid_o (snap_valid_o),
      .snap_kind_o  (snap_kind_o),
      .snap_ready_i (snap_ready_i),
      .snap_busy_i  (snap_busy_i),
      .idle_o       (snap_idle),
      .owed_done_o  (snap_owed_done),
      .save_done_o  (save_done),
      .idx_o        (snap_idx),
      .end_saved_o  (end_saved)
  );

  // stall cause of the cycle, first match wins
  always_comb begin
    stall_cause_o = '0;
    if (job_active_i) begin
      if (bin_req_valid_o && bin_req_ready_i && !abort_i) begin
        stall_cause_o.issue = 1'b1;
      end else if (eng_window_i) begin
        stall_cause_o.window = 1'b1;
      end else if (mem_wait_i) begin
        stall_cause_o.memory = 1'b1;
      end else if (eng_init_i || state_q == JobStarting || !snap_idle) begin
        stall_cause_o.init = 1'b1;
      end else if (resid_open_q != '0) begin
        stall_cause_o.walk = 1'b1;
      end else begin
        stall_cause_o.syntax = 1'b1;
      end
    end
  end

  assign unused_inputs = ^{job_cfg_i, in_req.abort_code};

  assign begin_o = begin_q;
  assign job_end_o = job_end_q;
  assign save_done_o = save_done;
  assign err_o = err_q;
  assign blocks_o = blocks_q;
  assign block_o = block_q;
  assign in_req_o = in_req;
  assign running_o = running;
  assign kill_o = kill;
  assign more_groups_o = more_groups_q;
  assign group_count_o = group_count;
  assign own_issue_o = own_issue;
  assign own_new_o = own_new;
  assign walk_accept_o = walk_grant && bin_req_ready_i && walk_valid;
  assign rob_wr_o = rob_wr_idx;

  assign idle_o = !in_valid && !more_groups_q && rob_empty && !syn_rsp_valid_o &&
      (state_q != JobStarting) && snap_idle;
  assign wait_o = (resid_open_q == '0) || (syn_rsp_valid_o && !syn_rsp_ready_i);

  // checks
  `SLP_ASSERT(
      bin_req_hold,
      bin_req_valid_o && !bin_req_ready_i && running |=> bin_req_valid_o || abort_i || drain_i || !running)
  `SLP_ASSUME(syn_req_hold, syn_req_valid_i && !syn_req_ready_o |=> syn_req_valid_i)
  `SLP_ASSUME(syn_req_stable, syn_req_valid_i && !syn_req_ready_o |=> $stable(syn_req_i))
  `SLP_ASSERT(avc_resid_hold,
              avc_resid_valid_o && !avc_resid_ready_i && !kill |=> avc_resid_valid_o || !running)
  `SLP_ASSERT(hevc_resid_hold,
              hevc_resid_valid_o && !hevc_resid_ready_i && !kill |=> hevc_resid_valid_o || !running)
  `SLP_ASSERT(resid_stable, resid_valid && running && !resid_ready |=> $stable(resid_o)
                            || !resid_valid)
  `SLP_ASSERT(unit_hold, unit_valid_o && !unit_ready_i && !kill |=> unit_valid_o || !running)
  `SLP_ASSERT(unit_stable, unit_valid_o && !unit_ready_i |=> $stable(unit_o) || !unit_valid_o)
  `SLP_ASSERT(own_walk_exclusive, !(own_issue && (resid_open_q != '0)))
  `SLP_ASSERT(start_after_begin, job_start_i && !drain_i |-> state_q == JobStarting)
  `SLP_ASSERT(no_take_at_start, job_start_i && !drain_i |-> !in_pop)
  `SLP_ASSERT(held_in_running_job, rob_push && rob_push_entry.held |-> running)
  `SLP_ASSERT(no_request_in_drain, drain_i |-> !syn_req_ready_o)
  `SLP_ASSERT(resid_count_bounded, resid_open_q >= (ResidDepth + 1)'(resid_count))
  `SLP_ASSERT(snap_hold, snap_valid_o && !snap_ready_i |=> snap_valid_o || abort_i || drain_i)
  `SLP_ASSERT(snap_kind_stable, snap_valid_o && !snap_ready_i |=> $stable(snap_kind_o)
                                || !snap_valid_o)
  `SLP_ASSERT(no_issue_while_snap, !snap_idle |-> !own_issue && !walk_accept_o)
  `SLP_ASSERT(stall_one_cause, job_active_i ? $onehot(stall_cause_o) : (stall_cause_o == '0))
  `SLP_ASSERT_KNOWN(bin_valid_known, bin_req_valid_o)
  `SLP_ASSERT_KNOWN(stall_cause_known, stall_cause_o)

endmodule
