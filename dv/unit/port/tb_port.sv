module port_env
  import slp_pkg::*;
#(
    parameter bit Encoder = 1'b0,
    parameter int unsigned Seed = 1
) (
    output logic finished_o,
    output int   errors_o
);

  localparam int unsigned NumJobs = 160;
  localparam logic [4:0] WalkMark = 5'd31;

  typedef enum int {
    JobClean,
    JobParserAbort,
    JobBadResid,
    JobMustEndZero,
    JobHostAbort,
    JobTrailError,
    JobEarlyBegin,
    JobWrongBegin,
    JobWalkError,
    JobSnapInvalid,
    JobKinds
  } job_kind_e;

  // one response the parser waits for
  typedef struct {
    slp_syn_op_e op;
    int job;
    int seq;
    bit may_abort;
    bit must_abort;
    slp_rsp_status_e status;
    logic [15:0] value;
    logic cbf;
    logic [SbCountW-1:0] sb_count;
  } exp_rsp_t;

  // one engine request of the port's own
  typedef struct {
    int job;
    int seq;
    slp_bin_kind_e kind;
    logic [CtxW-1:0] ctx;
    logic [2:0] count;
    slp_term_e term;
    logic [4:0] raw_count;
    logic raw_align;
    logic raw_reinit;
    logic [15:0] result;
  } own_exp_t;

  // one engine request in flight
  typedef struct {
    longint due;
    bit walk;
    slp_bin_res_t res;
  } pending_t;

  typedef struct {
    int job;
    int seq;
    bit is_unit;
    slp_unit_t unit;
    slp_resid_t resid;
  } walk_item_t;

  typedef struct {
    int job;
    slp_syn_req_t req;
  } send_t;

  logic clk;
  logic rst_n;
  longint cycle;

  // dut ports
  logic syn_req_valid;
  logic syn_req_ready;
  slp_syn_req_t syn_req;
  logic syn_rsp_valid;
  logic syn_rsp_ready;
  slp_syn_rsp_t syn_rsp;
  logic drain;
  logic idle;
  logic head_valid;
  logic [JobTagW-1:0] head_tag;
  logic begin_job;
  logic job_start;
  slp_job_cfg_t job_cfg;
  logic abort;
  logic job_end;
  slp_err_ev_t err;
  logic [15:0] blocks;
  logic wait_syn;
  slp_unit_t unit;
  logic unit_valid;
  logic unit_ready;
  logic snap_valid;
  slp_snap_e snap_kind;
  logic snap_ready;
  logic snap_busy;
  slp_resid_t resid;
  logic avc_resid_valid;
  logic avc_resid_ready;
  logic hevc_resid_valid;
  logic hevc_resid_ready;
  logic avc_done_valid;
  logic avc_done_cbf;
  logic [SbCountW-1:0] avc_done_sb_count;
  logic hevc_done_valid;
  logic hevc_done_cbf;
  logic [SbCountW-1:0] hevc_done_sb_count;
  logic trail_check;
  logic trail_done;
  logic rec_hdr_done;
  logic rec_hdr_fits;
  slp_bin_req_t bin_req;
  slp_enc_bin_t enc_req;
  slp_enc_bin_t enc_walk_req;
  logic bits_done;
  logic bin_req_valid;
  logic bin_req_ready;
  slp_bin_res_t bin_res;
  logic bin_res_valid;
  slp_bin_req_t avc_bin_req;
  logic avc_bin_req_valid;
  logic avc_bin_req_ready;
  slp_bin_req_t hevc_bin_req;
  logic hevc_bin_req_valid;
  logic hevc_bin_req_ready;
  logic eng_idle;
  logic walk_idle;
  logic job_active;
  logic mem_wait;
  logic eng_window;
  logic eng_init;
  logic init_wait;
  logic init_fail;
  slp_stall_t stall_cause;

  if (Encoder) begin : g_enc
    slp_port_enc dut (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .syn_req_valid_i     (syn_req_valid),
        .syn_req_ready_o     (syn_req_ready),
        .syn_req_i           (syn_req),
        .syn_rsp_valid_o     (syn_rsp_valid),
        .syn_rsp_ready_i     (syn_rsp_ready),
        .syn_rsp_o           (syn_rsp),
        .drain_i             (drain),
        .idle_o              (idle),
        .head_valid_i        (head_valid),
        .head_tag_i          (head_tag),
        .begin_o             (begin_job),
        .job_start_i         (job_start),
        .job_active_i        (job_active),
        .job_cfg_i           (job_cfg),
        .abort_i             (abort),
        .job_end_o           (job_end),
        .err_o               (err),
        .blocks_o            (blocks),
        .wait_o              (wait_syn),
        .unit_o              (unit),
        .unit_valid_o        (unit_valid),
        .unit_ready_i        (unit_ready),
        .snap_valid_o        (snap_valid),
        .snap_kind_o         (snap_kind),
        .snap_ready_i        (snap_ready),
        .snap_busy_i         (snap_busy),
        .resid_o             (resid),
        .avc_resid_valid_o   (avc_resid_valid),
        .avc_resid_ready_i   (avc_resid_ready),
        .hevc_resid_valid_o  (hevc_resid_valid),
        .hevc_resid_ready_i  (hevc_resid_ready),
        .avc_done_valid_i    (avc_done_valid),
        .avc_done_cbf_i      (avc_done_cbf),
        .avc_done_sb_count_i (avc_done_sb_count),
        .hevc_done_valid_i   (hevc_done_valid),
        .hevc_done_cbf_i     (hevc_done_cbf),
        .hevc_done_sb_count_i(hevc_done_sb_count),
        .bin_req_o           (enc_req),
        .bin_req_valid_o     (bin_req_valid),
        .bin_req_ready_i     (bin_req_ready),
        .avc_bin_req_i       (enc_walk_req),
        .avc_bin_req_valid_i (avc_bin_req_valid),
        .avc_bin_req_ready_o (avc_bin_req_ready),
        .hevc_bin_req_i      (enc_walk_req),
        .hevc_bin_req_valid_i(hevc_bin_req_valid),
        .hevc_bin_req_ready_o(hevc_bin_req_ready),
        .bits_done_i         (bits_done),
        .eng_idle_i          (eng_idle),
        .walk_idle_i         (walk_idle),
        .arith_idle_i        (eng_idle),
        .mem_wait_i          (mem_wait),
        .eng_window_i        (eng_window),
        .stall_cause_o       (stall_cause)
    );
    assign trail_check = 1'b0;
    assign bin_req = '0;
  end else begin : g_dec
    slp_port_dec dut (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .syn_req_valid_i     (syn_req_valid),
        .syn_req_ready_o     (syn_req_ready),
        .syn_req_i           (syn_req),
        .syn_rsp_valid_o     (syn_rsp_valid),
        .syn_rsp_ready_i     (syn_rsp_ready),
        .syn_rsp_o           (syn_rsp),
        .drain_i             (drain),
        .idle_o              (idle),
        .head_valid_i        (head_valid),
        .head_tag_i          (head_tag),
        .begin_o             (begin_job),
        .job_start_i         (job_start),
        .job_active_i        (job_active),
        .job_cfg_i           (job_cfg),
        .abort_i             (abort),
        .job_end_o           (job_end),
        .err_o               (err),
        .blocks_o            (blocks),
        .wait_o              (wait_syn),
        .unit_o              (unit),
        .unit_valid_o        (unit_valid),
        .unit_ready_i        (unit_ready),
        .snap_valid_o        (snap_valid),
        .snap_kind_o         (snap_kind),
        .snap_ready_i        (snap_ready),
        .snap_busy_i         (snap_busy),
        .resid_o             (resid),
        .avc_resid_valid_o   (avc_resid_valid),
        .avc_resid_ready_i   (avc_resid_ready),
        .hevc_resid_valid_o  (hevc_resid_valid),
        .hevc_resid_ready_i  (hevc_resid_ready),
        .avc_done_valid_i    (avc_done_valid),
        .avc_done_cbf_i      (avc_done_cbf),
        .avc_done_sb_count_i (avc_done_sb_count),
        .hevc_done_valid_i   (hevc_done_valid),
        .hevc_done_cbf_i     (hevc_done_cbf),
        .hevc_done_sb_count_i(hevc_done_sb_count),
        .rec_hdr_done_i      (rec_hdr_done),
        .rec_hdr_fits_i      (rec_hdr_fits),
        .trail_check_o       (trail_check),
        .trail_done_i        (trail_done),
        .bin_req_o           (bin_req),
        .bin_req_valid_o     (bin_req_valid),
        .bin_req_ready_i     (bin_req_ready),
        .bin_res_i           (bin_res),
        .bin_res_valid_i     (bin_res_valid),
        .avc_bin_req_i       (avc_bin_req),
        .avc_bin_req_valid_i (avc_bin_req_valid),
        .avc_bin_req_ready_o (avc_bin_req_ready),
        .hevc_bin_req_i      (hevc_bin_req),
        .hevc_bin_req_valid_i(hevc_bin_req_valid),
        .hevc_bin_req_ready_o(hevc_bin_req_ready),
        .eng_idle_i          (eng_idle),
        .walk_idle_i         (walk_idle),
        .mem_wait_i          (mem_wait),
        .eng_window_i        (eng_window),
        .eng_init_i          (eng_init),
        .init_wait_i         (init_wait),
        .init_fail_i         (init_fail),
        .stall_cause_o       (stall_cause)
    );
    assign enc_req = '0;
  end

  // scoreboard state
  int errors;
  int seed;
  send_t send_q[$];
  exp_rsp_t exp_q[$];
  own_exp_t own_q[$];
  pending_t pend_q[$];
  walk_item_t walk_exp_q[$];
  job_kind_e kinds[NumJobs];
  slp_std_e stds[NumJobs];
  logic [JobTagW-1:0] tags[NumJobs];
  int resid_count[NumJobs];
  int snapshot_count[NumJobs];
  int snapshots_seen[NumJobs];
  slp_snap_e snap_exp_q[NumJobs][$];
  logic [SnapKinds-1:0] save_ens[NumJobs];
  int copies_done[NumJobs];
  int snap_answered[NumJobs];
  int port_err_seen[NumJobs];
  slp_err_e port_err_code[NumJobs];
  bit failed_job[NumJobs];
  bit rsp_cut[NumJobs];
  int host_abort_at[NumJobs];
  int head_job;
  bit running;
  int run_job;
  longint abort_rise;
  bit abort_q;
  bit inject;
  bit end_clean_q;
  int responses;
  int ok_responses;
  int aborted_responses;
  int jobs_ended;
  int jobs_started;
  bit drain_phase;
  int drain_count;
  bit rsp_hold;
  bit rsp_take;
  bit rsp_held;
  bit drain_was;
  int drain_new_rsp;
  int drain_first_new_rsp;
  int seq_next;
  int walk_seq;
  bit res_walk;
  bit trail_fail;
  logic end_accept;
  int trail_count;

  // record writer model: the capacity check of each block's header, in walk order
  typedef struct {
    int seq;
    int job;
    longint due;
  } rec_hdr_t;

  rec_hdr_t rec_q[$];
  bit rec_fits[int];
  bit rec_over[NumJobs];
  int rec_overflows;
  logic rec_overflow_now;

  // walk model state
  bit walk_busy;
  slp_resid_t walk_blk;
  int walk_left;
  int walk_out;
  bit walk_req_valid;
  slp_bin_req_t walk_req;
  bit walk_fail_pending;
  bit walk_take_ok;

  function automatic void fail(string text);
    errors++;
    $display("%0d: ERROR %s %s", cycle, Encoder ? "enc" : "dec", text);
    if (errors > 20) begin
      $display("FAIL tb_port");
      $finish;
    end
  endfunction

  // clock and cycle counter
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign errors_o = errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // request scripts

  function automatic slp_syn_req_t make_req(slp_syn_op_e op);
    slp_syn_req_t req;
    req = '0;
    req.op = op;
    return req;
  endfunction

  function automatic logic [15:0] mask16(int count);
    return (count >= 16) ? 16'hFFFF : 16'((32'd1 << count) - 1);
  endfunction

  // queues one request with its expected response and engine requests
  task automatic add(int job, slp_syn_req_t req, bit executes, bit must_abort, bit may_abort,
                     logic [15:0] result, slp_rsp_status_e status = RspOk);
    exp_rsp_t rsp;
    own_exp_t own;
    send_t item;
    walk_item_t witem;
    int left;
    int group;

    item.job = job;
    item.req = req;
    send_q.push_back(item);
    seq_next++;

    rsp.op = req.op;
    rsp.job = job;
    rsp.seq = seq_next;
    rsp.must_abort = must_abort || !executes;
    rsp.may_abort = may_abort;
    rsp.status = status;
    rsp.value = '0;
    rsp.cbf = 1'b0;
    rsp.sb_count = '0;
    if (!executes) begin
      exp_q.push_back(rsp);
      return;
    end

    own.kind = BinRegular;
    own.count = '0;
    own.raw_count = '0;
    own.raw_align = 1'b0;
    own.raw_reinit = 1'b0;
    own.result = '0;
    own.job = job;
    own.seq = seq_next;
    own.ctx = req.ctx;
    own.term = req.term;
    case (req.op)
      SynRegular: begin
        own.kind   = BinRegular;
        own.count  = 3'd1;
        own.result = {15'd0, result[0]};
        rsp.value  = {15'd0, result[0]};
        own_q.push_back(own);
      end
      SynTerminate: begin
        own.kind   = BinTerminate;
        own.count  = 3'd1;
        own.result = {15'd0, result[0]};
        rsp.value  = {15'd0, result[0]};
        own_q.push_back(own);
      end
      SynRaw: begin
        own.kind = BinRaw;
        own.raw_count = req.count;
        own.raw_align = req.align;
        own.raw_reinit = req.reinit;
        own.result = result & mask16(int'(req.count));
        rsp.value = own.result;
        own_q.push_back(own);
      end
      SynBypass: begin
        own.kind = BinBypass;
        left = int'(req.count);
        group = 0;
        rsp.value = result & mask16(int'(req.count));
        while (left > 0) begin
          own.count  = 3'((left > 4) ? 4 : left);
          own.result = 16'(rsp.value >> (4 * group)) & mask16(int'(own.count));
          own_q.push_back(own);
          left -= 4;
          group++;
        end
      end
      SynResidual: begin
        rsp.cbf = req.resid.blk_tag[0];
        rsp.sb_count = req.resid.blk_tag[7:1];
        witem.job = job;
        witem.seq = seq_next;
        witem.is_unit = 1'b0;
        witem.resid = req.resid;
        witem.unit = '0;
        walk_exp_q.push_back(witem);
      end
      SynUnit: begin
        if (stds[job] == StdAvc) begin
          witem.job = job;
          witem.seq = seq_next;
          witem.is_unit = 1'b1;
          witem.unit = req.unit;
          witem.resid = '0;
          walk_exp_q.push_back(witem);
        end
      end
      default: begin
      end
    endcase
    exp_q.push_back(rsp);
  endtask

  function automatic slp_syn_req_t random_req(int job, bit allow_snapshot);
    slp_syn_req_t req;
    int pick;
    pick = $urandom_range(0, 99);
    req  = '0;
    if (pick < 25) begin
      req.op  = SynRegular;
      req.ctx = 9'($urandom);
    end else if (pick < 40) begin
      req.op = SynBypass;
      req.count = 5'($urandom_range(1, 16));
    end else if (pick < 48) begin
      req.op = SynTerminate;
      req.term = ($urandom_range(0, 1) != 0) ? TermPcm : TermEndOfSlice;
      req.save_end = 1'($urandom);
    end else if (pick < 54) begin
      req.op = SynRaw;
      req.count = 5'($urandom_range(0, 16));
      req.align = 1'($urandom);
      req.reinit = 1'($urandom);
    end else if (pick < 62) begin
      req.op   = SynUnit;
      req.unit = slp_unit_t'($urandom);
    end else if (pick < 96 || !allow_snapshot) begin
      req.op = SynResidual;
      req.resid = slp_resid_t'({$urandom, $urandom});
      if (stds[job] == StdAvc) begin
        req.resid.cat   = 3'($urandom_range(0, 4));
        req.resid.c_idx = (req.resid.cat >= 3) ? 2'($urandom_range(1, 2)) : 2'($urandom);
        if (req.resid.cat == 4) req.resid.blk_idx = 4'($urandom_range(0, 3));
      end else begin
        req.resid.log2_size = 3'($urandom_range(2, 5));
        req.resid.c_idx = 2'($urandom_range(0, 2));
        req.resid.scan_idx = 2'($urandom_range(0, 2));
      end
    end else begin
      req.op   = SynSnapshot;
      req.snap = slp_snap_e'($urandom_range(0, 1));
      if (!save_ens[job][req.snap]) req.snap = slp_snap_e'(!req.snap);
    end
    return req;
  endfunction

  function automatic slp_syn_req_t bad_resid(int job);
    slp_syn_req_t req;
    req = make_req(SynResidual);
    req.resid = slp_resid_t'({$urandom, $urandom});
    if (stds[job] == StdAvc) begin
      case ($urandom_range(
          0, 2
      ))
        0: req.resid.cat = 3'($urandom_range(5, 7));
        1: begin
          req.resid.cat   = 3'($urandom_range(3, 4));
          req.resid.c_idx = ($urandom_range(0, 1) != 0) ? 2'd0 : 2'd3;
        end
        default: begin
          req.resid.cat = 3'd4;
          req.resid.c_idx = 2'd1;
          req.resid.blk_idx = 4'($urandom_range(4, 15));
        end
      endcase
    end else begin
      case ($urandom_range(
          0, 2
      ))
        0:
        req.resid.log2_size = ($urandom_range(0, 1) != 0) ? 3'($urandom_range(0, 1)) :
            3'($urandom_range(6, 7));
        1: begin
          req.resid.log2_size = 3'd3;
          req.resid.c_idx = 2'd3;
        end
        default: begin
          req.resid.log2_size = 3'd4;
          req.resid.c_idx = 2'd0;
          req.resid.scan_idx = 2'd3;
        end
      endcase
    end
    return req;
  endfunction

  // requests between jobs, answered RspAborted
  task automatic add_strays(int job, int count);
    slp_syn_req_t req;
    for (int i = 0; i < count; i++) begin
      req = random_req(job, 1);
      add(job, req, 0, 1, 0, '0);
    end
  endtask

  // builds the request list of one job
  task automatic build_job(int job);
    slp_syn_req_t req;
    int length;
    int error_at;
    bit after;
    bit may;
    bit end_invalid;
    logic [15:0] result;

    length = $urandom_range(4, 40);
    error_at = $urandom_range(1, length - 1);
    after = 0;
    end_invalid = 0;
    may = (kinds[job] inside {JobHostAbort, JobWalkError}) || (job == NumJobs - 1);

    if (kinds[job] == JobWrongBegin) begin
      req = make_req(SynBegin);
      req.tag = tags[job] ^ 16'h0100;
      add(job, req, 0, 1, 0, '0);
      add_strays(job, $urandom_range(1, 3));
    end

    req = make_req(SynBegin);
    req.tag = tags[job];
    add(job, req, 1, 0, 0, '0);

    // h.264 jobs start with a unit
    if (stds[job] == StdAvc) begin
      req = make_req(SynUnit);
      req.unit = slp_unit_t'($urandom);
      add(job, req, 1, 0, may, '0);
    end

    for (int i = 1; i < length; i++) begin
      if (i == error_at) begin
        case (kinds[job])
          JobParserAbort: begin
            // the requests before the abort are carried out, and the abort itself is RspOk
            req = make_req(SynAbort);
            req.abort_code = ErrParserAbort;
            add(job, req, 0, 1, 0, '0);
            exp_q[$].must_abort = 1'b0;
            exp_q[$].status = RspOk;
            after = 1;
          end
          JobBadResid: begin
            // an op code above the last operation is rejected like a bad residual request
            if ($urandom_range(0, 3) == 0) req = make_req(slp_syn_op_e'($urandom_range(9, 15)));
            else req = bad_resid(job);
            add(job, req, 0, 1, 0, '0);
            after = 1;
          end
          JobEarlyBegin: begin
            // the next job's begin arrives inside this job
            return;
          end
          JobSnapInvalid: begin
            // a snapshot of the disabled kind, or a segment end that saves a disabled set
            if (!save_ens[job][SnapDep] && $urandom_range(0, 1) != 0) begin
              end_invalid = 1;
            end else begin
              req = make_req(SynSnapshot);
              req.snap = save_ens[job][SnapWpp] ? SnapDep : SnapWpp;
              add(job, req, 0, 1, 0, '0);
              after = 1;
            end
          end
          default: begin
          end
        endcase
      end
      req = random_req(job, 1);
      if (after) begin
        add(job, req, 0, 1, 0, '0);
      end else begin
        result = 16'($urandom);
        if (req.op == SynTerminate) result[0] = 1'b0;
        if (req.op == SynTerminate && req.term == TermPcm) result[0] = 1'($urandom);
        if (Encoder) req.value = result;
        if (req.op == SynSnapshot) begin
          snapshot_count[job]++;
          snap_exp_q[job].push_back(req.snap);
        end
        if (req.op == SynResidual) resid_count[job]++;
        add(job, req, 1, 0, may, result);
      end
    end

    // final terminate; the last job stays open for the drain
    if (!after && job != NumJobs - 1) begin
      req = make_req(SynTerminate);
      if (kinds[job] == JobMustEndZero) begin
        req.term = TermMustEnd;
        // the encoder refuses the bin, the decoder decodes it
        add(job, req, !Encoder, 1, 0, 16'd0);
        exp_q[$].must_abort = 1'b1;
        add_strays(job, $urandom_range(1, 3));
      end else if (end_invalid) begin
        req.term = TermEndOfSlice;
        req.save_end = 1'b1;
        req.value = 16'd1;
        // the decoder decodes the bin before it finds the set disabled, the encoder sends nothing
        add(job, req, !Encoder, 1, 0, 16'd1);
        exp_q[$].must_abort = 1'b1;
        add_strays(job, $urandom_range(1, 3));
      end else begin
        req.term = ($urandom_range(0, 1) != 0) ? TermMustEnd : TermEndOfSlice;
        req.save_end = (req.term == TermEndOfSlice) && ($urandom_range(0, 1) != 0);
        if (req.save_end) begin
          snapshot_count[job]++;
          snap_exp_q[job].push_back(SnapDep);
        end
        if (Encoder) req.value = 16'd1;
        add(job, req, 1, kinds[job] == JobTrailError, may, 16'd1, RspEnded);
        if ($urandom_range(0, 2) == 0) add_strays(job, $urandom_range(1, 3));
      end
    end
  endtask

  // parser driver

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_req_valid <= 1'b0;
      syn_req <= '0;
    end else begin
      logic presenting;
      presenting = syn_req_valid;
      if (syn_req_valid && syn_req_ready && drain) fail("request accepted during the drain");
      if (syn_req_valid && syn_req_ready) begin
        void'(send_q.pop_front());
        presenting = 1'b0;
      end
      if (!presenting) begin
        if (send_q.size() != 0 && $urandom_range(0, 3) != 0) begin
          syn_req_valid <= 1'b1;
          syn_req <= send_q[0].req;
        end else begin
          syn_req_valid <= 1'b0;
        end
      end
    end
  end

  // response checker
  always @(posedge clk) begin
    if (rst_n) begin
      syn_rsp_ready <= rsp_take || (!rsp_hold && $urandom_range(0, 3) != 0);

      // a response first shown during the drain must be RspAborted, one shown before keeps
      // its payload
      if (drain && syn_rsp_valid && !rsp_held) begin
        drain_new_rsp++;
        if (!drain_was) drain_first_new_rsp++;
        if (syn_rsp.status != RspAborted) begin
          fail($sformatf(
               "%s answered %s, first shown in drain cycle %s",
               syn_rsp.op.name(),
               syn_rsp.status.name(),
               drain_was ? "two or later" : "one"
               ));
        end
      end
      rsp_held  <= syn_rsp_valid && !syn_rsp_ready;
      drain_was <= drain;

      if (syn_rsp_valid && syn_rsp_ready) begin
        exp_rsp_t exp;
        responses++;
        if (exp_q.size() == 0) begin
          fail("response without a request");
        end else begin
          exp = exp_q.pop_front();
          if (syn_rsp.op != exp.op) begin
            fail($sformatf(
                 "response op %s, expected %s (job %0d)", syn_rsp.op.name(), exp.op.name(), exp.job
                 ));
          end
          // after an aborted response of a job only its begin may be answered otherwise
          if (syn_rsp.op == SynBegin) begin
            rsp_cut[exp.job] = (syn_rsp.status == RspAborted);
          end else if (rsp_cut[exp.job] && syn_rsp.status == RspOk) begin
            fail($sformatf(
                 "%s of job %0d answered RspOk after an aborted response", exp.op.name(), exp.job));
          end else if (syn_rsp.status == RspAborted) begin
            rsp_cut[exp.job] = 1'b1;
          end
          if (syn_rsp.status == RspAborted) begin
            aborted_responses++;
            if (!exp.must_abort && !exp.may_abort && !drain_phase) begin
              fail($sformatf(
                   "%s aborted in job %0d (%s)", exp.op.name(), exp.job, kinds[exp.job].name()));
            end
          end else begin
            ok_responses++;
            if (syn_rsp.op == SynSnapshot) begin
              snap_answered[exp.job]++;
              if (snap_answered[exp.job] > copies_done[exp.job]) begin
                fail($sformatf("snapshot of job %0d answered before its copy completed", exp.job));
              end
            end
            if (exp.must_abort) begin
              fail($sformatf(
                   "%s answered %s in job %0d, expected RspAborted",
                   exp.op.name(),
                   syn_rsp.status.name(),
                   exp.job
                   ));
            end else if (syn_rsp.status != exp.status) begin
              fail($sformatf(
                   "%s status %s, expected %s",
                   exp.op.name(),
                   syn_rsp.status.name(),
                   exp.status.name()
                   ));
            end else if (exp.op != SynResidual && syn_rsp.value != exp.value) begin
              fail($sformatf("%s value %h, expected %h", exp.op.name(), syn_rsp.value, exp.value));
            end else if (!Encoder && exp.op == SynResidual && syn_rsp.status == RspOk &&
                         !(rec_fits.exists(exp.seq) && rec_fits[exp.seq])) begin
              fail($sformatf(
                   "block of job %0d answered %s before its records passed the capacity check",
                   exp.job,
                   syn_rsp.status.name()
                   ));
            end else if (exp.op == SynResidual &&
                         (syn_rsp.cbf != exp.cbf || syn_rsp.sb_count != exp.sb_count)) begin
              fail($sformatf(
                   "residual cbf %0d sb %0d, expected %0d %0d",
                   syn_rsp.cbf,
                   syn_rsp.sb_count,
                   exp.cbf,
                   exp.sb_count
                   ));
            end
          end
        end
      end
    end else begin
      syn_rsp_ready <= 1'b0;
      rsp_held <= 1'b0;
      drain_was <= 1'b0;
    end
  end

  // stall causes: random engine and memory flags, priority checked against the port's handshakes
  int stall_cycles[7];
  bit snap_copy;

  // a copy holds the port from the cycle after it is taken to the first cycle without busy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_copy <= 1'b0;
    else if (snap_valid && snap_ready) snap_copy <= 1'b1;
    else if (!snap_busy) snap_copy <= 1'b0;
  end

  assign job_active = job_start || running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_wait   <= 1'b0;
      eng_window <= 1'b0;
      eng_init   <= 1'b0;
      init_wait  <= 1'b0;
    end else begin
      mem_wait   <= ($urandom_range(0, 7) == 0);
      eng_window <= ($urandom_range(0, 9) == 0);
      eng_init   <= !Encoder && ($urandom_range(0, 11) == 0);
      // as the engine: an initialization is owed after a job start and a re-initializing raw
      // request, for a random time
      if (!Encoder && (job_start || (bin_req_valid && bin_req_ready && !abort &&
                                     bin_req.kind == BinRaw && bin_req.raw_reinit))) begin
        init_wait <= 1'b1;
      end else if ($urandom_range(0, 3) == 0) begin
        init_wait <= 1'b0;
      end
    end
  end

  // the bench's engine never fails an initialization
  assign init_fail = 1'b0;

  always @(negedge clk) begin
    slp_stall_t want;
    if (rst_n) begin
      want = '0;
      if (job_active) begin
        if (bin_req_valid && bin_req_ready && !abort) want.issue = 1'b1;
        else if (eng_window) want.window = 1'b1;
        else if (mem_wait) want.memory = 1'b1;
        else if (eng_init || job_start || snap_valid || snap_copy) want.init = 1'b1;
        else want = stall_cause & slp_stall_t'{walk: 1'b1, syntax: 1'b1, default: 1'b0};
      end
      if (stall_cause != want || (job_active && !$onehot(stall_cause))) begin
        fail($sformatf("stall cause %b, expected %b", stall_cause, want));
      end
      for (int b = 0; b < 7; b++) begin
        if (stall_cause[b]) stall_cycles[b]++;
      end
    end
  end

  // job sequencing and errors

  assign head_valid = rst_n && !running && !drain_phase && head_job < NumJobs && eng_idle &&
      !job_end;
  assign head_tag = (head_job < NumJobs) ? tags[head_job] : '0;
  assign abort = abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_start <= 1'b0;
      running   <= 1'b0;
      run_job   <= 0;
      job_cfg   <= '0;
      abort_q   <= 1'b0;
      end_clean_q <= 1'b0;
    end else begin
      job_start <= 1'b0;
      // a clean end of the slice ends the job even if an abort rises in the same cycle
      end_clean_q <= (trail_done || bits_done) && !abort_q;
      if (begin_job) begin
        if (!head_valid && !running && !drain_phase) fail("begin without a ready job");
        if (running) fail("begin while a job runs");
        job_start <= head_valid;
        job_cfg <= '0;
        job_cfg.standard <= stds[head_job];
        job_cfg.save_en <= save_ens[head_job];
        job_cfg.tag <= tags[head_job];
      end
      if (job_start) begin
        running <= 1'b1;
        run_job <= head_job;
        jobs_started++;
        abort_q <= 1'b0;
      end
      if (err.valid) begin
        if (!running) fail("error event without a job");
        else begin
          port_err_seen[run_job]++;
          port_err_code[run_job] = err.code;
        end
      end
      if (running && !job_start && (err.valid || inject) && !abort_q) begin
        abort_q <= 1'b1;
        abort_rise <= cycle;
        failed_job[run_job] = 1'b1;
      end
      if (job_end) begin
        if (!running) fail("job end without a job");
        if (abort_q && (cycle <= abort_rise + 1) && !end_clean_q) fail("job end too soon after abort");
        if (abort_q && !eng_idle) fail("job end before the engine is idle");
        if (!failed_job[run_job] && blocks != 16'(resid_count[run_job])) begin
          fail($sformatf("job %0d blocks %0d, expected %0d", run_job, blocks, resid_count[run_job]
               ));
        end
        if (!failed_job[run_job] && snapshots_seen[run_job] != snapshot_count[run_job]) begin
          fail($sformatf(
               "job %0d snapshots %0d, expected %0d",
               run_job,
               snapshots_seen[run_job],
               snapshot_count[run_job]
               ));
        end
        running <= 1'b0;
        jobs_ended++;
        head_job <= head_job + 1;
        // drop the own requests that the aborted job never issued
        if (!failed_job[run_job] && own_q.size() != 0 && own_q[0].job == run_job) begin
          fail($sformatf("job %0d ended with own requests not issued", run_job));
        end
        if (!failed_job[run_job] && walk_exp_q.size() != 0 && walk_exp_q[0].job == run_job) begin
          fail($sformatf("job %0d ended with units or blocks not sent", run_job));
        end
        while (own_q.size() != 0 && own_q[0].job == run_job) void'(own_q.pop_front());
        while (walk_exp_q.size() != 0 && walk_exp_q[0].job == run_job) begin
          void'(walk_exp_q.pop_front());
        end
      end
      if (snap_valid && snap_ready) begin
        if (!running) begin
          fail("snapshot without a job");
        end else begin
          snapshots_seen[run_job]++;
          if (!failed_job[run_job]) begin
            if (snap_exp_q[run_job].size() == 0) fail("snapshot not requested");
            else if (snap_kind != snap_exp_q[run_job].pop_front()) fail("snapshot kind");
          end
        end
        if (pend_q.size() != 0 || walk_busy) fail("snapshot with bins in flight");
        if (!Encoder && rec_q.size() != 0) fail("snapshot while a block awaits its record check");
      end
    end
  end

  // context store side of a snapshot: takes an offer after a random delay, then stays busy
  int snap_busy_left;
  int snap_job;
  bit snap_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_ready <= 1'b0;
      snap_busy  <= 1'b0;
      snap_busy_left = 0;
    end else begin
      if (snap_valid && snap_ready) begin
        if (snap_busy) fail("snapshot offered while a copy is busy");
        snap_busy_left = $urandom_range(1, 40);
        snap_job = run_job;
      end
      if (snap_busy && snap_busy_left == 0) copies_done[snap_job]++;
      snap_busy <= (snap_busy_left > 0);
      if (snap_busy_left > 0) snap_busy_left--;
      snap_ready <= ($urandom_range(0, 2) == 0);
    end
  end

  // nothing later is carried out from an offer until the copy is done
  always @(posedge clk) begin
    if (rst_n) begin
      if (snap_hold || snap_valid || snap_busy) begin
        if (bin_req_valid && bin_req_ready) fail("engine request during a snapshot");
        if (unit_valid && unit_ready) fail("unit during a snapshot");
        if (avc_resid_valid || hevc_resid_valid) fail("block during a snapshot");
      end
      snap_hold = snap_valid || snap_busy;
    end else begin
      snap_hold = 0;
    end
  end

  // host abort, walk error and trailing check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject <= 1'b0;
      trail_done <= 1'b0;
      bits_done <= 1'b0;
      trail_fail <= 1'b0;
      trail_count <= 0;
    end else begin
      inject <= walk_fail_pending || trail_fail || rec_overflow_now;
      if (running && kinds[run_job] == JobHostAbort && host_abort_at[run_job] == 0) begin
        inject <= 1'b1;
      end
      if (running && host_abort_at[run_job] > 0) host_abort_at[run_job]--;

      // the trailing check reports its error two cycles before it is done
      trail_done <= 1'b0;
      bits_done  <= 1'b0;
      trail_fail <= 1'b0;
      if (trail_check || (Encoder && end_accept)) begin
        if (!running) fail("end of the slice without a job");
        if (rec_q.size() != 0) fail("trailing check before every block's records were checked");
        trail_count <= $urandom_range(4, 9);
        trail_fail  <= running && kinds[run_job] == JobTrailError;
      end else if (trail_count > 0) begin
        trail_count <= trail_count - 1;
        trail_done  <= (trail_count == 1) && !Encoder;
        bits_done   <= (trail_count == 1) && Encoder;
      end
    end
  end

  // engine model

  // the encoder engine stays busy for a few cycles after each request, as its queue drains
  // a done pulse enters rec_q in the next cycle, so the engine is not idle while it is out
  assign eng_idle = (pend_q.size() == 0) && !walk_busy && (rec_q.size() == 0) &&
      !avc_done_valid && !hevc_done_valid;
  assign walk_idle = !walk_busy;
  assign end_accept = Encoder && bin_req_valid && bin_req_ready && enc_req.kind == BinTerminate &&
      enc_req.count != 5'(WalkMark) && enc_req.term != TermPcm && enc_req.value[0];

  function automatic void check_enc(own_exp_t own);
    if (enc_req.kind != own.kind) begin
      fail($sformatf("own request kind %s, expected %s", enc_req.kind.name(), own.kind.name()));
      return;
    end
    case (own.kind)
      BinRegular: begin
        if (enc_req.ctx[0] != own.ctx || enc_req.count != 5'd1 || enc_req.value[0] != own.result[0])
          fail("encoder regular request fields");
      end
      BinBypass: begin
        if (enc_req.count != 5'(own.count) || enc_req.value != own.result)
          fail($sformatf(
               "encoder bypass group %0d %h, expected %0d %h",
               enc_req.count,
               enc_req.value,
               own.count,
               own.result
               ));
      end
      BinTerminate: begin
        if (enc_req.term != own.term || enc_req.value[0] != own.result[0])
          fail("encoder terminate fields");
      end
      default: begin
        if (enc_req.count != own.raw_count || enc_req.raw_align != own.raw_align ||
            enc_req.raw_reinit != own.raw_reinit || enc_req.value != own.result)
          fail("encoder raw request fields");
      end
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_req_ready <= 1'b0;
      bin_res_valid <= 1'b0;
      bin_res <= '0;
      pend_q.delete();
    end else begin
      pending_t item;
      slp_bin_kind_e req_kind;
      req_kind = Encoder ? enc_req.kind : bin_req.kind;
      bin_req_ready <= ($urandom_range(0, 4) != 0);
      bin_res_valid <= 1'b0;

      // results in order, at least two cycles after acceptance
      if (pend_q.size() != 0 && pend_q[0].due <= cycle) begin
        item = pend_q.pop_front();
        bin_res_valid <= !Encoder;
        bin_res <= item.res;
        res_walk <= item.walk;
      end

      if (bin_req_valid && bin_req_ready) begin
        item.due = cycle + 2 + $urandom_range(0, 3);
        if (pend_q.size() != 0 && pend_q[$].due >= item.due) item.due = pend_q[$].due + 1;
        item.res = '0;
        if (Encoder ? (enc_req.count == 5'(WalkMark)) : (bin_req.raw_count == WalkMark)) begin
          item.walk = 1'b1;
          item.res.count = 3'd1;
          item.res.value = 16'($urandom);
          if (!walk_busy) fail("walk request without a block");
          if (!walk_req_valid) fail("walk request accepted while the walk is silent");
          if (own_q.size() != 0 && own_q[0].job == run_job && own_q[0].seq < walk_seq) begin
            fail("walk request ahead of an earlier own request");
          end
        end else begin
          own_exp_t own;
          item.walk = 1'b0;
          if (walk_busy) fail("own request while a residual block is open");
          if (!Encoder && rec_q.size() != 0) begin
            fail("own request while a block awaits its record check");
          end
          if (walk_exp_q.size() != 0 && !walk_exp_q[0].is_unit && walk_exp_q[0].job == run_job &&
              own_q.size() != 0 && walk_exp_q[0].seq < own_q[0].seq) begin
            fail("own request ahead of an earlier residual block");
          end
          if (own_q.size() == 0 || own_q[0].job != run_job) begin
            fail($sformatf("unexpected own request kind %s", req_kind.name()));
          end else if (Encoder) begin
            own = own_q.pop_front();
            check_enc(own);
          end else begin
            own = own_q.pop_front();
            if (bin_req.kind != own.kind) begin
              fail($sformatf(
                   "own request kind %s, expected %s", bin_req.kind.name(), own.kind.name()));
            end else begin
              case (own.kind)
                BinRegular: begin
                  if (bin_req.ctx_a[0] != own.ctx || bin_req.sel != SelNone ||
                      bin_req.next[0][0] != NextNone || bin_req.next[0][1] != NextNone ||
                      bin_req.cond != CondAlways) begin
                    fail("regular request fields");
                  end
                end
                BinBypass: begin
                  if (bin_req.count != own.count) begin
                    fail($sformatf("bypass group count %0d, expected %0d", bin_req.count, own.count
                         ));
                  end
                  for (int p = 0; p < 16; p++) begin
                    if (bin_req.commit[p] != own.count) fail("bypass commit table");
                  end
                end
                BinTerminate: begin
                  if (bin_req.term != own.term) fail("terminate kind");
                end
                default: begin
                  if (bin_req.raw_count != own.raw_count || bin_req.raw_align != own.raw_align ||
                      bin_req.raw_reinit != own.raw_reinit) begin
                    fail("raw request fields");
                  end
                end
              endcase
            end
            item.res.count = (own.kind == BinRaw) ? 3'd0 : own.count;
            item.res.value = own.result;
          end
        end
        pend_q.push_back(item);
      end

      // the engine stops on abort
      if (abort_q) pend_q.delete();
    end
  end

  // walk model

  assign avc_resid_ready = !walk_busy && walk_take_ok;
  assign hevc_resid_ready = !walk_busy && walk_take_ok;
  assign unit_ready = !walk_busy && walk_take_ok;
  assign avc_bin_req = walk_req;
  assign hevc_bin_req = walk_req;
  always_comb begin
    enc_walk_req = '0;
    enc_walk_req.count = 5'(WalkMark);
    enc_walk_req.ctx[0] = walk_req.ctx_a[0];
  end
  assign avc_bin_req_valid = walk_req_valid && (job_cfg.standard == StdAvc);
  assign hevc_bin_req_valid = walk_req_valid && (job_cfg.standard == StdHevc);
  assign avc_done_cbf = walk_blk.blk_tag[0];
  assign hevc_done_cbf = walk_blk.blk_tag[0];
  assign avc_done_sb_count = walk_blk.blk_tag[7:1];
  assign hevc_done_sb_count = walk_blk.blk_tag[7:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
      walk_req_valid <= 1'b0;
      walk_req <= '0;
      walk_left <= 0;
      walk_out <= 0;
      walk_take_ok <= 1'b0;
      avc_done_valid <= 1'b0;
      hevc_done_valid <= 1'b0;
      walk_fail_pending <= 1'b0;
    end else begin
      logic take_resid;
      logic accepted;
      logic result_in;
      walk_item_t exp;

      avc_done_valid <= 1'b0;
      hevc_done_valid <= 1'b0;
      walk_fail_pending <= 1'b0;
      walk_take_ok <= ($urandom_range(0, 2) != 0);

      take_resid = (avc_resid_valid && avc_resid_ready) || (hevc_resid_valid && hevc_resid_ready);
      accepted = walk_req_valid &&
          ((avc_bin_req_valid && avc_bin_req_ready) || (hevc_bin_req_valid && hevc_bin_req_ready));
      result_in = bin_res_valid && walk_out > 0;
      if (result_in && !res_walk) fail("walk counted a result of the port");

      if (unit_valid && init_wait) fail("unit offered while the engine owes an initialization");
      if (unit_valid && unit_ready) begin
        if (walk_busy) fail("unit taken inside a block");
        if (walk_exp_q.size() == 0 || !walk_exp_q[0].is_unit || walk_exp_q[0].unit != unit) begin
          fail("unit out of order");
        end else begin
          void'(walk_exp_q.pop_front());
        end
      end

      if (take_resid) begin
        if (walk_busy) fail("residual request taken while busy");
        if ((avc_resid_valid && job_cfg.standard != StdAvc) ||
            (hevc_resid_valid && job_cfg.standard != StdHevc)) begin
          fail("residual request sent to the wrong walk");
        end
        if (walk_exp_q.size() == 0 || walk_exp_q[0].is_unit || walk_exp_q[0].resid != resid) begin
          fail("residual request out of order");
        end else begin
          exp = walk_exp_q.pop_front();
          walk_seq <= exp.seq;
        end
        walk_busy <= 1'b1;
        walk_blk <= resid;
        walk_left <= 1 + int'(resid.blk_tag[10:8]);
        walk_out <= 0;
        walk_req_valid <= 1'b0;
        if (running && kinds[run_job] == JobWalkError && $urandom_range(0, 2) == 0) begin
          walk_fail_pending <= 1'b1;
        end
      end else if (walk_busy) begin
        int out;
        int left;
        out  = walk_out + ((accepted && !Encoder) ? 1 : 0) - (result_in ? 1 : 0);
        left = walk_left - (accepted ? 1 : 0);
        walk_out  <= out;
        walk_left <= left;
        if (accepted || !walk_req_valid) begin
          if (left > 0 && $urandom_range(0, 2) != 0) begin
            walk_req_valid <= 1'b1;
            walk_req <= '0;
            walk_req.raw_count <= WalkMark;
            walk_req.ctx_a[0] <= 9'($urandom);
          end else begin
            walk_req_valid <= 1'b0;
          end
        end
        if (left == 0 && out == 0) begin
          walk_busy <= 1'b0;
          walk_req_valid <= 1'b0;
          if (job_cfg.standard == StdAvc) avc_done_valid <= 1'b1;
          else hevc_done_valid <= 1'b1;
        end
      end
      if (abort_q) begin
        walk_busy <= 1'b0;
        walk_req_valid <= 1'b0;
        walk_out <= 0;
      end
    end
  end

  // Each block that the walk ends is checked against the record capacity after a random delay,
  // one header per cycle at most. In walk error jobs a header may fail the check, which fails
  // every later header of the job and aborts it, as an overflow does. The first header of such
  // a job that reaches the check fails until one has, so every seed meets the case.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_hdr_done <= 1'b0;
      rec_hdr_fits <= 1'b0;
      rec_overflow_now <= 1'b0;
      rec_q.delete();
    end else begin
      rec_hdr_t hdr;
      rec_hdr_done <= 1'b0;
      rec_hdr_fits <= 1'b0;
      rec_overflow_now <= 1'b0;
      if (!Encoder && (avc_done_valid || hevc_done_valid)) begin
        hdr.seq = walk_seq;
        hdr.job = run_job;
        hdr.due = cycle + (($urandom_range(0, 7) == 0) ? $urandom_range(10, 60) :
                                                          $urandom_range(1, 6));
        if (rec_q.size() != 0 && rec_q[$].due > hdr.due) hdr.due = rec_q[$].due;
        rec_q.push_back(hdr);
      end
      if (drain) begin
        rec_q.delete();
      end else if (rec_q.size() != 0 && rec_q[0].due <= cycle) begin
        hdr = rec_q.pop_front();
        if (kinds[hdr.job] == JobWalkError && !rec_over[hdr.job] &&
            (rec_overflows == 0 || $urandom_range(0, 3) == 0)) begin
          rec_over[hdr.job] = 1'b1;
          rec_overflows++;
          rec_overflow_now <= running && hdr.job == run_job;
        end
        rec_fits[hdr.seq] = !rec_over[hdr.job];
        rec_hdr_done <= 1'b1;
        rec_hdr_fits <= !rec_over[hdr.job];
      end
    end
  end

  // a drain owes a response for every accepted request, and the requests still in send_q
  // were never accepted
  always @(negedge clk) begin
    if (rst_n && drain && idle && exp_q.size() > send_q.size()) begin
      fail($sformatf("idle with %0d responses owed", exp_q.size() - send_q.size()));
    end
  end

  // main

  initial begin
    int timeout;
    int strays_sent;
    int drain_mode;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    finished_o = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed * 2 + int'(Encoder);
    void'($urandom(seed));
    drain = 1'b0;
    drain_phase = 1'b0;
    rsp_hold = 1'b0;
    rsp_take = 1'b0;
    drain_new_rsp = 0;
    drain_first_new_rsp = 0;
    head_job = 0;
    responses = 0;
    for (int j = 0; j < NumJobs; j++) begin
      if (j < 2 * JobKinds) kinds[j] = job_kind_e'((j % 2 == 0) ? JobClean : j / 2);
      else if ($urandom_range(0, 1) != 0) kinds[j] = JobClean;
      else kinds[j] = job_kind_e'($urandom_range(1, JobKinds - 1));
      if (j == NumJobs - 1) kinds[j] = JobClean;
      stds[j] = ($urandom_range(0, 1) != 0) ? StdHevc : StdAvc;
      tags[j] = 16'(j * 7 + 3);
      resid_count[j] = 0;
      snapshot_count[j] = 0;
      snapshots_seen[j] = 0;
      copies_done[j] = 0;
      snap_answered[j] = 0;
      save_ens[j] = '1;
      if (kinds[j] == JobSnapInvalid) save_ens[j] = ($urandom_range(0, 1) != 0) ? 2'b01 : 2'b10;
      port_err_seen[j] = 0;
      port_err_code[j] = ErrNone;
      failed_job[j] = 1'b0;
      host_abort_at[j] = $urandom_range(0, 120);
    end

    // requests before any job are answered RspAborted
    seq_next = 0;
    add_strays(0, 3);
    for (int j = 0; j < NumJobs; j++) build_job(j);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // the drain starts in the last job, in its begin_o cycle or in its job_start cycle
    drain_mode = $urandom_range(0, 2);
    timeout = 0;
    if (drain_mode == 0) begin
      while (!(jobs_ended == NumJobs - 1 && running && exp_q.size() < 8) && timeout < 400000) begin
        @(posedge clk);
        timeout++;
      end
    end else begin
      @(negedge clk);
      while (!(jobs_ended == NumJobs - 1 && (drain_mode == 1 ? begin_job : job_start)) &&
             timeout < 400000) begin
        @(negedge clk);
        timeout++;
      end
    end
    if (timeout >= 400000) begin
      fail($sformatf("timeout: %0d jobs ended, %0d responses owed", jobs_ended, exp_q.size()));
    end

    // error events of the port
    for (int j = 0; j < NumJobs - 1; j++) begin
      slp_err_e want;
      case (kinds[j])
        JobParserAbort: want = ErrParserAbort;
        JobBadResid, JobEarlyBegin: want = ErrRequest;
        JobMustEndZero: want = ErrTermValue;
        JobSnapInvalid: want = ErrSnapshotInvalid;
        default: want = ErrNone;
      endcase
      if (want != ErrNone && (port_err_seen[j] != 1 || port_err_code[j] != want)) begin
        fail($sformatf(
             "job %0d (%s): %0d port errors, code %s",
             j,
             kinds[j].name(),
             port_err_seen[j],
             port_err_code[j].name()
             ));
      end
      if (want == ErrNone && port_err_seen[j] != 0) begin
        fail($sformatf(
             "job %0d (%s): unexpected port error %s", j, kinds[j].name(), port_err_code[j].name()
             ));
      end
    end

    // hold the response channel so that completed responses wait in the reorder buffer, then
    // take the shown one in the cycle before the drain so that the next is first shown in it
    if (drain_mode == 0) begin
      for (int i = 0; i < 6; i++) begin
        slp_syn_req_t req;
        logic [15:0] result;
        req = make_req(SynRegular);
        req.ctx = 9'($urandom);
        result = 16'($urandom_range(0, 1));
        if (Encoder) req.value = result;
        add(NumJobs - 1, req, 1, 0, 1, result);
      end
      @(negedge clk);
      rsp_hold = 1'b1;
      repeat (40) @(negedge clk);
      rsp_hold = 1'b0;
      rsp_take = 1'b1;
      @(negedge clk);
      rsp_take = 1'b0;
      @(posedge clk);
    end

    // drain with the last job open and requests in flight; requests not yet accepted stay
    // unanswered
    drain_phase = 1'b1;
    drain_count = $urandom_range(5, 20);
    for (int i = 0; i < drain_count; i++) begin
      slp_syn_req_t req;
      req = random_req(NumJobs - 1, 1);
      add(NumJobs - 1, req, 0, 1, 0, '0);
    end
    if (drain_mode == 0) drain <= 1'b1;
    else drain = 1'b1;
    timeout = 0;
    while ((exp_q.size() != send_q.size() || !idle) && timeout < 10000) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= 10000) begin
      fail($sformatf("drain did not finish, %0d owed", exp_q.size() - send_q.size()));
    end

    // reset after the drain, then requests from the first cycle after it
    rst_n <= 1'b0;
    @(posedge clk);
    drain <= 1'b0;
    exp_q.delete();
    send_q.delete();
    own_q.delete();
    drain_phase = 1'b0;
    add_strays(0, 2);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    timeout = 0;
    while (exp_q.size() != 0 && timeout < 1000) begin
      @(posedge clk);
      timeout++;
    end
    if (exp_q.size() != 0) fail("no response after reset");

    $display("%s: jobs %0d, responses %0d (%0d ok, %0d aborted), drain mode %0d",
             Encoder ? "encoder" : "decoder", jobs_ended, responses, ok_responses,
             aborted_responses, drain_mode);
    $display("%s: responses first shown in the drain %0d, in its first cycle %0d",
             Encoder ? "encoder" : "decoder", drain_new_rsp, drain_first_new_rsp);
    if (drain_mode == 0 && drain_first_new_rsp == 0) begin
      fail("no response first shown in the first cycle of the drain");
    end
    $display("%s: stall cycles issue %0d, window %0d, memory %0d, init %0d, walk %0d, syntax %0d",
             Encoder ? "encoder" : "decoder", stall_cycles[0], stall_cycles[1], stall_cycles[3],
             stall_cycles[4], stall_cycles[5], stall_cycles[6]);
    begin
      int copies;
      int invalid;
      copies  = 0;
      invalid = 0;
      for (int j = 0; j < NumJobs; j++) begin
        copies += copies_done[j];
        if (kinds[j] == JobSnapInvalid) invalid++;
      end
      $display("%s: snapshot copies %0d, jobs with a disabled set %0d",
               Encoder ? "encoder" : "decoder", copies, invalid);
      if (copies == 0 || invalid == 0) fail("no snapshot copy or no disabled set");
    end
    if (!Encoder) begin
      $display("decoder: jobs with a header failing the record check %0d", rec_overflows);
      if (rec_overflows == 0) fail("no header failed the record check");
    end
    if (stall_cycles[0] == 0 || stall_cycles[1] == 0 || stall_cycles[3] == 0 ||
        stall_cycles[4] == 0 || stall_cycles[5] == 0 || stall_cycles[6] == 0) begin
      fail("a stall cause never showed");
    end
    finished_o = 1'b1;
  end

endmodule

module tb_port;

  logic dec_finished;
  logic enc_finished;
  int   dec_errors;
  int   enc_errors;

  port_env #(
      .Encoder(1'b0)
  ) u_dec (
      .finished_o(dec_finished),
      .errors_o  (dec_errors)
  );

  port_env #(
      .Encoder(1'b1)
  ) u_enc (
      .finished_o(enc_finished),
      .errors_o  (enc_errors)
  );

  initial begin
    wait (dec_finished === 1'b1 && enc_finished === 1'b1);
    if (dec_errors == 0 && enc_errors == 0) $display("PASS tb_port");
    else $display("FAIL tb_port");
    $finish;
  end

endmodule
