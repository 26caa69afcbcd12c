module avc_dec_env (
    output logic finished_o,
    output int   errors_o
);
  import slp_pkg::*;
  import slp_model_pkg::*;

  localparam int unsigned RandomJobs = 300;

  typedef struct {
    bit is_unit;
    slp_unit_t unit;
    slp_resid_t resid;
  } op_t;

  typedef struct {
    longint due;
    slp_bin_res_t res;
  } pending_t;

  typedef struct {
    logic cbf;
    logic [SbCountW-1:0] sb_count;
    slp_beat_t beats[$];
  } block_exp_t;

  logic clk;
  logic rst_n;
  longint cycle;

  // dut ports
  logic job_start;
  logic job_end;
  slp_job_cfg_t job_cfg;
  logic abort;
  slp_resid_t resid;
  logic resid_valid;
  logic resid_ready;
  slp_unit_t unit;
  logic unit_valid;
  logic unit_ready;
  slp_nbr_req_t nbr_req;
  logic nbr_ready;
  logic nbr_rsp_valid;
  logic [NbrFlagsW-1:0] nbr_rsp;
  slp_bin_req_t bin_req;
  logic bin_req_valid;
  logic bin_req_ready;
  slp_bin_res_t bin_res;
  logic bin_res_valid;
  logic done_valid;
  logic done_cbf;
  logic [SbCountW-1:0] done_sb_count;
  slp_rec_beat_t rec;
  logic rec_valid;
  logic rec_ready;
  slp_err_ev_t err;
  logic idle;
  logic nbr_idle;

  slp_avc_dec dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (abort),
      .resid_i        (resid),
      .resid_valid_i  (resid_valid),
      .resid_ready_o  (resid_ready),
      .unit_i         (unit),
      .unit_valid_i   (unit_valid),
      .unit_ready_o   (unit_ready),
      .nbr_req_o      (nbr_req),
      .nbr_ready_i    (nbr_ready),
      .nbr_rsp_valid_i(nbr_rsp_valid),
      .nbr_rsp_i      (nbr_rsp),
      .bin_req_o      (bin_req),
      .bin_req_valid_o(bin_req_valid),
      .bin_req_ready_i(bin_req_ready),
      .bin_res_i      (bin_res),
      .bin_res_valid_i(bin_res_valid),
      .done_valid_o   (done_valid),
      .done_cbf_o     (done_cbf),
      .done_sb_count_o(done_sb_count),
      .rec_o          (rec),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .err_o          (err),
      .idle_o         (idle)
  );

  slp_nbr u_nbr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_start_i(job_start),
      .job_end_i  (job_end),
      .req_i      (nbr_req),
      .req_ready_o(nbr_ready),
      .rsp_valid_o(nbr_rsp_valid),
      .rsp_o      (nbr_rsp),
      .idle_o     (nbr_idle)
  );

  int errors;
  int seed;
  string job_name;
  op_t ops[$];
  slp_bin_t exp_bins[$];
  int bin_ptr;
  int block_end[$];
  block_exp_t exp_blocks[$];
  pending_t pend_q[$];
  slp_beat_t got_beats[$];
  slp_bin_t served[$];
  int exp_cat[$];
  int served_cat[$];
  slp_err_e exp_err;
  slp_err_e got_err;
  bit prev_exec;
  bit prev_ones;
  bit sum_last;
  bit sum_any;
  int blocks_done;
  int bins_served;
  longint busy_cycles;
  bit in_job;
  bit hold_at_error;
  bit offer_waiting;
  int held_at_error;

  slp_gen gen;
  slp_avc_walk mwalk;
  slp_coder coder;

  function automatic void fail(string text);
    errors++;
    $display("%0d: ERROR dec %s (%s)", cycle, text, job_name);
    if (errors > 20) begin
      $display("FAIL tb_avc");
      $finish;
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign errors_o = errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_job && !idle) busy_cycles++;
  end

  // expected data

  // the model codes the block; its bin trace is what the walk must ask for
  task automatic add_block(slp_block blk, bit field);
    block_exp_t exp;
    slp_rec_hdr_t hdr;
    op_t op;
    int first;
    first = coder.bin_trace.size();
    void'(mwalk.residual(coder, blk, field));
    for (int i = first; i < coder.bin_trace.size(); i++) begin
      exp_bins.push_back(coder.bin_trace[i]);
      exp_cat.push_back(int'(blk.cat));
    end
    block_end.push_back(exp_bins.size());
    hdr = blk.header();
    exp.cbf = hdr.cbf;
    exp.sb_count = hdr.sb_count;
    exp.beats.delete();
    blk.records(exp.beats);
    exp_blocks.push_back(exp);
    op.is_unit = 1'b0;
    op.unit = '0;
    op.resid = blk.resid();
    ops.push_back(op);
  endtask

  task automatic add_unit(slp_unit_t value);
    op_t op;
    mwalk.unit(value);
    op.is_unit = 1'b1;
    op.unit = value;
    op.resid = '0;
    ops.push_back(op);
  endtask

  // first error the decoder must report for a level, or ErrNone
  function automatic slp_err_e level_error(int level);
    int unsigned abs_minus1;
    int unsigned rest;
    int unsigned k;
    abs_minus1 = ((level < 0) ? -level : level) - 1;
    if (abs_minus1 >= 14) begin
      rest = abs_minus1 - 14;
      k = 0;
      while (rest >= (1 << k)) begin
        rest -= 1 << k;
        k++;
      end
      if (k > AvcEg0PrefixMax) return ErrEgkPrefix;
    end
    if (level < LevelMin || level > LevelMax) return ErrLevelRange;
    return ErrNone;
  endfunction

  // driver

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_valid <= 1'b0;
      unit_valid <= 1'b0;
      resid <= '0;
      unit <= '0;
    end else begin
      logic busy;
      busy = resid_valid || unit_valid;
      if ((resid_valid && resid_ready) || (unit_valid && unit_ready)) begin
        void'(ops.pop_front());
        busy = 1'b0;
        resid_valid <= 1'b0;
        unit_valid  <= 1'b0;
      end
      if (abort) begin
        busy = 1'b0;
        resid_valid <= 1'b0;
        unit_valid  <= 1'b0;
      end else if (!busy && in_job && ops.size() != 0 && $urandom_range(0, 3) != 0) begin
        if (ops[0].is_unit) begin
          unit_valid <= 1'b1;
          unit <= ops[0].unit;
        end else begin
          resid_valid <= 1'b1;
          resid <= ops[0].resid;
        end
      end
    end
  end

  // bin server

  function automatic bit take_regular(logic [CtxW-1:0] ctx, output bit value);
    value = 1'b0;
    // a failing block may read ahead past the coefficient that fails
    if (exp_err != ErrNone && bin_ptr >= exp_bins.size()) begin
      value = 1'($urandom);
      return 1;
    end
    if (bin_ptr >= exp_bins.size() || exp_bins[bin_ptr].kind != BinRegular) begin
      fail($sformatf(
           "regular bin on ctx %0d, expected %s",
           ctx,
           (bin_ptr < exp_bins.size()) ? exp_bins[bin_ptr].kind.name() : "nothing"
           ));
      return 0;
    end
    if (exp_bins[bin_ptr].ctx != ctx) begin
      fail($sformatf("bin %0d on ctx %0d, expected ctx %0d", bin_ptr, ctx, exp_bins[bin_ptr].ctx));
    end
    value = exp_bins[bin_ptr].value;
    served.push_back(exp_bins[bin_ptr]);
    served_cat.push_back(exp_cat[bin_ptr]);
    bin_ptr++;
    return 1;
  endfunction

  function automatic slp_bin_res_t execute(slp_bin_req_t req);
    slp_bin_res_t res;
    int s;
    bit v0;
    bit v1;
    logic [CtxW-1:0] ctx0;
    logic [3:0] pattern;
    int commit;

    res = '0;
    if (req.cond == CondOnes && !(prev_exec && prev_ones)) begin
      res.dropped = 1'b1;
      prev_exec   = 1'b0;
      return res;
    end
    s = (req.sel == SelLast) ? int'(sum_last) : (req.sel == SelAny) ? int'(sum_any) : 0;
    case (req.kind)
      BinRegular: begin
        ctx0 = req.ctx_a[s];
        if (!take_regular(ctx0, v0)) return res;
        res.count = 3'd1;
        res.value[0] = v0;
        case (req.next[s][v0])
          NextIndex: begin
            void'(take_regular(req.ctx_b[v0], v1));
            res.count = 3'd2;
          end
          NextSame: begin
            void'(take_regular(ctx0, v1));
            res.count = 3'd2;
          end
          default: v1 = v0;
        endcase
        res.value[1] = (res.count == 3'd2) ? v1 : 1'b0;
        prev_ones = v0 && v1;
        sum_last = v1;
        sum_any = v0 || v1;
      end
      BinBypass: begin
        if (req.count == 3'd0 || req.count > 3'd4) fail("bypass group count");
        // bins past the block's bypass run are unknown to the engine: random
        for (int j = 0; j < 4; j++) begin
          if (j >= int'(req.count)) pattern[j] = 1'b0;
          else if (bin_ptr + j < exp_bins.size() && exp_bins[bin_ptr+j].kind == BinBypass)
            pattern[j] = exp_bins[bin_ptr+j].value;
          else pattern[j] = 1'($urandom);
        end
        commit = int'(req.commit[pattern]);
        if (commit == 0 || commit > int'(req.count)) fail("bypass commit out of range");
        for (int j = 0; j < commit; j++) begin
          if (exp_err != ErrNone && bin_ptr >= exp_bins.size()) begin
          end else if (bin_ptr >= exp_bins.size() || exp_bins[bin_ptr].kind != BinBypass) begin
            fail("bypass bin where the model has none");
          end else begin
            served.push_back(exp_bins[bin_ptr]);
            served_cat.push_back(exp_cat[bin_ptr]);
          end
          bin_ptr++;
        end
        res.count = 3'(commit);
        res.value = 16'(pattern & 4'((1 << commit) - 1));
        prev_ones = (commit == int'(req.count)) && ((pattern & 4'((1 << commit) - 1)) ==
                                                     4'((1 << commit) - 1));
        sum_last = pattern[commit-1];
        sum_any = (pattern & 4'((1 << commit) - 1)) != 0;
      end
      default: fail($sformatf("walk sent a %s request", req.kind.name()));
    endcase
    prev_exec = 1'b1;
    return res;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_req_ready <= 1'b0;
      bin_res_valid <= 1'b0;
      bin_res <= '0;
      pend_q.delete();
    end else begin
      pending_t item;
      bin_req_ready <= ($urandom_range(0, 4) != 0);
      // once the failing bins are served, the engine takes nothing more until the abort
      if (hold_at_error && exp_err != ErrNone && bin_ptr >= exp_bins.size()) begin
        bin_req_ready <= 1'b0;
      end
      bin_res_valid <= 1'b0;
      if (pend_q.size() != 0 && pend_q[0].due <= cycle) begin
        item = pend_q.pop_front();
        bin_res_valid <= 1'b1;
        bin_res <= item.res;
      end
      if (abort && bin_req_valid) fail("bin request offered while abort is high");
      if (bin_req_valid && bin_req_ready) begin
        item.res = execute(bin_req);
        bins_served += int'(item.res.count);
        item.due = cycle + 2 + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0);
        if (pend_q.size() != 0 && pend_q[$].due >= item.due) item.due = pend_q[$].due + 1;
        pend_q.push_back(item);
      end
      if (abort) pend_q.delete();
    end
  end

  // a request on offer stays until the engine takes it or the abort comes, also after an error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_waiting <= 1'b0;
    end else begin
      if (offer_waiting && !bin_req_valid && !abort) fail("bin request withdrawn before the abort");
      if (err.valid && bin_req_valid && !bin_req_ready) held_at_error++;
      offer_waiting <= bin_req_valid && !bin_req_ready && !abort;
    end
  end

  // done, records, errors

  always @(posedge clk) begin
    if (rst_n) begin
      rec_ready <= ($urandom_range(0, 3) != 0);
      if (done_valid) begin
        if (exp_blocks.size() == 0) begin
          fail("done without a block");
        end else begin
          if (done_cbf != exp_blocks[0].cbf || done_sb_count != exp_blocks[0].sb_count) begin
            fail($sformatf(
                 "done cbf %0d sb %0d, expected %0d %0d",
                 done_cbf,
                 done_sb_count,
                 exp_blocks[0].cbf,
                 exp_blocks[0].sb_count
                 ));
          end
          if (block_end.size() == 0 || bin_ptr != block_end[0]) begin
            fail($sformatf(
                 "block done at bin %0d, its bins end at %0d",
                 bin_ptr,
                 (block_end.size() != 0) ? block_end[0] : -1
                 ));
          end
          if (block_end.size() != 0) void'(block_end.pop_front());
        end
      end
      if (rec_valid && rec_ready) begin
        got_beats.push_back(rec.data);
        if (rec.hdr) begin
          block_exp_t exp;
          if (exp_blocks.size() == 0) begin
            fail("record without a block");
          end else begin
            exp = exp_blocks.pop_front();
            blocks_done++;
            // the walk writes the header last; the stream holds it first
            if (got_beats.size() != exp.beats.size()) begin
              fail($sformatf("block of %0d beats, expected %0d", got_beats.size(), exp.beats.size()
                   ));
            end else begin
              if (got_beats[$] !== exp.beats[0]) begin
                fail($sformatf("header %h, expected %h", got_beats[$], exp.beats[0]));
              end
              for (int i = 1; i < exp.beats.size(); i++) begin
                if (got_beats[i-1] !== exp.beats[i]) begin
                  fail($sformatf(
                       "coefficient beat %0d: %h, expected %h", i - 1, got_beats[i-1], exp.beats[i]
                       ));
                end
              end
            end
          end
          got_beats.delete();
        end
      end
      if (err.valid) begin
        if (got_err != ErrNone) fail("second error event");
        got_err = err.code;
      end
    end else begin
      rec_ready <= 1'b0;
    end
  end

  // abort as the error unit raises it, held until the next job start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort <= 1'b0;
    else if (job_start) abort <= 1'b0;
    else if (err.valid) abort <= 1'b1;
  end

  // jobs

  task automatic start_job(bit field);
    exp_bins.delete();
    exp_cat.delete();
    served_cat.delete();
    block_end.delete();
    exp_blocks.delete();
    served.delete();
    got_beats.delete();
    bin_ptr   = 0;
    prev_exec = 1'b0;
    prev_ones = 1'b0;
    exp_err   = ErrNone;
    got_err   = ErrNone;
    mwalk.start_job();
    coder.bin_trace.delete();
    coder.failed = 1'b0;
    coder.err = ErrNone;
    job_cfg = '0;
    job_cfg.standard = StdAvc;
    job_cfg.field_pic = field;
    job_cfg.record_len = '1;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    in_job = 1'b1;
  endtask

  task automatic finish_job(string name);
    int timeout;
    timeout = 0;
    while (timeout < 100000) begin
      @(posedge clk);
      timeout++;
      if (exp_err == ErrNone && ops.size() == 0 && exp_blocks.size() == 0 && idle) break;
      if (exp_err != ErrNone && got_err != ErrNone && idle && nbr_idle) break;
    end
    if (timeout >= 100000) begin
      fail($sformatf(
           "%s: timeout with %0d requests and %0d blocks left", name, ops.size(), exp_blocks.size()
           ));
    end
    if (got_err != exp_err) begin
      fail($sformatf("%s: error %s, expected %s", name, got_err.name(), exp_err.name()));
    end
    if (exp_err == ErrNone && bin_ptr != exp_bins.size()) begin
      fail($sformatf("%s: %0d of %0d bins used", name, bin_ptr, exp_bins.size()));
    end
    ops.delete();
    in_job = 1'b0;
    job_end <= 1'b1;
    @(posedge clk);
    job_end <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
  endtask

  // a job from the model's generator, H.264 units and residual blocks only
  task automatic random_job(int tag, bit error_job);
    slp_job job;
    int blocks;
    int victim;
    job = gen.avc_job(tag);
    job_name = $sformatf("job %0d", tag);
    start_job(job.field_pic);
    blocks = 0;
    foreach (job.items[i]) if (job.items[i].req.op == SynResidual) blocks++;
    victim = error_job ? $urandom_range(0, blocks - 1) : -1;
    blocks = 0;
    foreach (job.items[i]) begin
      if (job.items[i].req.op == SynUnit) begin
        add_unit(job.items[i].req.unit);
      end else if (job.items[i].req.op == SynResidual) begin
        if (blocks == victim) begin
          int levels[5] = '{32768, 32782, 40000, 32781, 65535};
          int pos;
          int value;
          pos = avc_slot(
              job.items[i].blk.cat,
              job.field_pic,
              $urandom_range(
                  0, avc_max_coeff(job.items[i].blk.cat) - 1)
          );
          value = levels[$urandom_range(0, 4)] * (($urandom_range(0, 3) == 0) ? -1 : 1);
          job.items[i].blk.coef[pos] = value;
          exp_err = level_error(value);
        end
        add_block(job.items[i].blk, job.field_pic);
        blocks++;
        if (exp_err != ErrNone) break;
      end
    end
    finish_job($sformatf("job %0d", tag));
  endtask

  // every list position as the last coefficient, with prefix lengths 1 to 14 and escapes;
  // odd entries are negated, so the last one is -32768
  function automatic slp_job level_script(bit field, int tag);
    int levels[12] = '{1, 2, 3, 14, 15, 16, 17, 18, 29, 30, 31, 32768};
    slp_job job;
    slp_unit_t u;
    slp_block blk;
    job = new(StdAvc, 0, 30, tag);
    job.field_pic = field;
    u = '0;
    u.intra = 1'b1;
    u.intra16x16 = 1'b1;
    u.cbp = 6'h2F;
    job.add_unit(u);
    for (int cat = 0; cat < 5; cat++) begin
      for (int last = 0; last < avc_max_coeff(cat); last++) begin
        foreach (levels[n]) begin
          for (int second = 0; second < 2; second++) begin
            if (second == 1 && last == 0) continue;
            blk = slp_block::avc(
                cat,
                (cat == 1) ? last : (cat == 4) ? last % 4 : 0,
                (cat >= 3) ? 1 + last % 2 : 0,
                job.block_count()
            );
            blk.coef[avc_slot(cat, field, last)] = (n % 2 == 0) ? levels[n] : -levels[n];
            if (second == 1) blk.coef[avc_slot(cat, field, 0)] = 15;
            job.add_residual(blk);
          end
        end
      end
    end
    return job;
  endfunction

  task automatic level_job(bit field);
    slp_job job;
    job = level_script(field, 900 + field);
    job_name = $sformatf("level job field %0d", field);
    start_job(field);
    foreach (job.items[i]) begin
      if (job.items[i].req.op == SynUnit) add_unit(job.items[i].req.unit);
      else if (job.items[i].req.op == SynResidual) add_block(job.items[i].blk, field);
    end
    finish_job(job_name);
  endtask

  // the worked 4x4 example of the Ghent thesis (section B.4.2), category 2
  task automatic thesis_job();
    slp_block blk;
    slp_unit_t u;
    int coef[16];
    int sig_ctx[16];
    int last_ctx[16];
    string sigmap;
    string levels;
    int k;
    int scan_pos;

    start_job(1'b0);
    u = '0;
    u.intra = 1'b1;
    u.cbp = 6'h0F;
    add_unit(u);
    blk = slp_block::avc(2, 0, 0, 77);
    thesis_example_block(coef);
    foreach (coef[i]) blk.coef[i] = coef[i];
    add_block(blk, 1'b0);
    finish_job("thesis example");

    // coded_block_flag with no neighbors in an intra macroblock uses ctxIdxInc 3
    if (served.size() != 75 || served[0].ctx != AvcCbfOffset + 8 + 3 || !served[0].value) begin
      fail($sformatf("thesis example: %0d bins, cbf ctx %0d", served.size(), served[0].ctx));
      return;
    end
    sigmap = thesis_example_sigmap();
    levels = thesis_example_level_bins();
    thesis_example_ctx(sig_ctx, last_ctx);
    k = 1;
    scan_pos = 0;
    for (int i = 0; i < sigmap.len(); i++) begin
      if (served[k].value != (sigmap[i] == "1")) fail($sformatf("thesis sigmap bin %0d", i));
      k++;
    end
    for (int i = 0; i < levels.len(); i++) begin
      if (served[k].value != (levels[i] == "1")) fail($sformatf("thesis level bin %0d", i));
      k++;
    end
    // contexts of the significance map by raster position (Table B.11)
    k = 1;
    for (int pos = 0; pos < 15 && k < 26; pos++) begin
      int raster;
      raster = avc_scan(0, pos);
      if (served[k].ctx != sig_ctx[raster]) fail($sformatf("thesis sig ctx at scan %0d", pos));
      if (served[k].value) begin
        k++;
        if (served[k].ctx != last_ctx[raster]) fail($sformatf("thesis last ctx at scan %0d", pos));
        if (served[k].value) break;
      end
      k++;
    end
  endtask

  // every category and position: sig and last on every list entry, frame and field
  task automatic context_job(bit field);
    slp_unit_t u;
    slp_block blk;
    int max_coeff;
    start_job(field);
    u = '0;
    u.intra = 1'b1;
    u.intra16x16 = 1'b1;
    u.cbp = 6'h2F;
    add_unit(u);
    for (int cat = 0; cat < 5; cat++) begin
      for (int last = 0; last < 16; last++) begin
        max_coeff = avc_max_coeff(cat);
        if (last >= max_coeff) break;
        blk = slp_block::avc(
            cat,
            (cat == 1) ? last : (cat == 4) ? last % 4 : 0,
            (cat >= 3) ? 1 + last % 2 : 0,
            cat * 16 + last
        );
        for (int i = 0; i <= last; i++) blk.coef[avc_slot(cat, field, i)] = (i % 3 == 0) ? 2 : -1;
        add_block(blk, field);
      end
    end
    finish_job($sformatf("context job field %0d", field));
    // last_significant_coeff_flag ranges of chroma DC and AC (the standard, not the thesis)
    foreach (served[i]) begin
      int base;
      int lo;
      int hi;
      base = field ? AvcLastFieldOffset : AvcLastFrameOffset;
      lo   = (served_cat[i] == 3) ? base + 44 : (served_cat[i] == 4) ? base + 47 : base;
      hi   = (served_cat[i] == 3) ? base + 46 : (served_cat[i] == 4) ? base + 60 : base + 60;
      if (served[i].kind == BinRegular && served[i].ctx >= base && served[i].ctx < base + 61 &&
          (served[i].ctx < lo || served[i].ctx > hi)) begin
        fail($sformatf(
             "category %0d last ctx %0d outside %0d to %0d", served_cat[i], served[i].ctx, lo, hi));
      end
    end
  endtask

  initial begin
    int timeout;
    errors = 0;
    cycle = 0;
    busy_cycles = 0;
    in_job = 1'b0;
    hold_at_error = 1'b0;
    held_at_error = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    finished_o = 1'b0;
    gen = new(seed);
    gen.max_mbs = 30;
    mwalk = new();
    coder = new(1);
    coder.keep_trace = 1;
    coder.ctx = '0;
    coder.start();

    rst_n = 1'b0;
    job_start = 1'b0;
    job_end = 1'b0;
    job_cfg = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    thesis_job();
    context_job(1'b0);
    context_job(1'b1);
    level_job(1'b0);
    level_job(1'b1);
    for (int j = 0; j < RandomJobs; j++) begin
      random_job(j, j % 6 == 5);
      // reset in the middle of one job, then carry on
      if (j == RandomJobs / 2) begin
        slp_job job;
        job = gen.avc_job(999);
        start_job(job.field_pic);
        foreach (job.items[i]) begin
          if (job.items[i].req.op == SynUnit) add_unit(job.items[i].req.unit);
          else if (job.items[i].req.op == SynResidual) add_block(job.items[i].blk, job.field_pic);
        end
        repeat ($urandom_range(10, 200)) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        ops.delete();
        in_job = 1'b0;
        rst_n <= 1'b1;
      end
    end

    // Level errors while the engine takes nothing after the failing bins. The walk offers no
    // request of a later coefficient before a level that may be out of range has its sign, so
    // no error may find one on offer.
    hold_at_error = 1'b1;
    for (int j = 0; j < 60; j++) random_job(RandomJobs + j, 1'b1);
    hold_at_error = 1'b0;
    $display("decoder: %0d level errors raised with a later request on offer", held_at_error);
    if (held_at_error != 0) fail("a level error raised with a later request on offer");

    $display("decoder: blocks %0d, bins %0d, %0d busy cycles (%0.2f bins per cycle)", blocks_done,
             bins_served, busy_cycles, real'(bins_served) / real'(busy_cycles));
    if (blocks_done < 1000) fail("too few blocks");
    finished_o = 1'b1;
  end

endmodule

module avc_enc_env (
    output logic finished_o,
    output int   errors_o
);
  import slp_pkg::*;
  import slp_model_pkg::*;

  localparam int unsigned RandomJobs = 300;

  typedef enum int {
    FaultNone,
    FaultHeader,
    FaultEmpty,
    FaultStray,
    FaultUnderrun
  } fault_e;

  typedef struct {
    bit is_unit;
    slp_unit_t unit;
    slp_resid_t resid;
  } op_t;

  typedef struct {
    logic cbf;
    logic [SbCountW-1:0] sb_count;
  } done_exp_t;

  logic clk;
  logic rst_n;
  longint cycle;

  logic job_start;
  logic job_end;
  slp_job_cfg_t job_cfg;
  logic abort;
  slp_resid_t resid;
  logic resid_valid;
  logic resid_ready;
  slp_rd_beat_t rin;
  logic rin_valid;
  logic rin_ready;
  slp_enc_bin_t bin_req;
  logic bin_req_valid;
  logic bin_req_ready;
  logic done_valid;
  logic done_cbf;
  logic [SbCountW-1:0] done_sb_count;
  slp_unit_t unit;
  logic unit_valid;
  logic unit_ready;
  slp_nbr_req_t nbr_req;
  logic nbr_ready;
  logic nbr_rsp_valid;
  logic [NbrFlagsW-1:0] nbr_rsp;
  slp_err_ev_t err;
  logic idle;
  logic nbr_idle;
  logic err_abort;
  logic host_abort;

  assign abort = err_abort || host_abort;

  slp_avc_enc dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (abort),
      .resid_i        (resid),
      .resid_valid_i  (resid_valid),
      .resid_ready_o  (resid_ready),
      .rin_i          (rin),
      .rin_valid_i    (rin_valid),
      .rin_ready_o    (rin_ready),
      .bin_req_o      (bin_req),
      .bin_req_valid_o(bin_req_valid),
      .bin_req_ready_i(bin_req_ready),
      .done_valid_o   (done_valid),
      .done_cbf_o     (done_cbf),
      .done_sb_count_o(done_sb_count),
      .unit_i         (unit),
      .unit_valid_i   (unit_valid),
      .unit_ready_o   (unit_ready),
      .nbr_req_o      (nbr_req),
      .nbr_ready_i    (nbr_ready),
      .nbr_rsp_valid_i(nbr_rsp_valid),
      .nbr_rsp_i      (nbr_rsp),
      .err_o          (err),
      .idle_o         (idle)
  );

  slp_nbr u_nbr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_start_i(job_start),
      .job_end_i  (job_end),
      .req_i      (nbr_req),
      .req_ready_o(nbr_ready),
      .rsp_valid_o(nbr_rsp_valid),
      .rsp_o      (nbr_rsp),
      .idle_o     (nbr_idle)
  );

  int errors;
  int seed;
  string job_name;
  op_t ops[$];
  slp_bin_t exp_bins[$];
  int bin_ptr;
  int block_end[$];
  done_exp_t exp_done[$];
  slp_beat_t beats[$];
  bit beats_last;
  slp_err_e exp_err;
  slp_err_e got_err;
  int blocks_done;
  int bins_taken;
  longint busy_cycles;
  bit in_job;
  bit aborted;
  int aborts_on_request;

  slp_gen gen;
  slp_avc_walk mwalk;
  slp_coder coder;

  function automatic void fail(string text);
    errors++;
    $display("%0d: ERROR enc %s (%s)", cycle, text, job_name);
    if (errors > 20) begin
      $display("FAIL tb_avc");
      $finish;
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign errors_o = errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_job && !idle) busy_cycles++;
  end

  // expected data

  task automatic add_block(slp_block blk, bit field, fault_e fault);
    slp_rec_hdr_t hdr;
    slp_beat_t recs[$];
    done_exp_t exp;
    op_t op;
    int first;
    first = coder.bin_trace.size();
    void'(mwalk.residual(coder, blk, field));
    for (int i = first; i < coder.bin_trace.size(); i++) exp_bins.push_back(coder.bin_trace[i]);
    block_end.push_back(exp_bins.size());
    hdr = blk.header();
    exp.cbf = hdr.cbf;
    exp.sb_count = hdr.sb_count;
    exp_done.push_back(exp);
    recs.delete();
    blk.records(recs);

    // input faults, each one the encoder must flag
    case (fault)
      FaultHeader: begin
        case ($urandom_range(
            0, 6
        ))
          0: hdr.magic = 4'hA;
          1: hdr.standard = 1'b1;
          2: hdr.size_or_cat = hdr.size_or_cat ^ 3'd1;
          3: hdr.blk_idx = hdr.blk_idx ^ 4'd2;
          4: hdr.c_idx = hdr.c_idx ^ 2'd1;
          5: hdr.blk_tag = hdr.blk_tag ^ 16'h8000;
          default: hdr.bitmap = hdr.bitmap ^ 64'd2;
        endcase
        recs[0] = slp_beat_t'(hdr);
        exp_err = ErrRecordField;
      end
      FaultEmpty: begin
        recs[1] = '0;
        recs[2] = '0;
        exp_err = ErrRecordEmpty;
      end
      FaultStray: begin
        if (blk.cat == 3) recs[1+$urandom_range(0, 1)][16*($urandom_range(4, 7))+:16] = 16'd5;
        else recs[1][15:0] = 16'hFFF0;
        exp_err = ErrRecordField;
      end
      FaultUnderrun: begin
        recs = recs[0:$urandom_range(0, recs.size()-2)];
        exp_err = ErrRecordUnderrun;
      end
      default: begin
      end
    endcase
    foreach (recs[i]) beats.push_back(recs[i]);

    op.is_unit = 1'b0;
    op.unit = '0;
    op.resid = blk.resid();
    ops.push_back(op);
  endtask

  task automatic add_unit(slp_unit_t value);
    op_t op;
    mwalk.unit(value);
    op.is_unit = 1'b1;
    op.unit = value;
    op.resid = '0;
    ops.push_back(op);
  endtask

  // drivers

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_valid <= 1'b0;
      unit_valid <= 1'b0;
      resid <= '0;
      unit <= '0;
    end else begin
      logic busy;
      busy = resid_valid || unit_valid;
      if ((resid_valid && resid_ready) || (unit_valid && unit_ready)) begin
        void'(ops.pop_front());
        busy = 1'b0;
        resid_valid <= 1'b0;
        unit_valid  <= 1'b0;
      end
      if (abort) begin
        busy = 1'b0;
        resid_valid <= 1'b0;
        unit_valid  <= 1'b0;
      end else if (!busy && in_job && ops.size() != 0 && $urandom_range(0, 3) != 0) begin
        if (ops[0].is_unit) begin
          unit_valid <= 1'b1;
          unit <= ops[0].unit;
        end else begin
          resid_valid <= 1'b1;
          resid <= ops[0].resid;
        end
      end
    end
  end

  // record packet of the job: every beat full, the last one marked; like the job unit's
  // packet gate, the stream drops the rest of the packet on an abort
  logic abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rin_valid <= 1'b0;
      rin <= '0;
      abort_q <= 1'b0;
    end else begin
      logic busy;
      abort_q <= abort;
      busy = rin_valid;
      if (rin_valid && rin_ready) begin
        void'(beats.pop_front());
        busy = 1'b0;
        rin_valid <= 1'b0;
      end
      // an abort stays high until the next start, when the next packet may already be queued
      if (abort && !abort_q) begin
        beats.delete();
        busy = 1'b1;
        rin_valid <= 1'b0;
      end else if (!busy && in_job && beats_last && beats.size() != 0 && $urandom_range(
              0, 2
          ) != 0) begin
        rin_valid <= 1'b1;
        rin.data <= beats[0];
        rin.lo <= '0;
        rin.count <= 5'd16;
        rin.last <= (beats.size() == 1);
        rin.err <= 1'b0;
      end
    end
  end

  // engine

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_req_ready <= 1'b0;
    end else begin
      bin_req_ready <= ($urandom_range(0, 4) != 0);
      if (abort && bin_req_valid) fail("bin request offered while abort is high");
      if (bin_req_valid && bin_req_ready) begin
        int count;
        count = int'(bin_req.count);
        if (bin_req.kind == BinRegular && (count < 1 || count > 2)) fail("regular count");
        if (bin_req.kind == BinBypass && (count < 1 || count > 4)) fail("bypass count");
        if (!(bin_req.kind inside {BinRegular, BinBypass})) fail("walk sent a terminate or raw");
        for (int j = 0; j < count; j++) begin
          if (bin_ptr >= exp_bins.size()) begin
            fail("bin beyond the model's bins");
          end else if (exp_bins[bin_ptr].kind != bin_req.kind) begin
            fail($sformatf(
                 "bin %0d is %s, expected %s",
                 bin_ptr,
                 bin_req.kind.name(),
                 exp_bins[bin_ptr].kind.name()
                 ));
          end else if (bin_req.value[j] != exp_bins[bin_ptr].value) begin
            fail($sformatf(
                 "bin %0d value %0d, expected %0d",
                 bin_ptr,
                 bin_req.value[j],
                 exp_bins[bin_ptr].value
                 ));
          end else if (bin_req.kind == BinRegular && bin_req.ctx[j] != exp_bins[bin_ptr].ctx) begin
            fail($sformatf(
                 "bin %0d ctx %0d, expected %0d", bin_ptr, bin_req.ctx[j], exp_bins[bin_ptr].ctx));
          end
          bin_ptr++;
          bins_taken++;
        end
      end
      if (done_valid) begin
        if (exp_done.size() == 0) begin
          fail("done without a block");
        end else begin
          done_exp_t exp;
          exp = exp_done.pop_front();
          blocks_done++;
          if (done_cbf != exp.cbf || done_sb_count != exp.sb_count) begin
            fail($sformatf(
                 "done cbf %0d sb %0d, expected %0d %0d",
                 done_cbf,
                 done_sb_count,
                 exp.cbf,
                 exp.sb_count
                 ));
          end
          // done comes with the block's last request, counted above
          if (block_end.size() == 0 || bin_ptr != block_end[0]) begin
            fail($sformatf(
                 "block done at bin %0d, its bins end at %0d",
                 bin_ptr,
                 (block_end.size() != 0) ? block_end[0] : -1
                 ));
          end
          if (block_end.size() != 0) void'(block_end.pop_front());
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_abort <= 1'b0;
    else if (job_start) err_abort <= 1'b0;
    else if (err.valid) err_abort <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (got_err != ErrNone) fail("second error event");
      got_err = err.code;
    end
  end

  // jobs

  task automatic start_job(bit field);
    exp_bins.delete();
    block_end.delete();
    exp_done.delete();
    beats.delete();
    beats_last = 1'b0;
    bin_ptr = 0;
    exp_err = ErrNone;
    got_err = ErrNone;
    aborted = 1'b0;
    mwalk.start_job();
    coder.bin_trace.delete();
    coder.failed = 1'b0;
    coder.err = ErrNone;
    job_cfg = '0;
    job_cfg.standard = StdAvc;
    job_cfg.field_pic = field;
    job_cfg.record_len = '1;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start  <= 1'b0;
    host_abort <= 1'b0;
    in_job = 1'b1;
  endtask

  task automatic run_job(slp_job job, fault_e fault);
    int blocks;
    int victim;
    job_name = $sformatf("job %0d fault %s", job.tag, fault.name());
    start_job(job.field_pic);
    blocks = 0;
    foreach (job.items[i]) if (job.items[i].req.op == SynResidual) blocks++;
    victim = (fault != FaultNone && blocks != 0) ? $urandom_range(0, blocks - 1) : -1;
    blocks = 0;
    foreach (job.items[i]) begin
      if (job.items[i].req.op == SynUnit) begin
        add_unit(job.items[i].req.unit);
      end else if (job.items[i].req.op == SynResidual) begin
        slp_block blk;
        fault_e   this_fault;
        blk = job.items[i].blk;
        this_fault = (blocks == victim) ? fault : FaultNone;
        // faults on coefficients need a coded block
        if (this_fault inside {FaultEmpty, FaultStray} && blk.nonzero_count() == 0) begin
          this_fault = FaultHeader;
        end
        if (this_fault == FaultStray && !(blk.cat inside {1, 3, 4})) this_fault = FaultHeader;
        if (this_fault == FaultUnderrun && blk.nonzero_count() == 0) this_fault = FaultHeader;
        add_block(blk, job.field_pic, this_fault);
        blocks++;
        if (this_fault != FaultNone) break;
      end
    end
    // a few records past the last block stay unread in an aborted job
    if (exp_err inside {ErrRecordField, ErrRecordEmpty}) begin
      repeat ($urandom_range(0, 3)) beats.push_back(slp_beat_t'({$urandom, $urandom}));
    end
    beats_last = 1'b1;
    finish_job();
  endtask

  task automatic finish_job();
    int timeout;
    timeout = 0;
    while (timeout < 100000) begin
      @(posedge clk);
      timeout++;
      if (exp_err == ErrNone && ops.size() == 0 && exp_done.size() == 0 && idle) break;
      if (exp_err != ErrNone && got_err != ErrNone && idle && nbr_idle && beats.size() == 0) break;
      if (aborted && idle && nbr_idle && beats.size() == 0) break;
    end
    if (timeout >= 100000) begin
      fail($sformatf(
           "timeout with %0d requests, %0d blocks and %0d beats left",
           ops.size(),
           exp_done.size(),
           beats.size()
           ));
    end
    if (got_err != exp_err)
      fail($sformatf("error %s, expected %s", got_err.name(), exp_err.name()));
    if (exp_err == ErrNone && !aborted && bin_ptr != exp_bins.size()) begin
      fail($sformatf("%0d of %0d bins coded", bin_ptr, exp_bins.size()));
    end
    if (exp_err == ErrNone && beats.size() != 0) fail("records left unread");
    ops.delete();
    in_job = 1'b0;
    job_end <= 1'b1;
    @(posedge clk);
    job_end <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
  endtask

  // abort from outside the walk, as another unit's error raises it, on a request the
  // engine has not taken, or at the end when the job has no such cycle
  task automatic abort_job(slp_job job);
    job_name = $sformatf("job %0d abort", job.tag);
    start_job(job.field_pic);
    foreach (job.items[i]) begin
      if (job.items[i].req.op == SynUnit) add_unit(job.items[i].req.unit);
      else if (job.items[i].req.op == SynResidual)
        add_block(job.items[i].blk, job.field_pic, FaultNone);
    end
    beats_last = 1'b1;
    repeat ($urandom_range(0, 300)) @(posedge clk);
    while (!(bin_req_valid && !bin_req_ready)) begin
      if (ops.size() == 0 && exp_done.size() == 0 && idle) break;
      @(posedge clk);
    end
    if (bin_req_valid && !bin_req_ready) aborts_on_request++;
    host_abort <= 1'b1;
    aborted = 1'b1;
    finish_job();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    busy_cycles = 0;
    in_job = 1'b0;
    aborts_on_request = 0;
    host_abort = 1'b0;
    finished_o = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed + 1000;
    void'($urandom(seed));
    gen = new(seed);
    gen.max_mbs = 30;
    mwalk = new();
    coder = new(1);
    coder.keep_trace = 1;
    coder.ctx = '0;
    coder.start();

    rst_n = 1'b0;
    job_start = 1'b0;
    job_end = 1'b0;
    job_cfg = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_job(tb_avc.u_dec.level_script(1'b0, 900), FaultNone);
    run_job(tb_avc.u_dec.level_script(1'b1, 901), FaultNone);
    for (int j = 0; j < RandomJobs; j++) begin
      fault_e fault;
      fault = (j % 5 == 4) ? fault_e'($urandom_range(1, 4)) : FaultNone;
      run_job(gen.avc_job(j), fault);
      if (j % 10 == 3) abort_job(gen.avc_job(2000 + j));
      if (j == RandomJobs / 2) begin
        // reset in the middle of a job, then carry on
        slp_job job;
        job = gen.avc_job(999);
        start_job(job.field_pic);
        foreach (job.items[i]) begin
          if (job.items[i].req.op == SynUnit) add_unit(job.items[i].req.unit);
          else if (job.items[i].req.op == SynResidual)
            add_block(job.items[i].blk, job.field_pic, FaultNone);
        end
        beats_last = 1'b1;
        repeat ($urandom_range(10, 200)) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        ops.delete();
        beats.delete();
        in_job = 1'b0;
        rst_n <= 1'b1;
      end
    end

    $display("encoder: blocks %0d, bins %0d, %0d busy cycles (%0.2f bins per cycle)", blocks_done,
             bins_taken, busy_cycles, real'(bins_taken) / real'(busy_cycles));
    if (blocks_done < 1000) fail("too few blocks");
    $display("encoder: %0d aborts met a request on offer", aborts_on_request);
    if (aborts_on_request < 10) fail($sformatf("only %0d aborts met a request", aborts_on_request));
    finished_o = 1'b1;
  end

endmodule

module tb_avc;

  logic dec_finished;
  logic enc_finished;
  int   dec_errors;
  int   enc_errors;

  avc_dec_env u_dec (
      .finished_o(dec_finished),
      .errors_o  (dec_errors)
  );

  avc_enc_env u_enc (
      .finished_o(enc_finished),
      .errors_o  (enc_errors)
  );

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_avc seed %0d", seed);
    wait (dec_finished === 1'b1 && enc_finished === 1'b1);
    if (dec_errors == 0 && enc_errors == 0) $display("PASS tb_avc");
    else $display("FAIL tb_avc");
    $finish;
  end

endmodule
