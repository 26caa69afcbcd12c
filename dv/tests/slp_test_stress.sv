module slp_test_stress;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
  localparam logic [AxiIdW-1:0] OutputId = IdSliceWr;
`else
  localparam bit Encoder = 1'b0;
  localparam logic [AxiIdW-1:0] OutputId = IdRecordWr;
`endif

  typedef enum int {
    ProfileCalm,
    ProfileBus,
    ProfilePort,
    ProfileAll
  } profile_e;

  typedef enum int {
    AtSnapshotWrite,
    AtOutputWrite,
    AtHeldOutput,
    AtRingsFull,
    AtHeldResponses,
    AtRandom
  } moment_e;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "stress_bus": stress_bus();
      "stress_port": stress_port();
      "stress_host_abort": stress_host_abort();
      "stress_parser_abort": stress_parser_abort();
      "stress_soft_reset": stress_soft_reset();
      "stress_end_buffered": stress_end_buffered();
      "stress_watchdog_hold": stress_watchdog_hold();
      "stress_mix": stress_mix();
      default: found = 0;
    endcase
    if (found) report();
  endtask

  // write bursts between AW and B, as the interconnect sees them
  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned low;
    longint unsigned high;
  } open_write_t;

  open_write_t open_writes[$];

  // jobs in submission order since the last reset, for the completion write check
  slp_tb_job order[$];
  int unsigned cmpl_writes = 0;
  bit order_on = 0;
  int unsigned order_checked = 0;

  // The completion record of a job is written only once every data burst of the job
  // has its B response. Jobs complete in order, so the n-th completion write since
  // the reset belongs to the n-th job submitted.
  function automatic void check_cmpl_order();
    slp_tb_job job;
    if (cmpl_writes >= order.size()) begin
      fail($sformatf("completion write %0d without a job submitted for it", cmpl_writes));
      return;
    end
    job = order[cmpl_writes];
    foreach (open_writes[i]) begin
      if (open_writes[i].id == IdCmplWr) continue;
      if (in_outputs(job, open_writes[i].low, open_writes[i].high))
        fail($sformatf(
             "completion record of job %0d written while its burst id %0d at %h has no B response",
             job.tag(),
             open_writes[i].id,
             open_writes[i].low
             ));
    end
    order_checked++;
  endfunction

  function automatic bit overlaps(longint unsigned low, longint unsigned high,
                                  longint unsigned first, longint unsigned size);
    return size != 0 && low <= first + size - 1 && high >= first;
  endfunction

  function automatic bit in_outputs(slp_tb_job job, longint unsigned low, longint unsigned high);
    if (Encoder && overlaps(low, high, job.slice_addr, job.slice_len)) return 1;
    if (!Encoder && overlaps(low, high, job.record_addr, job.record_len)) return 1;
    if (job.script.save_wpp && overlaps(low, high, job.script.wpp_addr, SnapBytes)) return 1;
    if (job.script.save_dep && overlaps(low, high, job.script.dep_addr, SnapBytes)) return 1;
    return 0;
  endfunction

  always @(posedge tb_top.clk_i) begin
    int oldest;
    if (!tb_top.mem_rst_ni) begin
      open_writes.delete();
    end else begin
      // B responses of one ID come in AW order
      if (tb_top.bvalid && tb_top.bready) begin
        oldest = -1;
        for (int i = open_writes.size() - 1; i >= 0; i--)
          if (open_writes[i].id == tb_top.bid) oldest = i;
        if (oldest >= 0) open_writes.delete(oldest);
      end
      if (tb_top.awvalid && tb_top.awready) begin
        if (tb_top.awid == IdCmplWr && order_on) begin
          check_cmpl_order();
          cmpl_writes++;
        end
        open_writes.push_back('{tb_top.awid, tb_top.awaddr,
                                (tb_top.awaddr & ~longint'(BeatBytes - 1)) +
                                (longint'(tb_top.awlen) + 1) * BeatBytes - 1});
      end
    end
  end

  function automatic bit writing(logic [AxiIdW-1:0] id);
    if (tb_top.awvalid && tb_top.awid == id) return 1;
    foreach (open_writes[i]) if (open_writes[i].id == id) return 1;
    return 0;
  endfunction

  // shorthands
  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  function automatic slp_tb_job job_of(slp_job script);
    return tb_top.u_env.make_job(script);
  endfunction

  function automatic longint unsigned key(slp_tb_job job, int unsigned index);
    return tb_top.u_syn.time_key(job.tag(), index);
  endfunction

  function automatic bit answered(slp_tb_job job, int unsigned index);
    return tb_top.u_syn.answer_status.exists(key(job, index));
  endfunction

  function automatic slp_rsp_status_e status_of(slp_tb_job job, int unsigned index);
    return tb_top.u_syn.answer_status[key(job, index)];
  endfunction

  task automatic submit(slp_tb_job job);
    tb_top.u_env.submit(job);
    order.push_back(job);
  endtask

  // the test queues the script itself, with its own response check
  task automatic submit_played(slp_tb_job job, slp_rsp_check_e mode);
    slp_syn_item_t item;
    job.play = 0;
    submit(job);
    foreach (job.script.items[i]) begin
      item.req = job.script.items[i].req;
      item.rsp = job.model_result.rsp[i];
      item.mode = mode;
      item.job_tag = job.tag();
      item.index = i;
      tb_top.u_syn.push(item);
    end
  endtask

  // bus and port timing
  function automatic void profile(profile_e kind);
    stretches_off();
    case (kind)
      ProfileCalm: begin
        mem_cfg = '{1, 40, 1, 40, 70, 70, 75, 20, 20, 50};
        syn_cfg = '{20, 6, 70};
      end
      ProfileBus: begin
        mem_cfg = '{60, 300, 60, 300, 60, 50, 50, 30, 30, 50};
        syn_cfg = '{20, 8, 70};
        stretch_cfg[StretchAr] = '{4, 50, 400};
        stretch_cfg[StretchAw] = '{4, 100, 600};
        stretch_cfg[StretchW] = '{4, 100, 600};
        stretch_cfg[StretchR] = '{3, 50, 400};
        stretch_cfg[StretchB] = '{3, 100, 800};
      end
      ProfilePort: begin
        mem_cfg = '{1, 100, 1, 100, 70, 70, 70, 20, 20, 50};
        syn_cfg = '{30, 40, 60};
        stretch_cfg[StretchReq] = '{3, 100, 600};
        stretch_cfg[StretchRsp] = '{3, 100, 600};
      end
      default: begin
        mem_cfg = '{40, 200, 40, 200, 60, 50, 50, 30, 30, 50};
        syn_cfg = '{25, 30, 60};
        stretch_cfg[StretchAr] = '{3, 50, 300};
        stretch_cfg[StretchAw] = '{3, 100, 500};
        stretch_cfg[StretchW] = '{3, 100, 500};
        stretch_cfg[StretchR] = '{2, 50, 300};
        stretch_cfg[StretchB] = '{2, 100, 600};
        stretch_cfg[StretchReq] = '{2, 100, 400};
        stretch_cfg[StretchRsp] = '{2, 100, 400};
      end
    endcase
  endfunction

  // An H.265 row piece with CTUs of every block size and component, a wavefront set
  // after its second CTU (with a dependent-slice set at the same point when asked) and
  // a dependent-slice set at its end, through save_end or a request
  function automatic slp_job row_script(int unsigned ctus, longint unsigned init_addr,
                                        bit both_at_two = 0, bit dep_by_request = 0);
    slp_job job;
    int unsigned blocks;
    int unsigned log2_size;
    int unsigned c_idx;
    int unsigned scan_idx;
    int unsigned qp;

    job = new(StdHevc, gen().range(0, 2), gen().range(18, 40));
    job.sign_hiding = gen().chance(60);
    job.zero_prefix = gen().range(0, 2);
    job.init_saved = (init_addr != 0);
    job.init_addr = init_addr;
    job.save_wpp = 1;
    job.save_dep = 1;
    qp = gen().chance(50) ? 22 : gen().range(12, 40);
    job.add_begin();
    for (int unsigned c = 0; c < ctus; c++) begin
      if (c != 0) job.add_terminate(TermEndOfSlice, 0);
      gen().syntax_bins(job, HevcSaoMerge, HevcTransformSkip + 1);
      blocks = gen().range(1, 3);
      for (int unsigned b = 0; b < blocks; b++) begin
        c_idx = (b == 0) ? 0 : gen().range(1, 2);
        log2_size = (c_idx == 0) ? gen().range(2, 5) : gen().range(2, 4);
        job.add_regular((c_idx == 0) ? HevcCbfLuma : HevcCbfChroma, 1);
        scan_idx = (log2_size <= 3) ? gen().below(3) : 0;
        job.add_residual(gen().hevc_block(log2_size, c_idx, scan_idx, gen().chance(10),
                                          job.sign_hiding, qp, job.block_count()));
      end
      if (c == 1) begin
        job.add_snapshot(SnapWpp);
        if (both_at_two) job.add_snapshot(SnapDep);
      end
    end
    if (dep_by_request) begin
      job.add_snapshot(SnapDep);
      job.add_terminate(TermEndOfSlice, 1);
    end else begin
      job.add_terminate(TermEndOfSlice, 1, 1);
    end
    return job;
  endfunction

  // an H.264 slice that saves its dependent-slice set at its end
  function automatic slp_job avc_chain(longint unsigned init_addr);
    slp_job job;
    job = gen().avc_job();
    void'(job.items.pop_back());
    job.save_dep = 1;
    job.add_terminate(TermEndOfSlice, 1, 1);
    job.init_saved = (init_addr != 0);
    job.init_addr = init_addr;
    return job;
  endfunction

  // Streams that carry saved sets from job to job: an H.265 wavefront picture whose
  // rows restore the row above, and an H.264 chain of dependent slices.
  longint unsigned hevc_set = 0;
  longint unsigned avc_set = 0;

  function automatic void restart_streams();
    hevc_set = 0;
    avc_set  = 0;
  endfunction

  function automatic slp_tb_job stream_job();
    slp_tb_job job;
    int unsigned pick;
    pick = gen().below(10);
    if (pick < 4) begin
      job = job_of(gen().random_job());
    end else if (pick < 7) begin
      job = job_of(row_script(gen().range(2, 5), hevc_set, gen().chance(25), gen().chance(25)));
      hevc_set = job.model_result.wpp_written ? job.script.wpp_addr : 0;
    end else begin
      job = job_of(avc_chain(avc_set));
      avc_set = job.model_result.dep_written ? job.script.dep_addr : 0;
    end
    return job;
  endfunction

  task automatic stream(int unsigned count);
    for (int unsigned i = 0; i < count; i++) submit(stream_job());
  endtask

  // registers as a reset leaves them
  task automatic check_cleared(string after);
    logic [ApbDataW-1:0] value;
    tb_top.u_env.reg_read(RegDescHead, value);
    check(value == 0, $sformatf("DESC_HEAD %0d after %s", value, after));
    tb_top.u_env.reg_read(RegDescTail, value);
    check(value == 0, $sformatf("DESC_TAIL %0d after %s", value, after));
    tb_top.u_env.reg_read(RegCmplHead, value);
    check(value == 0, $sformatf("CMPL_HEAD %0d after %s", value, after));
    tb_top.u_env.reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS %h after %s", value, after));
    tb_top.u_env.reg_read(RegCtrl, value);
    check(value == 0, $sformatf("CTRL %h after %s", value, after));
    tb_top.u_env.reg_read(RegJobCount, value);
    check(value == 0, $sformatf("JOB_COUNT %0d after %s", value, after));
  endtask

  task automatic check_no_hang(string where);
    logic [ApbDataW-1:0] status;
    tb_top.u_env.reg_read(RegStatus, status);
    check(!status[StatusBusHang], $sformatf("STATUS.BUS_HANG set %s", where));
  endtask

  // Completion records that reached memory but were not read through the ring before a
  // reset. Each one found, in order, must be its job's.
  function automatic int unsigned check_unread_records();
    byte unsigned bytes[$];
    slp_cmpl_t got;
    slp_tb_job job;
    int unsigned found;
    found = 0;
    while (tb_top.u_env.jobs.size() != 0 && found < JobRing) begin
      tb_top.u_mem.read_bytes(
          CmplRingAddr + CmplBytes * ((tb_top.u_env.cmpl_tail + found) % JobRing), CmplBytes,
          bytes);
      got = cmpl_of(bytes);
      if (got.tag != JobTagW'(tb_top.u_env.jobs[0].tag())) break;
      job = tb_top.u_env.jobs.pop_front();
      job.got = got;
      job.done = 1;
      job.done_cycle = cycle;
      tb_top.u_env.check_job(job);
      found++;
    end
    return found;
  endfunction

  // Soft reset. The drain must end without BUS_HANG, every owed response comes back
  // aborted, and the bus is idle when the reset is done.
  task automatic soft_reset(string where, int unsigned release_after = 0);
    logic [ApbDataW-1:0] value;
    longint unsigned start;
    int unsigned unread;

    tb_top.u_env.monitor_on = 0;
    tb_top.u_apb.allow_waits = 1;
    tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
    tb_top.u_syn.expect_all_aborted();
    tb_top.u_syn.drop_unsent();
    start = cycle;
    if (release_after != 0) begin
      tb_top.u_env.cycles(release_after);
      foreach (channel_hold[ch]) channel_hold[ch] = 0;
    end
    do tb_top.u_apb.read(RegCtrl, value); while (value[CtrlSoftReset] && cycle - start < 200000);
    check(!value[CtrlSoftReset], $sformatf("soft reset %s did not complete", where));
    note($sformatf("soft reset %s done after %0d cycles", where, cycle - start));
    check(tb_top.u_mem.idle() && open_writes.size() == 0, $sformatf(
          "soft reset %s done with %0d reads, %0d writes and %0d W beats outstanding",
          where,
          tb_top.u_mem.reads_out,
          tb_top.u_mem.writes_out,
          tb_top.u_mem.w_q.size()
          ));
    while (tb_top.u_syn.owed() != 0 && cycle - start < 300000) tb_top.u_env.cycles(8);
    check(tb_top.u_syn.owed() == 0, $sformatf("requests left unanswered by the soft reset %s", where
          ));
    tb_top.u_apb.read(RegIrqStatus, value);
    check(value == (32'(1) << IrqSoftResetDone), $sformatf(
          "IRQ_STATUS %h after the soft reset %s, expected SOFT_RESET_DONE alone", value, where));
    tb_top.u_apb.allow_waits = 0;
    tb_top.u_env.reg_write(RegIrqStatus, 32'h7F);

    unread = check_unread_records();
    if (unread != 0)
      note($sformatf("%0d completion records read from memory after the reset", unread));
    tb_top.u_env.forget_jobs();
    tb_top.u_env.hold_cmpl = 0;
    order.delete();
    cmpl_writes = 0;
    restart_streams();
    check_cleared($sformatf("the soft reset %s", where));
  endtask

  task automatic start();
    tb_top.u_env.start();
    tb_top.u_syn.record_times = 1;
    order_on = 1;
  endtask

  task automatic finish(longint unsigned limit = 3_000_000);
    tb_top.u_env.finish_all(limit);
    check_no_hang("after the jobs");
  endtask

  // wait for a moment of the bus or the port, at most limit cycles
  task automatic until_moment(input moment_e moment, input slp_tb_job job,
                              input longint unsigned limit, output bit hit);
    longint unsigned start;
    start = cycle;
    hit = 0;
    while (!hit && cycle - start < limit) begin
      @(posedge tb_top.clk_i);
      case (moment)
        AtSnapshotWrite: hit = writing(IdSnapWr);
        AtOutputWrite: hit = writing(OutputId);
        AtHeldResponses: hit = tb_top.u_syn.owed() >= 2;
        default: hit = (job == null) || answered(job, 0);
      endcase
    end
  endtask

  function automatic string unseen(bit hit);
    string text;
    text = "";
    if (!hit) text = " (not seen)";
    return text;
  endfunction

  // the port timing and outcome of a job's requests around one of them, for failure reports
  function automatic void describe(slp_tb_job job, int unsigned at, int unsigned span = 4);
    int unsigned first;
    string text;
    first = (at > span) ? at - span : 0;
    for (int unsigned i = first; i <= at + 1 && i < job.script.items.size(); i++) begin
      text = $sformatf("  job %0d item %0d %s: model %s", job.tag(), i,
                       job.script.items[i].req.op.name(), job.model_result.rsp[i].status.name());
      if (tb_top.u_syn.accept_at.exists(key(job, i)))
        text = {text, $sformatf(", accepted %0d", tb_top.u_syn.accept_at[key(job, i)])};
      if (answered(job, i))
        text = {text, $sformatf(", answered %0d %s", tb_top.u_syn.answer_at[key(job, i)],
                                status_of(job, i).name())};
      note(text);
    end
  endfunction

  // the model's record stream of a job against memory, block by block, for failure reports
  function automatic void describe_records(slp_tb_job job, int unsigned limit_beats);
    int unsigned beat;
    int unsigned block;
    slp_rec_hdr_t hdr;
    string text;
    beat  = 0;
    block = 0;
    while (beat < job.model_result.records.size() && beat < limit_beats + 40) begin
      hdr = slp_rec_hdr_t'(job.model_result.records[beat]);
      text = "";
      for (int unsigned i = beat; i < beat + 1 + SbBeats * hdr.sb_count; i++)
        text = {text, (tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i) ===
                       job.model_result.records[i]) ? "=" : "x"};
      note($sformatf("  job %0d block %0d beats %0d to %0d: %s", job.tag(), block, beat,
                     beat + SbBeats * hdr.sb_count, text));
      beat += 1 + SbBeats * hdr.sb_count;
      block++;
    end
  endfunction

  // A job that a host abort may hit completes as the model says, or with ErrHostAbort:
  // not run with every response aborted, or after a prefix of its script that matches
  // the model. Returns 1 for a job that the abort hit.
  function automatic bit check_abortable(slp_tb_job job);
    slp_cmpl_t got;
    slp_cmpl_t exp;
    string where;
    bit ended;
    int unsigned beats;
    int unsigned ok_end;
    int unsigned ok_blocks;
    int unsigned last_ok;
    bit records_ok;
    int unsigned ok_count[2];
    slp_saved_set sets[2][$];
    slp_snap_e kind;
    bit matched;
    byte unsigned image[$];
    byte unsigned seen[$];
    longint unsigned addr;
    slp_rec_hdr_t hdr;

    where = $sformatf("job %0d", job.tag());
    if (!job.done) begin
      fail($sformatf("%s never completed", where));
      return 0;
    end
    got = job.got;
    exp = job.model_result.cmpl(job.tag());
    if (got.code != ErrHostAbort || exp.code == ErrHostAbort) begin
      check_as_model(job);
      return 0;
    end

    ended = 0;
    ok_count = '{0, 0};
    foreach (job.script.items[i]) begin
      if (!answered(job, i)) continue;
      if (status_of(job, i) == RspEnded) ended = 1;
      if (job.script.items[i].req.op == SynSnapshot && status_of(job, i) == RspOk)
        ok_count[int'(job.script.items[i].req.snap)]++;
    end
    check(!ended, $sformatf("%s ended on the syntax port but completed ErrHostAbort", where));

    if (got.flags[CmplFlagNotRun]) begin
      check(!answered(job, 0) || status_of(job, 0) == RspAborted, $sformatf(
            "%s was begun but completed not run", where));
      check(got.flags[4:0] == 5'b00101 && got.regular_bins == 0 && got.bypass_bins == 0 &&
            got.blocks == 0 && got.record_bytes == 0, $sformatf(
            "%s retired by the abort: %s", where, cmpl_image(got)));
      return 1;
    end

    // counts of a prefix of the job
    check(got.flags[CmplFlagError] && !got.flags[CmplFlagNotRun], $sformatf(
          "%s aborted with flags %05b", where, got.flags[4:0]));
    check(got.regular_bins <= exp.regular_bins && got.bypass_bins <= exp.bypass_bins &&
          got.term_bins <= exp.term_bins && got.blocks <= exp.blocks, $sformatf(
          "%s aborted with more bins or blocks than the whole job: %s, whole %s",
          where,
          cmpl_image(got),
          cmpl_image(exp)
          ));

    // Every block answered RspOk has all of its records written and counted. The block
    // in progress may be written in part, and nothing past it.
    if (!Encoder) begin
      ok_blocks = 0;
      foreach (job.script.items[i])
        if (job.script.items[i].req.op == SynResidual && answered(job, i) &&
            status_of(job, i) == RspOk) begin
          ok_blocks++;
          last_ok = i;
        end
      beats = 0;
      for (int unsigned b = 0; b < ok_blocks && beats < job.model_result.records.size(); b++) begin
        hdr = slp_rec_hdr_t'(job.model_result.records[beats]);
        beats += 1 + SbBeats * hdr.sb_count;
      end
      ok_end = beats;
      if (beats < job.model_result.records.size()) begin
        hdr = slp_rec_hdr_t'(job.model_result.records[beats]);
        beats += 1 + SbBeats * hdr.sb_count;
      end
      records_ok = got.record_bytes >= BeatBytes * ok_end && got.record_bytes <= BeatBytes * beats
          && got.blocks >= ok_blocks;
      for (int unsigned i = 0; i < ok_end; i++)
        if (tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i) !== job.model_result.records[i])
          records_ok = 0;
      if (!records_ok) begin
        fail($sformatf(
             "%s aborted after %0d blocks answered RspOk with %0d record bytes and %0d blocks counted, %0d bytes for those blocks",
             where,
             ok_blocks,
             got.record_bytes,
             got.blocks,
             BeatBytes * ok_end
             ));
        note($sformatf("  %s: %s, whole job %s", where, cmpl_image(got), cmpl_image(exp)));
        describe_records(job, got.record_bytes / BeatBytes);
        if (ok_blocks != 0) describe(job, last_ok);
      end
    end

    // A set answered RspOk is written, and so may be one whose copy had started. A kind
    // without its flag leaves its address untouched.
    foreach (job.model_result.saved[i])
      sets[int'(job.model_result.saved[i].kind)].push_back(job.model_result.saved[i]);
    for (int k = 0; k < 2; k++) begin
      kind = slp_snap_e'(k);
      if (!job.script.save_enabled(kind)) continue;
      addr = job.script.save_addr(kind);
      if (!got.flags[(kind == SnapWpp) ? CmplFlagWppSaved : CmplFlagDepSaved]) begin
        check(ok_count[k] == 0, $sformatf(
              "%s: %0d %s snapshots answered RspOk, but the flag is clear", where, ok_count[k],
              kind.name()));
        for (int unsigned c = 0; c < SnapBytes; c++) begin
          if (tb_top.u_mem.mem.exists(addr + c)) begin
            fail($sformatf("%s: %s set written at %h without its flag", where, kind.name(), addr));
            break;
          end
        end
        continue;
      end
      tb_top.u_mem.read_bytes(addr, SnapBytes, seen);
      matched = 0;
      for (int j = int'(ok_count[k]) - 1; j <= int'(ok_count[k]); j++) begin
        if (j < 0 || j >= sets[k].size()) continue;
        sets[k][j].image(image);
        if (image == seen) matched = 1;
      end
      check(matched, $sformatf(
            "%s: the %s set at %h is none of the model's snapshots %0d or %0d",
            where,
            kind.name(),
            addr,
            ok_count[k],
            ok_count[k] + 1
            ));
    end
    return 1;
  endfunction

  // The job's outcome is the model's: exact in the decoder, and in the encoder exact for a
  // clean job and by code, counts and sets for a failed one, whose bytes are informative.
  function automatic void check_as_model(slp_tb_job job);
    slp_cmpl_t exp;
    string where;
    exp = job.model_result.cmpl(job.tag());
    where = $sformatf("job %0d", job.tag());
    if (!Encoder || exp.code == ErrNone) begin
      job.check_mode = JobExact;
      tb_top.u_env.check_job(job);
      return;
    end
    if (job.got.code != exp.code || job.got.flags[4:0] != exp.flags[4:0]) begin
      fail($sformatf("%s: %s, expected %s", where, cmpl_image(job.got), cmpl_image(exp)));
      return;
    end
    tb_top.u_env.check_count(where, "regular bins", job.got.regular_bins, exp.regular_bins);
    tb_top.u_env.check_count(where, "bypass bins", job.got.bypass_bins, exp.bypass_bins);
    tb_top.u_env.check_count(where, "terminate bins", job.got.term_bins, exp.term_bins);
    tb_top.u_env.check_count(where, "blocks", job.got.blocks, exp.blocks);
    tb_top.u_env.host.check_sets(job, exp);
  endfunction

  // a job whose script ends in a parser abort at index at
  function automatic slp_tb_job parser_aborted(slp_job script, int unsigned at);
    slp_job cut;
    slp_tb_job job;
    tb_top.u_env.tag_script(script);
    cut = script.copy();
    while (cut.items.size() > at) void'(cut.items.pop_back());
    cut.add_abort(ErrParserAbort);
    for (int unsigned i = at; i < script.items.size(); i++)
      cut.add(script.items[i].req, script.items[i].blk);
    job = tb_top.u_env.make_cut_job(script, cut);
    check(job.model_result.err == ErrParserAbort, $sformatf(
          "test construction: the model ends job %0d with %s", job.tag(),
          err_name(job.model_result.err)));
    job.check_mode = Encoder ? JobCode : JobExact;
    job.expect_code = ErrParserAbort;
    return job;
  endfunction

  // the index after the first request of op at or past from, or a random one
  function automatic int unsigned after_op(slp_job script, slp_syn_op_e op, int unsigned from);
    for (int unsigned i = from; i + 1 < script.items.size(); i++)
      if (script.items[i].req.op == op) return i + 1;
    return gen().range(1, script.items.size() - 1);
  endfunction

  task automatic report();
    string text;
    slp_stretch_e channel;
    text = "";
    foreach (stretch_cycles[ch]) begin
      channel = slp_stretch_e'(ch);
      text = {text, $sformatf(" %s %0d", channel.name(), stretch_cycles[ch])};
    end
    note($sformatf("stalled cycles by channel:%s", text));
    note($sformatf("completion writes checked against open data bursts: %0d", order_checked));
  endtask

  // the stretches stalled every channel from first to last for a few hundred cycles at least
  function automatic void check_stretched(slp_stretch_e first, slp_stretch_e last);
    slp_stretch_e ch;
    for (int i = first; i <= last; i++) begin
      ch = slp_stretch_e'(i);
      check(stretch_cycles[ch] >= 500, $sformatf(
            "channel %s stalled only %0d cycles", ch.name(), stretch_cycles[ch]));
    end
  endfunction

  // Long random stalls on every AXI channel while jobs write records or slice bytes and
  // saved sets, then read and write latency just below a shortened BUS_TIMEOUT
  task automatic stress_bus();
    logic [ApbDataW-1:0] value;
    start();
    profile(ProfileBus);
    stream(24);
    finish();
    check_stretched(StretchAr, StretchB);

    stretches_off();
    tb_top.u_env.reg_write(RegBusTimeout, 4096);
    mem_cfg = '{3000, 3600, 3000, 3600, 100, 100, 100, 0, 0, 50};
    syn_cfg = '{0, 1, 100};
    stream(6);
    finish();
    tb_top.u_env.reg_write(RegBusTimeout, BusTimeoutReset);
    tb_top.u_env.reg_read(RegIrqStatus, value);
    check(!value[IrqBusHang], "IRQ_STATUS.BUS_HANG at the longest latency below BUS_TIMEOUT");
  endtask

  // The parser holds back requests and responses for long random stretches, and for
  // 3,000 cycles at once with residual requests queued inside the engine
  task automatic stress_port();
    slp_tb_job job;
    bit hit;
    start();
    profile(ProfilePort);
    stream(20);
    finish();
    check_stretched(StretchReq, StretchRsp);

    profile(ProfileCalm);
    syn_cfg = '{0, 1, 100};
    for (int rep = 0; rep < 4; rep++) begin
      job = job_of(gen().hevc_throughput_job(8));
      submit(job);
      submit(stream_job());
      until_moment(AtRandom, job, 100000, hit);
      tb_top.u_env.cycles(gen().range(20, 200));
      channel_hold[(rep % 2 == 0) ? StretchRsp : StretchReq] = 1;
      tb_top.u_env.cycles(3000);
      channel_hold[StretchRsp] = 0;
      channel_hold[StretchReq] = 0;
      finish();
    end
  endtask

  // Host aborts at snapshot writes, at output writes and at random points, and one with
  // both rings full
  task automatic stress_host_abort();
    slp_tb_job victim;
    slp_tb_job follower;
    slp_tb_job held[$];
    slp_job script;
    moment_e moment;
    int unsigned hits;
    bit hit;
    bit full;

    start();
    for (int rep = 0; rep < 9; rep++) begin
      profile((rep % 3 == 0) ? ProfileAll : ((rep % 3 == 1) ? ProfileBus : ProfilePort));
      script = (rep % 2 == 0) ? row_script(gen().range(4, 7), 0, rep % 4 == 0) : gen().avc_job();
      victim = job_of(script);
      victim.check_mode = JobLenient;
      submit_played(victim, RspPrefix);
      follower = job_of(gen().random_job());
      follower.check_mode = JobLenient;
      submit_played(follower, RspPrefix);

      moment = (rep % 3 == 0) ? AtSnapshotWrite : ((rep % 3 == 1) ? AtOutputWrite : AtRandom);
      until_moment(AtRandom, victim, 200000, hit);
      tb_top.u_env.cycles(gen().range(0, 400));
      until_moment(moment, null, 100000, hit);
      tb_top.u_env.set_ctrl(32'(1) << CtrlAbort);
      note($sformatf("host abort %0d at %s%s", rep, moment.name(), unseen(hit)));
      repeat (2) submit(stream_job());
      finish();
      hits = 32'(check_abortable(victim)) + 32'(check_abortable(follower));
      check(hits <= 1, $sformatf("host abort %0d ended %0d jobs", rep, hits));
      restart_streams();
    end

    // only the head job can be retired, and the rings stay full until the host reads
    profile(ProfileCalm);
    fill_rings(1, 0, held, full);
    tb_top.u_env.set_ctrl(32'(1) << CtrlAbort);
    tb_top.u_env.cycles(3000);
    check_rings_full("after the abort");
    tb_top.u_env.hold_cmpl = 0;
    repeat (3) submit(stream_job());
    finish();
    hits = 0;
    foreach (held[i]) hits += 32'(check_abortable(held[i]));
    check(hits <= 1, $sformatf("the abort with full rings ended %0d jobs", hits));
  endtask

  // Parser aborts right after a snapshot or a block under bus and port stalls, the next
  // job restoring the wavefront set taken before the abort, then parser aborts among
  // jobs queued behind full rings
  task automatic stress_parser_abort();
    slp_tb_job victim;
    slp_tb_job held[$];
    slp_job script;
    int unsigned at;
    int unsigned errors_before;
    bit full;

    start();
    for (int rep = 0; rep < 8; rep++) begin
      profile((rep % 2 == 0) ? ProfileBus : ProfileAll);
      script = (rep % 4 < 2) ? row_script(gen().range(3, 6), 0, rep % 4 == 1) : gen().avc_job();
      if (rep % 2 == 0) at = after_op(script, SynSnapshot, 1);
      else at = after_op(script, SynResidual, gen().range(1, script.items.size() - 1));
      victim = parser_aborted(script, at);
      submit_played(victim, RspExact);
      if (victim.model_result.wpp_written) begin
        script = plain_hevc();
        script.init_saved = 1;
        script.init_addr  = victim.script.wpp_addr;
        submit(job_of(script));
      end
      submit(stream_job());
      errors_before = errors;
      finish();
      if (Encoder) check_as_model(victim);
      if (errors != errors_before) describe(victim, at, 6);
      restart_streams();
    end

    profile(ProfileCalm);
    fill_rings(0, 1, held, full);
    tb_top.u_env.hold_cmpl = 0;
    repeat (3) submit(stream_job());
    finish();
    if (Encoder)
      foreach (held[i]) if (held[i].model_result.err == ErrParserAbort) check_as_model(held[i]);
  endtask

  function automatic slp_job plain_hevc();
    slp_job job;
    job = gen().hevc_job();
    foreach (job.items[i]) job.items[i].req.save_end = 0;
    for (int i = job.items.size() - 1; i >= 0; i--)
      if (job.items[i].req.op == SynSnapshot) job.items.delete(i);
    job.save_wpp = 0;
    job.save_dep = 0;
    return job;
  endfunction

  task automatic check_rings_full(string when);
    logic [ApbDataW-1:0] head;
    tb_top.u_env.reg_read(RegDescHead, head);
    check(((tb_top.u_env.desc_tail - head[4:0]) & 31) == JobRing, $sformatf(
          "descriptor ring holds %0d unread descriptors %s, expected %0d",
          (tb_top.u_env.desc_tail - head[4:0]) & 31,
          when,
          JobRing
          ));
    tb_top.u_env.reg_read(RegCmplHead, head);
    check(((head[4:0] - tb_top.u_env.cmpl_tail) & 31) == JobRing, $sformatf(
          "completion ring holds %0d records %s, expected %0d",
          (head[4:0] - tb_top.u_env.cmpl_tail) & 31,
          when,
          JobRing
          ));
  endtask

  // Short jobs queued while the host leaves the completion ring unread, until both rings
  // are full. Jobs that an abort may hit are played with the prefix check. With
  // parser_aborts every fourth one ends in a parser abort.
  task automatic fill_rings(input bit abortable, input bit parser_aborts, output slp_tb_job jobs[$],
                            output bit full);
    logic [ApbDataW-1:0] head;
    logic [ApbDataW-1:0] last_head;
    slp_tb_job job;
    slp_job script;
    slp_gen generator;
    int unsigned max_mbs;
    int unsigned max_cus;
    int unsigned still;

    generator = gen();
    max_mbs = generator.max_mbs;
    max_cus = generator.max_cus;
    generator.max_mbs = 2;
    generator.max_cus = 2;
    tb_top.u_env.hold_cmpl = 1;
    jobs.delete();
    still = 0;
    last_head = '1;
    while (still < 4 && jobs.size() < 4 * JobRing) begin
      tb_top.u_env.reg_read(RegDescHead, head);
      if (((tb_top.u_env.desc_tail - head[4:0]) & 31) < JobRing) begin
        script = gen().random_job();
        if (parser_aborts && jobs.size() % 4 == 3)
          job = parser_aborted(script, gen().range(1, script.items.size() - 1));
        else job = job_of(script);
        if (abortable) begin
          job.check_mode = JobLenient;
          submit_played(job, RspPrefix);
        end else begin
          submit_played(job, RspExact);
        end
        jobs.push_back(job);
        still = 0;
      end else begin
        still = (head == last_head) ? still + 1 : 0;
        last_head = head;
        tb_top.u_env.cycles(1500);
      end
    end
    generator.max_mbs = max_mbs;
    generator.max_cus = max_cus;
    check_rings_full("after filling");
    full = (errors == 0);
    note($sformatf("rings full with %0d jobs submitted", jobs.size()));
  endtask

  // Soft resets at snapshot writes, at output writes, with output held behind a stalled W
  // channel, with both rings full, with responses held by the parser and at random
  // points, each followed by exact jobs and a set saved before the reset
  task automatic stress_soft_reset();
    slp_tb_job victim;
    slp_tb_job kept;
    slp_tb_job held[$];
    slp_job script;
    moment_e moment;
    longint unsigned kept_set;
    int unsigned release_after;
    bit hit;
    bit full;

    for (int rep = 0; rep < 12; rep++) begin
      moment = moment_e'(rep % 6);
      start();
      profile(ProfileCalm);

      // a set that must survive the reset
      kept = job_of(row_script(3, 0));
      submit(kept);
      finish();
      kept_set = kept.script.wpp_addr;

      profile((rep < 6) ? ProfileBus : ProfileAll);
      release_after = 0;
      hit = 1;
      if (moment == AtRingsFull) begin
        profile(ProfileCalm);
        fill_rings(0, 0, held, full);
      end else begin
        victim = job_of(row_script(gen().range(4, 7), 0, rep % 2 == 1));
        submit(victim);
        repeat (3) submit(stream_job());
        until_moment(AtRandom, victim, 200000, hit);
        tb_top.u_env.cycles(gen().range(0, 600));
        case (moment)
          AtHeldOutput: begin
            until_moment(AtOutputWrite, null, 100000, hit);
            channel_hold[StretchW] = 1;
            tb_top.u_env.cycles(gen().range(500, 2000));
            release_after = 300;
          end
          AtHeldResponses: begin
            channel_hold[StretchRsp] = 1;
            until_moment(AtHeldResponses, null, 100000, hit);
            release_after = 500;
          end
          default: until_moment(moment, null, 100000, hit);
        endcase
      end
      note($sformatf("soft reset %0d at %s%s", rep, moment.name(), unseen(hit)));
      soft_reset(moment.name(), release_after);

      // exact jobs, one of them restoring the set saved before the reset
      start();
      profile((rep < 6) ? ProfileAll : ProfileBus);
      stream(3);
      script = plain_hevc();
      script.init_saved = 1;
      script.init_addr  = kept_set;
      submit(job_of(script));
      finish();
    end
  endtask

  // a row piece whose output (records or slice bytes) is within the given bounds
  function automatic slp_tb_job sized_row(int unsigned ctus, int unsigned min_bytes,
                                          int unsigned max_bytes, bit both_at_two);
    slp_tb_job job;
    int unsigned size;
    for (int attempt = 0; attempt < 40; attempt++) begin
      job  = job_of(row_script(ctus, 0, both_at_two));
      size = Encoder ? job.model_result.stream_bytes : job.model_result.record_bytes;
      if (size >= min_bytes && size <= max_bytes) break;
    end
    return job;
  endfunction

  // wait until the request at index of a job has been accepted
  task automatic until_accepted(slp_tb_job job, int unsigned index);
    longint unsigned start_cycle;
    start_cycle = cycle;
    while (!tb_top.u_syn.accept_at.exists(key(job, index)) && cycle - start_cycle < 300000)
      @(posedge tb_top.clk_i);
    check(tb_top.u_syn.accept_at.exists(key(job, index)), $sformatf(
          "request %0d of job %0d was never accepted", index, job.tag()));
  endtask

  function automatic int unsigned residual_index(slp_tb_job job, bit first);
    int unsigned at;
    at = 0;
    foreach (job.script.items[i])
      if (job.script.items[i].req.op == SynResidual && (!first || at == 0)) at = i;
    return at;
  endfunction

  // Jobs that end on the port while their records or slice bytes and saved sets still
  // wait behind a stalled W or AW channel or held B responses, with a job restoring the
  // dependent-slice set behind them. The wavefront set is taken two CTUs or more before
  // the end, so that its W beats have left the snapshot buffer before the hold and the
  // set saved at the end finds the buffer free.
  task automatic stress_end_buffered();
    slp_tb_job job;
    slp_tb_job user;
    slp_job script;
    int unsigned hold;
    int unsigned ended_in_hold;
    slp_stretch_e channel;
    bit ended;

    start();
    ended_in_hold = 0;
    for (int rep = 0; rep < 9; rep++) begin
      profile((rep % 3 == 2) ? ProfileAll : ProfileCalm);
      job = sized_row(gen().range(4, 6), 64, 2048, rep % 2 == 0);
      submit(job);
      script = plain_hevc();
      script.init_saved = 1;
      script.init_addr = job.script.dep_addr;
      user = job_of(script);
      submit(user);
      submit(stream_job());

      until_accepted(job, residual_index(job, 0));
      case (rep % 3)
        0: channel = StretchW;
        1: channel = StretchAw;
        default: channel = StretchB;
      endcase
      hold = gen().range(1500, 6000);
      channel_hold[channel] = 1;
      tb_top.u_env.cycles(hold);
      ended = tb_top.u_syn.end_cycle.exists(job.tag());
      if (ended) ended_in_hold++;
      note($sformatf(
           "rep %0d: %s held %0d cycles, the job %s",
           rep,
           channel.name(),
           hold,
           ended ? "ended during the hold" : "still running"
           ));
      channel_hold[channel] = 0;
      finish();
    end
    check(ended_in_hold >= 6, $sformatf(
          "only %0d of 9 jobs ended while their output was held", ended_in_hold));
  endtask

  // A job of sixteen large blocks, and a row piece with syntax bins and saved sets, whose
  // W channel, AW channel or B responses are held for 45,000 cycles from its first block,
  // below BUS_TIMEOUT, with a watchdog budget of 2,000 cycles and 1,024 per block. The
  // output fills the write buffer and the bursts in flight, and the wait for room must
  // not be counted. With W or AW held no write buffer can drain, so the job must still
  // be running when the hold ends.
  task automatic stress_watchdog_hold();
    slp_tb_job job;
    slp_stretch_e channel;
    bit ended;

    start();
    profile(ProfileCalm);
    tb_top.u_env.reg_write(RegWdogBase, 2000);
    tb_top.u_env.reg_write(RegWdogPerByte, 0);
    for (int rep = 0; rep < 6; rep++) begin
      if (rep < 3) job = job_of(gen().hevc_throughput_job(16));
      else job = sized_row(6, Encoder ? 1024 : 3072, 1 << 20, 1);
      submit(job);
      submit(job_of(plain_hevc()));
      until_accepted(job, residual_index(job, 1));
      case (rep % 3)
        0: channel = StretchW;
        1: channel = StretchAw;
        default: channel = StretchB;
      endcase
      channel_hold[channel] = 1;
      tb_top.u_env.cycles(45000);
      ended = tb_top.u_syn.end_cycle.exists(job.tag());
      note($sformatf("rep %0d: %s held 45000 cycles, the job %s", rep, channel.name(),
                     ended ? "ended during the hold" : "still running"));
      if (channel != StretchB)
        check(!ended, $sformatf("rep %0d: the job ended while its output could not leave", rep));
      channel_hold[channel] = 0;
      finish();
    end
    tb_top.u_env.reg_write(RegWdogBase, WdogBaseReset);
    tb_top.u_env.reg_write(RegWdogPerByte, WdogPerByteReset);
  endtask

  // Many jobs of both standards and every block size on one seed, the bus and port
  // profiles changing every eight jobs
  task automatic stress_mix();
    int unsigned count;
    int unsigned avc;
    int unsigned hevc_sizes[int unsigned];
    int unsigned avc_cats[int unsigned];
    slp_syn_req_t req;
    longint unsigned start_cycle;

    if (!$value$plusargs("JOBS=%d", count)) count = 64;
    start();
    avc = 0;
    for (int unsigned group = 0; group < count / 8; group++) begin
      profile(profile_e'(group % 4));
      for (int unsigned i = 0; i < 8; i++) begin
        submit(stream_job());
        if (order[$].script.standard == StdAvc) avc++;
        foreach (order[$].script.items[k]) begin
          req = order[$].script.items[k].req;
          if (req.op != SynResidual) continue;
          if (order[$].script.standard == StdAvc) avc_cats[req.resid.cat] = 1;
          else hevc_sizes[req.resid.log2_size] = 1;
        end
      end

      // the next profile starts once most of this group has completed
      start_cycle = cycle;
      while (tb_top.u_env.completed + 4 < tb_top.u_env.submitted && cycle - start_cycle < 1_000_000)
        tb_top.u_env.cycles(64);
    end
    finish(4_000_000);
    note($sformatf("%0d jobs, %0d of them H.264", order.size(), avc));
    check(avc >= count / 4 && avc <= 3 * count / 4, $sformatf(
          "%0d of %0d jobs are H.264, the mix is lopsided", avc, count));
    for (int unsigned size = 2; size <= 5; size++)
      check(hevc_sizes.exists(size), $sformatf("no H.265 block of log2 size %0d in the mix", size));
    for (int unsigned cat = 0; cat <= 4; cat++)
      check(avc_cats.exists(cat), $sformatf("no H.264 block of category %0d in the mix", cat));
  endtask

endmodule
