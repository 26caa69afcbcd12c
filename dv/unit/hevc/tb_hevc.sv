`timescale 1ns / 1ps

module tb_hevc;

  import slp_pkg::*;
  import tb_hevc_pkg::*;

  logic clk;
  logic rst_n;

  logic job_start;
  slp_job_cfg_t job_cfg;
  logic abort;
  slp_resid_t resid;
  logic resid_valid;
  logic resid_ready;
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

  slp_hevc_dec u_dec (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (abort),
      .resid_i        (resid),
      .resid_valid_i  (resid_valid),
      .resid_ready_o  (resid_ready),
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

  // encoder walk
  logic e_job_start;
  slp_job_cfg_t e_job_cfg;
  logic e_abort;
  slp_resid_t e_resid;
  logic e_resid_valid;
  logic e_resid_ready;
  slp_rd_beat_t rin;
  logic rin_valid;
  logic rin_ready;
  slp_enc_bin_t e_req;
  logic e_req_valid;
  logic e_req_ready;
  logic e_done_valid;
  logic e_done_cbf;
  logic [SbCountW-1:0] e_done_sb_count;
  slp_err_ev_t e_err;
  logic e_idle;

  slp_hevc_enc u_enc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_start_i    (e_job_start),
      .job_cfg_i      (e_job_cfg),
      .abort_i        (e_abort),
      .resid_i        (e_resid),
      .resid_valid_i  (e_resid_valid),
      .resid_ready_o  (e_resid_ready),
      .rin_i          (rin),
      .rin_valid_i    (rin_valid),
      .rin_ready_o    (rin_ready),
      .bin_req_o      (e_req),
      .bin_req_valid_o(e_req_valid),
      .bin_req_ready_i(e_req_ready),
      .done_valid_o   (e_done_valid),
      .done_cbf_o     (e_done_cbf),
      .done_sb_count_o(e_done_sb_count),
      .err_o          (e_err),
      .idle_o         (e_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // expectations and stimulus of the running phase
  tb_bin_t ref_bins[$];
  tb_beat_t exp_beats[$];
  bit exp_hdr[$];
  int exp_done[$];
  // beats of each block still to be done, and the beats of done blocks against those taken,
  // so that an abort can be checked to leave the records of every done block complete
  int exp_blk_beats[$];
  longint beats_taken;
  longint beats_of_done;
  bit after_abort;
  // Bins left after each block still to be closed, and the edge that delivered the result
  // completing each block not yet done. An unflagged block is done in the cycle after that
  // result, which the checker samples two edges after the delivery.
  int bins_after[$];
  bit may_hold[$];
  longint closed_at[$];
  longint done_delays[4];
  slp_resid_t resid_q[$];
  int errors;
  longint cycle;

  // bin server settings
  int lat_extra;
  int req_ready_pct;
  int rec_ready_pct;
  int resid_gap;

  // bin server state
  typedef struct {
    slp_bin_res_t res;
    longint due;
    int left;
  } pend_t;
  pend_t pipe[$];
  longint last_due;
  bit sum_last;
  bit sum_any;
  bit ones_ok;

  // statistics
  longint n_req;
  longint n_drop;
  longint n_bins;
  longint n_regular;
  longint first_cycle;
  longint last_cycle;
  int err_seen[$];
  longint err_cycle;
  bit trace;
  longint idle_by_phase[16];
  // late choices of the decoder walk by phase, greater1 group after the first, and choice
  longint pick_seen[16][2][4];
  longint drop_by_phase[16];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, msg);
  endfunction

  function automatic void check_pick(string name, int phase, int later, int choice);
    $display("pick %s: %0d", name, pick_seen[phase][later][choice]);
    if (pick_seen[phase][later][choice] == 0) fail($sformatf("pick never taken: %s", name));
  endfunction

  // execute one accepted request against the reference bins, as the engine would
  function automatic slp_bin_res_t serve(slp_bin_req_t r);
    slp_bin_res_t res;
    bit s;
    bit v;
    int ctx;
    int avail;
    logic [3:0] pattern;
    logic [3:0] garbage;
    int commit;
    slp_next_e mode;

    res = '0;
    garbage = 4'($urandom);
    if (r.cond == CondOnes && !ones_ok) begin
      res.dropped = 1'b1;
      ones_ok = 0;
      n_drop++;
      return res;
    end
    case (r.kind)
      BinRegular: begin
        s   = (r.sel == SelLast) ? sum_last : (r.sel == SelAny) ? sum_any : 1'b0;
        ctx = (r.sel == SelNone) ? int'(r.ctx_a[0]) : int'(r.ctx_a[s]);
        if (ref_bins.size() == 0 || !ref_bins[0].regular || ref_bins[0].ctx != ctx) begin
          fail($sformatf(
               "regular bin: got ctx %0d, expected %s %0d",
               ctx,
               (ref_bins.size() == 0) ? "end" : ref_bins[0].regular ? "regular" : "bypass",
               (ref_bins.size() == 0) ? -1 : ref_bins[0].ctx
               ));
          return res;
        end
        v = ref_bins[0].value;
        void'(ref_bins.pop_front());
        res.count = 3'd1;
        res.value = {12'b0, garbage[3:1], v};
        mode = r.next[s][v];
        if (mode != NextNone) begin
          if (mode == NextIndex && int'(r.ctx_b[v]) == ctx)
            fail("NextIndex on the first bin's context");
          ctx = (mode == NextSame) ? ctx : int'(r.ctx_b[v]);
          if (ref_bins.size() == 0 || !ref_bins[0].regular || ref_bins[0].ctx != ctx) begin
            fail($sformatf(
                 "second regular bin: got ctx %0d, expected %s %0d",
                 ctx,
                 (ref_bins.size() == 0) ? "end" : ref_bins[0].regular ? "regular" : "bypass",
                 (ref_bins.size() == 0) ? -1 : ref_bins[0].ctx
                 ));
            return res;
          end
          res.count = 3'd2;
          res.value[1] = ref_bins[0].value;
          void'(ref_bins.pop_front());
        end
        sum_last = res.value[res.count-1];
        sum_any  = res.value[0] || (res.count == 3'd2 && res.value[1]);
        ones_ok  = res.value[0] && (res.count == 3'd1 || res.value[1]);
        n_bins += res.count;
        n_regular += res.count;
      end
      BinBypass: begin
        avail = 0;
        while (avail < int'(r.count) && avail < ref_bins.size() && !ref_bins[avail].regular) begin
          avail++;
        end
        pattern = '0;
        for (int j = 0; j < int'(r.count); j++) begin
          pattern[j] = (j < avail) ? ref_bins[j].value : 1'($urandom);
        end
        commit = int'(r.commit[pattern]);
        if (commit < 1 || commit > int'(r.count) || commit > avail) begin
          fail($sformatf(
               "bypass group: commit %0d of %0d with %0d bypass bins left", commit, r.count, avail
               ));
          return res;
        end
        for (int j = 0; j < commit; j++) void'(ref_bins.pop_front());
        res.count = 3'(commit);
        res.value = {12'b0, garbage};
        ones_ok   = (commit == int'(r.count));
        sum_any   = 1'b0;
        for (int j = 0; j < commit; j++) begin
          res.value[j] = pattern[j];
          ones_ok = ones_ok && pattern[j];
          sum_any = sum_any || pattern[j];
        end
        sum_last = pattern[commit-1];
        n_bins += commit;
      end
      default: fail("unexpected request kind");
    endcase
    return res;
  endfunction

  always @(posedge clk) begin
    pend_t p;
    if (!rst_n || abort || job_start) begin
      pipe.delete();
      bin_res_valid <= 1'b0;
      bin_req_ready <= 1'b0;
      sum_last = 0;
      sum_any  = 0;
      ones_ok  = 0;
      last_due = 0;
    end else begin
      if (bin_req_valid && bin_req_ready) begin
        if (trace) begin
          $display(
              "%0d req kind %0d cond %0d sel %0d a %0d/%0d next %0d%0d/%0d%0d b %0d/%0d cnt %0d next bin %s%0d=%0d",
              cycle, bin_req.kind, bin_req.cond, bin_req.sel, bin_req.ctx_a[0], bin_req.ctx_a[1],
              bin_req.next[0][0], bin_req.next[0][1], bin_req.next[1][0], bin_req.next[1][1],
              bin_req.ctx_b[0], bin_req.ctx_b[1], bin_req.count,
              (ref_bins.size() && ref_bins[0].regular) ? "r" : "b",
              ref_bins.size() ? ref_bins[0].ctx : -1, ref_bins.size() ? ref_bins[0].value : 0);
        end
        p.res = serve(bin_req);
        p.left = ref_bins.size();
        if (trace)
          $display(
              "%0d   -> dropped %0d count %0d value %b",
              cycle,
              p.res.dropped,
              p.res.count,
              p.res.value[3:0]
          );
        p.due = cycle + 2 + ((lat_extra > 0) ? $urandom_range(lat_extra) : 0);
        if (p.due <= last_due) p.due = last_due + 1;
        last_due = p.due;
        pipe.push_back(p);
        n_req++;
        if (first_cycle < 0) first_cycle = cycle;
        last_cycle = cycle;
      end
      if (pipe.size() != 0 && pipe[0].due <= cycle + 1) begin
        bin_res <= pipe[0].res;
        bin_res_valid <= 1'b1;
        if (bins_after.size() != 0 && !pipe[0].res.dropped && pipe[0].left <= bins_after[0]) begin
          void'(bins_after.pop_front());
          closed_at.push_back(cycle);
        end
        void'(pipe.pop_front());
      end else begin
        bin_res_valid <= 1'b0;
        bin_res <= slp_bin_res_t'($urandom);
      end
      bin_req_ready <= ($urandom_range(99) < req_ready_pct);
      if (first_cycle >= 0 && !bin_req_valid && !idle) begin
        idle_by_phase[u_dec.u_req.state_q.phase]++;
      end
      if (!u_dec.u_req.hold_q) begin
        pick_seen[u_dec.u_req.state_q.phase][u_dec.u_req.state_q.phase == slp_hevc_pkg::PhGt1 &&
                                             u_dec.u_req.state_q.issued != 0][u_dec.u_req.pick]++;
      end
    end
  end

  // residual requests with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      resid_valid <= 1'b0;
    end else begin
      if (resid_valid && resid_ready) begin
        void'(resid_q.pop_front());
        resid_valid <= 1'b0;
      end
      if (abort || job_start) begin
        resid_valid <= 1'b0;
      end else if ((!resid_valid || resid_ready) && resid_q.size() != 0 && $urandom_range(
              99
          ) >= resid_gap) begin
        resid <= resid_q[0];
        resid_valid <= 1'b1;
      end
    end
  end

  // records and done responses
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) begin
        if (exp_beats.size() == 0) begin
          fail("record beat with none expected");
        end else begin
          if (rec.data !== exp_beats[0] || rec.hdr !== exp_hdr[0]) begin
            fail($sformatf(
                 "record beat: got %s %h, expected %s %h",
                 rec.hdr ? "hdr" : "coef",
                 rec.data,
                 exp_hdr[0] ? "hdr" : "coef",
                 exp_beats[0]
                 ));
          end
          if (after_abort && rec.hdr && beats_taken >= beats_of_done) begin
            fail("header of a block that was not done written after the abort");
          end
          void'(exp_beats.pop_front());
          void'(exp_hdr.pop_front());
          beats_taken++;
        end
      end
      if (done_valid) begin
        if (after_abort) fail("done after the abort");
        if (exp_blk_beats.size() != 0) begin
          beats_of_done += exp_blk_beats.pop_front();
        end
        if (closed_at.size() == 0) begin
          fail("done before the result that completes the block");
        end else begin
          done_delays[(cycle - closed_at[0] > 3) ? 3 : cycle - closed_at[0]]++;
          if (!may_hold[0] && cycle - closed_at[0] != 2) begin
            fail($sformatf("done %0d edges after the block's last result, expected 2",
                           cycle - closed_at[0]));
          end
          void'(closed_at.pop_front());
          void'(may_hold.pop_front());
        end
        if (exp_done.size() == 0) begin
          fail("done with none expected");
        end else begin
          if (!done_cbf || int'(done_sb_count) != exp_done[0]) begin
            fail($sformatf("done: sb_count %0d, expected %0d", done_sb_count, exp_done[0]));
          end
          void'(exp_done.pop_front());
          last_cycle = cycle;
        end
      end
      if (err.valid) begin
        if (err_seen.size() == 0) err_cycle = cycle;
        err_seen.push_back(int'(err.code));
        if (trace) begin
          $display("%0d err %h: blk %0d/%0d/%0d x %0d y %0d sfx %b/%0d", cycle, err.code,
                   u_dec.u_res.state_q.blk.log2_size, u_dec.u_res.state_q.blk.c_idx,
                   u_dec.u_res.state_q.blk.scan_idx, u_dec.u_res.state_q.x_prefix,
                   u_dec.u_res.state_q.y_prefix, u_dec.u_res.state_q.suffix_bits,
                   u_dec.u_res.state_q.suffix_count);
        end
      end
      rec_ready <= ($urandom_range(99) < rec_ready_pct);
      cycle <= cycle + 1;
    end
  end

  // encoder side: record beats in, bins out
  tb_bin_t e_ref[$];
  tb_beat_t rin_q[$];
  bit rin_last_q[$];
  slp_resid_t e_resid_q[$];
  int e_exp_done[$];
  int e_err_seen[$];
  int rin_gap;
  int e_ready_pct;
  longint e_bins;
  longint e_req_count;
  longint e_first;
  longint e_last;
  bit e_check;

  // the walk is busy from taking a block until its done, unless an error stopped it
  int e_open;
  bit e_halted;

  always @(posedge clk) begin
    if (!rst_n || e_abort || e_job_start) begin
      e_open   = 0;
      e_halted = 1'b0;
    end else begin
      e_halted = e_halted || e_err.valid;
      if (e_done_valid && e_open > 0) e_open--;
      if (e_open > 0 && e_idle && !e_halted) fail("encoder walk idle with a block under way");
      if (e_resid_valid && e_resid_ready) e_open++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e_resid_valid <= 1'b0;
      rin_valid <= 1'b0;
      e_req_ready <= 1'b0;
    end else begin
      if (e_resid_valid && e_resid_ready) begin
        void'(e_resid_q.pop_front());
        e_resid_valid <= 1'b0;
      end
      if (e_abort || e_job_start) begin
        e_resid_valid <= 1'b0;
      end else if ((!e_resid_valid || e_resid_ready) && e_resid_q.size() != 0 && $urandom_range(
              99
          ) >= resid_gap) begin
        e_resid <= e_resid_q[0];
        e_resid_valid <= 1'b1;
      end
      if (rin_valid && rin_ready) begin
        if (e_abort) fail("record beat taken during an abort");
        void'(rin_q.pop_front());
        void'(rin_last_q.pop_front());
        rin_valid <= 1'b0;
      end
      // like the job unit's packet gate, the stream drops the rest of the packet on an abort
      if (e_abort) begin
        rin_q.delete();
        rin_last_q.delete();
        rin_valid <= 1'b0;
      end else if ((!rin_valid || rin_ready) && rin_q.size() != 0 && $urandom_range(
              99
          ) >= rin_gap) begin
        rin.data <= rin_q[0];
        rin.lo <= '0;
        rin.count <= 5'd16;
        rin.last <= rin_last_q[0];
        rin.err <= 1'b0;
        rin_valid <= 1'b1;
      end

      // every bin of every request against the reference stream
      if (e_req_valid && e_req_ready) begin
        if (e_first < 0) e_first = cycle;
        e_last = cycle;
        if (trace) begin
          $display("%0d enc kind %0d cnt %0d ctx %0d/%0d val %b", cycle, e_req.kind, e_req.count,
                   e_req.ctx[0], e_req.ctx[1], e_req.value[3:0]);
        end
      end
      if (trace && u_enc.u_emit.builder_take) begin
        $display("%0d take kind %0d sb %0d sig %b count %0d signs %0d need %b", cycle,
                 u_enc.u_emit.prep_i.kind, u_enc.u_emit.prep_i.sb, u_enc.u_emit.prep_i.sig,
                 u_enc.u_emit.prep_i.sig_count, u_enc.u_emit.prep_i.sign_count,
                 u_enc.u_emit.prep_i.need);
      end
      if (trace && (u_enc.u_emit.join0_len != 0 || u_enc.u_emit.segment_push)) begin
        $display("%0d bld %0d add %0d+%0d push %0d len %0d mask %b", cycle, u_enc.u_emit.builder_q,
                 u_enc.u_emit.join0_len, u_enc.u_emit.join1_len, u_enc.u_emit.segment_push,
                 u_enc.u_emit.segment_in.len, u_enc.u_emit.level_mask_q);
      end
      if (e_req_valid && e_req_ready) begin
        e_req_count++;
        for (int j = 0; j < int'(e_req.count) && e_check; j++) begin
          if (e_ref.size() == 0) begin
            fail("encoder bin with none expected");
            break;
          end
          if (e_req.kind == BinRegular) begin
            if (!e_ref[0].regular || e_ref[0].ctx != int'(e_req.ctx[j]) ||
                e_ref[0].value != e_req.value[j]) begin
              fail($sformatf(
                   "encoder regular bin %0d: ctx %0d value %0d, expected %s %0d value %0d",
                   e_bins,
                   e_req.ctx[j],
                   e_req.value[j],
                   e_ref[0].regular ? "regular" : "bypass",
                   e_ref[0].ctx,
                   e_ref[0].value
                   ));
            end
          end else if (e_req.kind != BinBypass || e_ref[0].regular ||
                       e_ref[0].value != e_req.value[j]) begin
            fail($sformatf(
                 "encoder bypass bin %0d: value %0d, expected %s value %0d",
                 e_bins,
                 e_req.value[j],
                 e_ref[0].regular ? "regular" : "bypass",
                 e_ref[0].value
                 ));
          end
          void'(e_ref.pop_front());
          e_bins++;
        end
        if (e_req.kind == BinRegular && (e_req.count < 5'd1 || e_req.count > 5'd2)) begin
          fail("encoder regular request count");
        end
        if (e_req.kind == BinBypass && (e_req.count < 5'd1 || e_req.count > 5'd4)) begin
          fail("encoder bypass request count");
        end
      end
      if (e_done_valid && e_check) begin
        if (e_exp_done.size() == 0) begin
          fail("encoder done with none expected");
        end else begin
          if (!e_done_cbf || int'(e_done_sb_count) != e_exp_done[0]) begin
            fail($sformatf(
                 "encoder done: sb_count %0d, expected %0d", e_done_sb_count, e_exp_done[0]));
          end
          void'(e_exp_done.pop_front());
          e_last = cycle;
        end
      end
      if (e_err.valid) e_err_seen.push_back(int'(e_err.code));
      e_req_ready <= ($urandom_range(99) < e_ready_pct);
    end
  end

  task automatic start_enc_job(bit sign_hiding);
    @(negedge clk);
    e_job_cfg = '0;
    e_job_cfg.standard = StdHevc;
    e_job_cfg.sign_hiding = sign_hiding;
    e_job_start = 1'b1;
    @(negedge clk);
    e_job_start = 1'b0;
  endtask

  // record packet of the blocks: header first, then two beats per listed sub-block
  task automatic load_enc(ref tb_block_t blks[$], input bit sign_hiding);
    tb_beat_t beats[$];
    int sb_count;
    foreach (blks[i]) begin
      code_block(blks[i], sign_hiding, e_ref);
      decoder_beats(blks[i], beats, sb_count);
      rin_q.push_back(beats[beats.size()-1]);
      rin_last_q.push_back(0);
      for (int j = 0; j < beats.size() - 1; j++) begin
        rin_q.push_back(beats[j]);
        rin_last_q.push_back(0);
      end
      e_exp_done.push_back(sb_count);
      e_resid_q.push_back(resid_of(blks[i]));
    end
    if (rin_last_q.size() != 0) rin_last_q[rin_last_q.size()-1] = 1;
  endtask

  task automatic run_enc(string name, ref tb_block_t blks[$], input bit sign_hiding,
                         input bit measure = 0);
    longint start;
    int errors_before;
    errors_before = errors;
    start_enc_job(sign_hiding);
    e_ref.delete();
    rin_q.delete();
    rin_last_q.delete();
    e_exp_done.delete();
    e_err_seen.delete();
    load_enc(blks, sign_hiding);
    e_bins = 0;
    e_req_count = 0;
    e_first = -1;
    start = cycle;
    while ((e_exp_done.size() != 0 || e_ref.size() != 0 || !e_idle) &&
           cycle - start < 200000 + 200 * blks.size()) begin
      @(posedge clk);
    end
    if (e_exp_done.size() != 0 || e_ref.size() != 0) begin
      $display("state: read %0d pending %0d halt %0d resid v/r %b%b rin v/r %b%b item %0d",
               u_enc.u_read.state_q, u_enc.u_read.pending_valid_q, u_enc.u_read.halt_q,
               e_resid_valid, e_resid_ready, rin_valid, rin_ready, u_enc.u_read.item_valid_q);
      fail($sformatf(
           "%s: timeout with %0d blocks and %0d bins left", name, e_exp_done.size(), e_ref.size()));
    end
    if (e_err_seen.size() != 0) fail($sformatf("%s: error event %h", name, e_err_seen[0]));
    if (rin_q.size() != 0) fail($sformatf("%s: %0d record beats left", name, rin_q.size()));
    $display("%s: %0d blocks, %0d bins in %0d requests, %0d cycles", name, blks.size(), e_bins,
             e_req_count, e_last - e_first + 1);
    if (measure) begin
      $display("%s: %.3f bins per cycle", name, real'(e_bins) / real'(e_last - e_first + 1));
    end
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  // a job whose record stream must end in the given error; the job is then aborted
  task automatic run_enc_err(string name, ref tb_block_t blks[$], input int code, input int fault);
    longint start;
    int errors_before;
    slp_rec_hdr_t hdr;
    errors_before = errors;
    start_enc_job(1);
    e_ref.delete();
    rin_q.delete();
    rin_last_q.delete();
    e_exp_done.delete();
    e_err_seen.delete();
    load_enc(blks, 1);
    e_ref.delete();
    e_exp_done.delete();
    e_check = 0;
    hdr = slp_rec_hdr_t'(rin_q[0]);
    case (fault)
      0: hdr.blk_tag = hdr.blk_tag + 1'b1;
      1: hdr.sb_count = hdr.sb_count + 1'b1;
      2: begin
        // the first listed sub-block without a nonzero coefficient
        rin_q[1] = '0;
        rin_q[2] = '0;
      end
      3: begin
        // a second residual request after the packet has ended
        e_resid_q.push_back(e_resid_q[0]);
      end
      4: begin
        // the hidden sign of the first sub-block's DC coefficient turned over
        rin_q[1][15:0] = -rin_q[1][15:0];
      end
      default: hdr.magic = 4'h0;
    endcase
    rin_q[0] = tb_beat_t'(hdr);
    start = cycle;
    while (e_err_seen.size() == 0 && cycle - start < 20000) @(posedge clk);
    repeat ($urandom_range(5)) @(posedge clk);
    if (e_err_seen.size() != 1 || e_err_seen[0] != code) begin
      fail($sformatf(
           "%s: expected error %h, saw %0d errors (first %h)",
           name,
           code,
           e_err_seen.size(),
           (e_err_seen.size() != 0) ? e_err_seen[0] : 0
           ));
    end
    @(negedge clk);
    e_abort = 1'b1;
    @(negedge clk);
    e_abort = 1'b0;
    e_resid_q.delete();
    start = cycle;
    while (!e_idle && cycle - start < 2000) @(posedge clk);
    if (!e_idle) fail($sformatf("%s: not idle after the abort", name));
    e_check = 1;
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  // A record error in the last of several blocks. The reader finds it while the blocks
  // ahead still issue their bins, and they must all be done before the error is raised.
  task automatic run_enc_err_late(string name, ref tb_block_t blks[$], input int code,
                                  input int fault);
    longint start;
    int errors_before;
    int at;
    int tail_bins;
    tb_block_t head[$];
    tb_block_t last[$];
    slp_rec_hdr_t hdr;
    errors_before = errors;
    start_enc_job(0);
    e_ref.delete();
    rin_q.delete();
    rin_last_q.delete();
    e_exp_done.delete();
    e_err_seen.delete();
    head = blks[0:blks.size()-2];
    last.push_back(blks[blks.size()-1]);
    load_enc(head, 0);
    at = rin_q.size();
    tail_bins = e_ref.size();
    load_enc(last, 0);
    tail_bins = e_ref.size() - tail_bins;
    rin_last_q[at-1] = 0;
    void'(e_exp_done.pop_back());
    case (fault)
      0: begin
        hdr = slp_rec_hdr_t'(rin_q[at]);
        hdr.magic = 4'hC;
        rin_q[at] = tb_beat_t'(hdr);
      end
      1: begin
        rin_q[at+1] = '0;
        rin_q[at+2] = '0;
      end
      default: begin
        while (rin_q.size() > at) begin
          void'(rin_q.pop_back());
          void'(rin_last_q.pop_back());
        end
        rin_last_q[at-1] = 1;
      end
    endcase
    start = cycle;
    while (e_err_seen.size() == 0 && cycle - start < 200000) @(posedge clk);
    if (e_err_seen.size() != 1 || e_err_seen[0] != code) begin
      fail($sformatf(
           "%s: expected error %h, saw %0d errors (first %h)",
           name,
           code,
           e_err_seen.size(),
           (e_err_seen.size() != 0) ? e_err_seen[0] : 0
           ));
    end
    if (e_exp_done.size() != 0 || e_ref.size() > tail_bins) begin
      fail($sformatf("%s: error with %0d blocks and %0d bins ahead of the failing block left",
                     name, e_exp_done.size(), e_ref.size() - tail_bins));
    end
    repeat ($urandom_range(5)) @(posedge clk);
    @(negedge clk);
    e_abort = 1'b1;
    @(negedge clk);
    e_abort = 1'b0;
    e_resid_q.delete();
    e_ref.delete();
    start = cycle;
    while (!e_idle && cycle - start < 2000) @(posedge clk);
    if (!e_idle) fail($sformatf("%s: not idle after the abort", name));
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  task automatic start_job(bit sign_hiding, input logic [LenW-1:0] capacity = '1);
    @(negedge clk);
    job_cfg = '0;
    job_cfg.standard = StdHevc;
    job_cfg.sign_hiding = sign_hiding;
    job_cfg.record_len = capacity;
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  task automatic load_blocks(ref tb_block_t blks[$], input bit sign_hiding);
    tb_beat_t beats[$];
    int sb_count;
    tb_bin_t stream[$];
    bit big;
    exp_blk_beats.delete();
    beats_taken = 0;
    beats_of_done = 0;
    after_abort = 0;
    bins_after.delete();
    may_hold.delete();
    closed_at.delete();
    for (int i = blks.size() - 1; i >= 0; i--) begin
      bins_after.push_front(stream.size());
      code_block(blks[i], sign_hiding, stream);
      big = 0;
      foreach (blks[i].coef[n]) big = big || blks[i].coef[n] > 16385 || blks[i].coef[n] < -16385;
      may_hold.push_front(big);
    end
    foreach (blks[i]) begin
      code_block(blks[i], sign_hiding, ref_bins);
      decoder_beats(blks[i], beats, sb_count);
      foreach (beats[j]) begin
        exp_beats.push_back(beats[j]);
        exp_hdr.push_back(j == beats.size() - 1);
      end
      exp_blk_beats.push_back(beats.size());
      exp_done.push_back(sb_count);
      resid_q.push_back(resid_of(blks[i]));
    end
  endtask

  // a decoder job of the given blocks, with nothing left of the job before
  task automatic begin_dec_job(ref tb_block_t blks[$], input bit sign_hiding,
                               input logic [LenW-1:0] capacity = '1);
    start_job(sign_hiding, capacity);
    ref_bins.delete();
    exp_beats.delete();
    exp_hdr.delete();
    exp_done.delete();
    err_seen.delete();
    load_blocks(blks, sign_hiding);
  endtask

  // run blocks through the decoder walk and check every record and response
  task automatic run_dec(string name, ref tb_block_t blks[$], input bit sign_hiding,
                         input bit measure = 0);
    longint start;
    int errors_before;
    errors_before = errors;
    begin_dec_job(blks, sign_hiding);
    n_req = 0;
    n_drop = 0;
    n_bins = 0;
    n_regular = 0;
    first_cycle = -1;
    foreach (idle_by_phase[i]) idle_by_phase[i] = 0;
    start = cycle;
    while ((exp_done.size() != 0 || exp_beats.size() != 0 || !idle) &&
           cycle - start < 200000 + 200 * blks.size()) begin
      @(posedge clk);
    end
    if (exp_done.size() != 0 || exp_beats.size() != 0) begin
      $display(
          "state: ph %0d out %0d hold %0d pend %0d halt %0d rs sb %0d in_sb %0d active %0d used %0d",
          u_dec.u_req.state_q.phase, u_dec.u_req.outstanding_q, u_dec.u_req.hold_q,
          u_dec.u_req.pending_valid_q, u_dec.halt_q, u_dec.u_res.state_q.sub_block,
          u_dec.u_res.state_q.in_sub_block, u_dec.u_res.state_q.active, u_dec.rec_used);
      fail($sformatf(
           "%s: timeout with %0d blocks and %0d beats left", name, exp_done.size(), exp_beats.size()
           ));
    end
    if (ref_bins.size() != 0) fail($sformatf("%s: %0d bins left unread", name, ref_bins.size()));
    if (err_seen.size() != 0) fail($sformatf("%s: error event %h", name, err_seen[0]));
    $display("%s: %0d blocks, %0d bins (%0d regular) in %0d requests (%0d dropped), %0d cycles",
             name, blks.size(), n_bins, n_regular, n_req, n_drop, last_cycle - first_cycle + 1);
    if (measure) begin
      $display("%s: %.3f requests per cycle, %.3f bins per cycle", name,
               real'(n_req) / real'(last_cycle - first_cycle + 1),
               real'(n_bins) / real'(last_cycle - first_cycle + 1));
    end
    if (measure) begin
      $write("%s: idle cycles by phase:", name);
      for (int i = 0; i < 16; i++)
      if (idle_by_phase[i] != 0) $write(" %0d:%0d", i, idle_by_phase[i]);
      $write("\n");
    end
    $display("%s: done delays of 2, 3 and more edges: %0d %0d %0d", name, done_delays[2],
             done_delays[3], done_delays[0] + done_delays[1]);
    done_delays = '{default: 0};
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  function automatic tb_block_t new_block(int log2_size, int c_idx, int scan_idx, bit tq_bypass,
                                          int tag);
    tb_block_t blk;
    blk.log2_size = log2_size;
    blk.c_idx = c_idx;
    blk.scan_idx = scan_idx;
    blk.tq_bypass = tq_bypass;
    blk.blk_tag = tag;
    blk.coef = new[1 << (2 * log2_size)];
    foreach (blk.coef[i]) blk.coef[i] = 0;
    return blk;
  endfunction

  function automatic void random_blocks(ref tb_block_t blks[$], input int count,
                                        input bit sign_hiding);
    tb_block_t blk;
    int log2_size;
    int c_idx;
    int scan_idx;
    for (int i = 0; i < count; i++) begin
      log2_size = 2 + $urandom_range(3);
      c_idx = $urandom_range(2);
      scan_idx = (log2_size <= 3) ? $urandom_range(2) : 0;
      if ($urandom_range(9) == 0) scan_idx = $urandom_range(2);
      blk = new_block(log2_size, c_idx, scan_idx, $urandom_range(7) == 0, $urandom_range(65535));
      random_block(blk, $urandom_range(2), sign_hiding);
      blks.push_back(blk);
    end
  endfunction

  // position (x, y) of scan position n of sub-block i
  function automatic void scan_xy(tb_block_t blk, int i, int n, output int x, output int y);
    int sb_scan [$];
    int pos_scan[$];
    scan_order(blk.log2_size - 2, blk.scan_idx, sb_scan);
    scan_order(2, blk.scan_idx, pos_scan);
    x = (sb_scan[i] % 16) * 4 + pos_scan[n] % 16;
    y = (sb_scan[i] / 16) * 4 + pos_scan[n] / 16;
  endfunction

  function automatic void set_scan(ref tb_block_t blk, input int i, input int n, input int value);
    int x;
    int y;
    scan_xy(blk, i, n, x, y);
    blk.coef[y*(1<<blk.log2_size)+x] = value;
  endfunction

  // eight levels of 1 ahead of an escape, so that the escape is coded with rice 0
  function automatic tb_block_t escape_block(int value, int tag);
    tb_block_t blk;
    blk = new_block(2, 0, 0, 0, tag);
    for (int n = 15; n >= 7; n--) set_scan(blk, 0, n, 1);
    set_scan(blk, 0, 6, value);
    return blk;
  endfunction

  function automatic void corner_blocks(ref tb_block_t blks[$]);
    tb_block_t blk;

    // 32x32 with the last coefficient at the final scan position, every scan
    for (int scan = 0; scan < 3; scan++) begin
      blk = new_block(5, 0, scan, 0, 100 + scan);
      random_block(blk, 1, 1);
      set_scan(blk, 63, 15, 5);
      fix_hidden_signs(blk, 1);
      blks.push_back(blk);
    end

    // the longest legal escapes: 17 prefix ones with rice 0
    blks.push_back(escape_block(32767, 110));
    blks.push_back(escape_block(-32768, 111));
    blk = escape_block(-32768, 112);
    blk.tq_bypass = 1;
    blks.push_back(blk);

    // sign hiding with first and last significant positions 3 and 4 apart
    for (int gap = 3; gap <= 4; gap++) begin
      for (int parity = 0; parity < 2; parity++) begin
        blk = new_block(3, 1, 0, 0, 120 + 2 * gap + parity);
        set_scan(blk, 3, 10, 2 + parity);
        set_scan(blk, 3, 10 - gap, -1);
        set_scan(blk, 0, 0, 1);
        fix_hidden_signs(blk, 1);
        blks.push_back(blk);
      end
    end

    // every coefficient of a 4x4 nonzero; a lone DC; last position only
    blk = new_block(2, 2, 1, 0, 130);
    foreach (blk.coef[i]) blk.coef[i] = (i % 3 == 0) ? -2 : 1 + i;
    fix_hidden_signs(blk, 1);
    blks.push_back(blk);
    blk = new_block(4, 0, 0, 0, 131);
    blk.coef[0] = -1;
    blks.push_back(blk);
    blk = new_block(5, 0, 0, 0, 132);
    set_scan(blk, 40, 9, 3);
    blks.push_back(blk);

    // inferred DC in a middle sub-block, and sub-block 0 left empty
    blk = new_block(4, 0, 0, 0, 133);
    set_scan(blk, 12, 4, 7);
    set_scan(blk, 6, 0, -3);
    blks.push_back(blk);
  endfunction

  // abort the encoder in the middle of a job; the stream drops the rest of the record packet
  task automatic run_enc_cut(string name, ref tb_block_t blks[$]);
    longint start;
    int errors_before;
    errors_before = errors;
    start_enc_job(1);
    e_ref.delete();
    rin_q.delete();
    rin_last_q.delete();
    e_err_seen.delete();
    load_enc(blks, 1);
    repeat (50 + $urandom_range(200)) @(posedge clk);
    @(negedge clk);
    e_abort = 1'b1;
    @(negedge clk);
    e_abort = 1'b0;
    e_resid_q.delete();
    e_exp_done.delete();
    e_ref.delete();
    start = cycle;
    while (!e_idle && cycle - start < 5000) @(posedge clk);
    if (!e_idle) fail($sformatf("%s: not idle after the abort", name));
    if (e_err_seen.size() != 0) fail($sformatf("%s: error %h", name, e_err_seen[0]));
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  // a job that must end in the given error; the job is then aborted
  task automatic run_dec_err(string name, ref tb_block_t blks[$], input int code,
                             input int insert_one = 0, input bit bad_request = 0);
    longint start;
    int errors_before;
    int run;
    errors_before = errors;
    begin_dec_job(blks, 1);
    exp_beats.delete();
    exp_hdr.delete();
    exp_done.delete();
    if (bad_request) begin
      resid_q.push_back(resid_q[0]);
      resid_q[0].log2_size = 3'd6;
    end
    if (insert_one) begin
      // lengthen the first run of seventeen bypass ones to eighteen
      run = 0;
      foreach (ref_bins[i]) begin
        run = (!ref_bins[i].regular && ref_bins[i].value) ? run + 1 : 0;
        if (run == 17) begin
          ref_bins.insert(i, ref_bins[i]);
          break;
        end
      end
      for (int i = 0; i < 64; i++) begin
        tb_bin_t b;
        b.regular = 0;
        b.ctx = 0;
        b.value = $urandom_range(1);
        ref_bins.push_back(b);
      end
    end
    start = cycle;
    while (err_seen.size() == 0 && cycle - start < 20000) @(posedge clk);
    repeat ($urandom_range(5)) @(posedge clk);
    if (err_seen.size() != 1 || err_seen[0] != code) begin
      fail($sformatf(
           "%s: expected error %h, saw %0d errors (first %h)",
           name,
           code,
           err_seen.size(),
           (err_seen.size() != 0) ? err_seen[0] : 0
           ));
    end
    @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    resid_q.delete();
    start = cycle;
    while (!idle && cycle - start < 100) @(posedge clk);
    if (!idle) fail($sformatf("%s: not idle after the abort", name));
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  // the job's first error, which must be its only one and of the given code
  task automatic wait_one_error(string name, int code, string what, output bit ok);
    longint start;
    start = cycle;
    while (err_seen.size() == 0 && cycle - start < 20000) @(posedge clk);
    ok = err_seen.size() == 1 && err_seen[0] == code;
    if (!ok) fail($sformatf("%s: expected %s, saw %0d errors", name, what, err_seen.size()));
  endtask

  // After the error of block bad of count, every block before it is done. A host abort a
  // few cycles later leaves the walk idle with the records of every done block complete.
  task automatic abort_after_error(string name, int count, int bad);
    longint start;
    if (exp_done.size() != count - bad) begin
      fail($sformatf("%s: %0d blocks done, expected %0d", name, count - exp_done.size(), bad));
    end
    repeat ($urandom_range(5)) @(posedge clk);
    @(negedge clk);
    abort = 1'b1;
    after_abort = 1;
    @(negedge clk);
    abort = 1'b0;
    resid_q.delete();
    start = cycle;
    while (!idle && cycle - start < 200) @(posedge clk);
    if (!idle) fail($sformatf("%s: not idle after the abort", name));
    if (beats_taken < beats_of_done) fail($sformatf("%s: records of done blocks missing", name));
    after_abort = 0;
    exp_beats.delete();
    exp_hdr.delete();
    exp_done.delete();
  endtask

  // Abort or reset in the middle of a job, then a clean job. After an abort every done block's
  // records must arrive complete, followed at most by sub-block beats of the open block. With
  // after_done set, the abort comes in the cycle after that many done pulses, as an error of
  // the next block's first bins would.
  task automatic run_dec_cut(string name, ref tb_block_t blks[$], input bit use_reset,
                             input int after_done = 0);
    longint start;
    int errors_before;
    int dones_left;
    errors_before = errors;
    begin_dec_job(blks, 1);
    if (after_done > 0) begin
      dones_left = exp_done.size() - after_done;
      start = cycle;
      while (exp_done.size() > dones_left && cycle - start < 100000) @(posedge clk);
      if (exp_done.size() > dones_left) fail($sformatf("%s: block %0d never done", name, after_done));
    end else begin
      repeat (50 + $urandom_range(200)) @(posedge clk);
    end
    @(negedge clk);
    if (use_reset) rst_n = 1'b0;
    else abort = 1'b1;
    after_abort = !use_reset;
    @(negedge clk);
    rst_n = 1'b1;
    abort = 1'b0;
    resid_q.delete();
    start = cycle;
    while (!idle && cycle - start < 200) @(posedge clk);
    if (!idle) fail($sformatf("%s: not idle after the cut", name));
    if (!use_reset && beats_taken < beats_of_done) begin
      fail($sformatf("%s: %0d record beats of done blocks missing after the abort", name,
                     beats_of_done - beats_taken));
    end
    if (err_seen.size() != 0) fail($sformatf("%s: error %h", name, err_seen[0]));
    dones_left = exp_done.size();
    after_abort = 0;
    exp_beats.delete();
    exp_hdr.delete();
    exp_done.delete();
    $display("%s: %0d of %0d blocks done, %0d record beats after them: %s", name,
             blks.size() - dones_left, blks.size(), beats_taken - beats_of_done,
             (errors == errors_before) ? "ok" : "failed");
  endtask

  // Blocks with a record capacity that block bad exceeds by one beat. The overflow must come
  // in the cycle of that block's last result, after the done of every block before it.
  task automatic run_dec_full(string name, ref tb_block_t blks[$], input int bad);
    tb_beat_t beats[$];
    int sb_count;
    longint capacity;
    int errors_before;
    bit ok;
    errors_before = errors;
    capacity = 0;
    for (int i = 0; i <= bad; i++) begin
      decoder_beats(blks[i], beats, sb_count);
      capacity += 16 * beats.size();
    end
    begin_dec_job(blks, 1, LenW'(capacity - 16));
    wait_one_error(name, ErrRecordOverflow, "a record overflow", ok);
    if (ok && (closed_at.size() != 1 || err_cycle != closed_at[0] + 1)) begin
      fail($sformatf("%s: overflow %0d edges after the block's last result", name,
                     (closed_at.size() != 0) ? err_cycle - closed_at[$] : -1));
    end
    abort_after_error(name, blks.size(), bad);
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  // A level out of range in a block that others follow. The blocks ahead of it must be done
  // with their records, and no bin after the bad sub-block may be requested before the error.
  task automatic run_dec_range(string name, ref tb_block_t blks[$], input int bad);
    tb_bin_t later[$];
    int errors_before;
    bit ok;
    errors_before = errors;
    begin_dec_job(blks, 1);
    for (int i = bad + 1; i < blks.size(); i++) code_block(blks[i], 1, later);
    wait_one_error(name, ErrLevelRange, "a level range error", ok);
    if (ref_bins.size() != later.size()) begin
      fail($sformatf("%s: %0d bins after the bad sub-block requested before the error", name,
                     later.size() - ref_bins.size()));
    end
    abort_after_error(name, blks.size(), bad);
    $display("%s: %s", name, (errors == errors_before) ? "ok" : "failed");
  endtask

  initial begin
    tb_block_t blks[$];
    int seed;
    int nblk;

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    job_start = 1'b0;
    job_cfg = '0;
    abort = 1'b0;
    bin_req_ready = 1'b0;
    bin_res_valid = 1'b0;
    bin_res = '0;
    resid_valid = 1'b0;
    resid = '0;
    rec_ready = 1'b0;
    lat_extra = 0;
    req_ready_pct = 100;
    rec_ready_pct = 100;
    resid_gap = 0;
    e_job_start = 1'b0;
    e_job_cfg = '0;
    e_abort = 1'b0;
    e_resid = '0;
    e_resid_valid = 1'b0;
    rin = '0;
    rin_valid = 1'b0;
    e_req_ready = 1'b0;
    rin_gap = 0;
    e_ready_pct = 100;
    e_check = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("nblk=%d", nblk)) nblk = 60;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // random blocks of every size, component and scan, with backpressure
    lat_extra = 3;
    req_ready_pct = 70;
    rec_ready_pct = 60;
    resid_gap = 30;
    blks.delete();
    random_blocks(blks, nblk, 1);
    run_dec("dec random sdh", blks, 1);
    blks.delete();
    random_blocks(blks, 40, 0);
    run_dec("dec random", blks, 0);

    // the encoder on the same kinds of blocks
    rin_gap = 20;
    e_ready_pct = 70;
    blks.delete();
    random_blocks(blks, nblk, 1);
    run_enc("enc random sdh", blks, 1);
    blks.delete();
    random_blocks(blks, 40, 0);
    run_enc("enc random", blks, 0);

    // corner cases
    blks.delete();
    corner_blocks(blks);
    run_dec("dec corners", blks, 1);
    run_enc("enc corners", blks, 1);

    // errors: a prefix of 18 ones, levels out of range, a bad request
    blks.delete();
    blks.push_back(escape_block(32767, 200));
    run_dec_err("dec egk prefix", blks, ErrEgkPrefix, 1);
    blks.delete();
    blks.push_back(escape_block(32769, 201));
    run_dec_err("dec level 32769", blks, ErrLevelRange);
    blks.delete();
    blks.push_back(escape_block(32768, 202));
    blks[0].tq_bypass = 1;
    run_dec_err("dec level 32768", blks, ErrLevelRange);
    blks.delete();
    blks.push_back(escape_block(-32769, 203));
    blks[0].tq_bypass = 1;
    run_dec_err("dec level -32769", blks, ErrLevelRange);
    blks.delete();
    blks.push_back(new_block(2, 0, 0, 0, 204));
    blks[0].coef[0] = 1;
    run_dec_err("dec bad request", blks, ErrRequest, 0, 1);

    // levels out of range with blocks before and after them, at full and slow record rates
    for (int rep = 0; rep < 8; rep++) begin
      blks.delete();
      random_blocks(blks, 1 + rep % 3, 1);
      blks.push_back(escape_block((rep % 2 == 0) ? 32769 : -32769, 210 + rep));
      blks[blks.size()-1].tq_bypass = 1;
      random_blocks(blks, 2, 1);
      rec_ready_pct = (rep < 4) ? 100 : 20;
      run_dec_range($sformatf("dec level range before later blocks %0d", rep), blks,
                    blks.size() - 3);
    end
    rec_ready_pct = 100;

    // a block that overflows the record capacity, with blocks before and after it
    for (int rep = 0; rep < 8; rep++) begin
      blks.delete();
      random_blocks(blks, 1 + rep % 4, 1);
      random_blocks(blks, 2, 1);
      rec_ready_pct = (rep < 4) ? 100 : 20;
      run_dec_full($sformatf("dec record overflow %0d", rep), blks, blks.size() - 2);
    end
    rec_ready_pct = 100;

    // encoder record errors
    for (int fault = 0; fault < 6; fault++) begin
      blks.delete();
      if (fault == 4) begin
        blks.push_back(new_block(2, 0, 0, 0, 300));
        blks[0].coef[0]  = -1;
        blks[0].coef[15] = 2;
        fix_hidden_signs(blks[0], 1);
      end else begin
        random_blocks(blks, 1, 1);
      end
      run_enc_err($sformatf("enc record fault %0d", fault), blks,
                  (fault == 2) ? ErrRecordEmpty : (fault == 3) ? ErrRecordUnderrun :
                  (fault == 4) ? ErrSignParity : ErrRecordField,
                  fault);
    end
    for (int fault = 0; fault < 3; fault++) begin
      for (int rep = 0; rep < 4; rep++) begin
        blks.delete();
        random_blocks(blks, 2 + rep, 0);
        run_enc_err_late($sformatf("enc late record fault %0d", fault), blks,
                         (fault == 1) ? ErrRecordEmpty : (fault == 2) ? ErrRecordUnderrun :
                         ErrRecordField, fault);
      end
    end
    blks.delete();
    random_blocks(blks, 20, 1);
    run_enc_cut("enc abort mid-job", blks);
    blks.delete();
    random_blocks(blks, 10, 1);
    run_enc("enc after abort", blks, 1);

    // abort and reset in mid-traffic, each followed by a clean job
    blks.delete();
    random_blocks(blks, 20, 1);
    run_dec_cut("dec abort mid-job", blks, 0);
    blks.delete();
    random_blocks(blks, 10, 1);
    run_dec("dec after abort", blks, 1);

    // an abort in the cycle after a done pulse, with the records held back
    for (int rep = 0; rep < 12; rep++) begin
      blks.delete();
      random_blocks(blks, 6, 1);
      rec_ready_pct = 10 + 10 * (rep % 4);
      run_dec_cut($sformatf("dec abort after done %0d", rep), blks, 0, 1 + rep % 5);
    end
    rec_ready_pct = 100;
    blks.delete();
    random_blocks(blks, 10, 1);
    run_dec("dec after aborts", blks, 1);
    blks.delete();
    random_blocks(blks, 20, 1);
    run_dec_cut("dec reset mid-job", blks, 1);
    blks.delete();
    random_blocks(blks, 10, 1);
    run_dec("dec after reset", blks, 1);

    // request rate on 16x16 and 32x32 luma blocks, engine at its best latency
    lat_extra = 0;
    req_ready_pct = 100;
    rec_ready_pct = 100;
    resid_gap = 0;
    for (int mode = 0; mode < 3; mode++) begin
      blks.delete();
      for (int i = 0; i < 24; i++) begin
        tb_block_t blk;
        blk = new_block(4 + (i % 2), 0, 0, 0, i);
        random_block(blk, mode, 1);
        blks.push_back(blk);
      end
      run_dec($sformatf("dec rate mode %0d", mode), blks, 1, 1);
      rin_gap = 0;
      e_ready_pct = 100;
      run_enc($sformatf("enc rate mode %0d", mode), blks, 1, 1);
    end

    // every state change that a result picks was taken
    check_pick("last x prefix ends", slp_hevc_pkg::PhLastX, 0, 1);
    check_pick("last y prefix ends", slp_hevc_pkg::PhLastY, 0, 1);
    check_pick("alt group was a sig pair", slp_hevc_pkg::PhAltRes, 0, 1);
    check_pick("alt group was the next csbf", slp_hevc_pkg::PhAltRes, 0, 2);
    check_pick("no greater1 flags, next sub-block", slp_hevc_pkg::PhGt1, 0, 1);
    check_pick("greater1 flags done", slp_hevc_pkg::PhGt1, 1, 1);
    check_pick("greater2 flag not needed", slp_hevc_pkg::PhGt2, 0, 1);
    check_pick("rem group ends the sub-block", slp_hevc_pkg::PhRemWait, 0, 1);
    check_pick("rem group of four ones", slp_hevc_pkg::PhRemWait, 0, 2);
    check_pick("rem group ends otherwise", slp_hevc_pkg::PhRemWait, 0, 3);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
  end

endmodule
