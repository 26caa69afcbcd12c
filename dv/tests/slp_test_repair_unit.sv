module slp_test_repair_unit;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  localparam int unsigned MemLatency = 3;
  localparam int unsigned RandomCases = 160;
  localparam int unsigned CaseTries = 60;

  // H.264 mb_type of I slices, first context
  localparam int unsigned AvcMbTypeI = 3;

  // memory latencies of the random groups, eight cases each
  localparam int unsigned GroupCases = 8;
  localparam int unsigned Latencies[6] = '{3, 1, 7, 2, 24, 4};

  // requests placed right behind the failing one
  typedef enum int {
    TargetUnit,
    TargetSnapshot,
    TargetAbort,
    TargetSaveEnd,
    Targets
  } target_e;

  // what comes right before the target: an error, or the end of the job
  typedef enum int {
    CauseInitRange,
    CauseInitShort,
    CauseReinit,
    CauseUnderrun,
    CauseLevel,
    CauseOverflow,
    CauseTermValue,
    CauseRecord,
    CauseRequest,
    CauseAbort,
    CauseEnd,
    Causes
  } cause_e;

  localparam cause_e DecCauses[10] = '{
      CauseInitRange,
      CauseUnderrun,
      CauseLevel,
      CauseOverflow,
      CauseAbort,
      CauseReinit,
      CauseInitShort,
      CauseTermValue,
      CauseRequest,
      CauseEnd
  };
  localparam cause_e EncCauses[5] = '{
      CauseRecord, CauseAbort, CauseTermValue, CauseRequest, CauseEnd
  };

  // A job and its answers as the specification gives them. The model answers the begin
  // or SynRaw whose initialization fails RspAborted, so the answers are its own with that
  // request answered RspOk and the error charged to the next request.
  class unit_case;
    string name;
    slp_tb_job job;
    slp_syn_rsp_t rsp[$];
    int unsigned blocks;
    int charged;
    bit lockstep;
    bit overflow;
    bit reads_ahead;
  endclass

  unit_case cases[$];
  int unsigned job_count;
  int unsigned cause_seen[Causes];
  int unsigned target_seen[Targets];

  task automatic run(input string name, output bit found);
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 0;
    found = 1;
    case (name)
      "unit_init_cut": unit_init_cut();
      "unit_init_offset": unit_init_offset();
      "unit_raw_reinit": unit_raw_reinit();
      "unit_record_cut": unit_record_cut();
      "unit_cut_random": unit_cut_random();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  task automatic require_decoder(output bit ok);
    ok = !Encoder;
    if (!ok) fail("this test runs on the decoder build only");
  endtask

  // requests back to back, responses taken at once
  task automatic stream_start(int unsigned latency);
    cases.delete();
    foreach (cause_seen[k]) cause_seen[k] = 0;
    foreach (target_seen[k]) target_seen[k] = 0;
    mem_fixed_latency(latency);
    syn_cfg = '{gap_pct: 0, gap_max: 0, rsp_ready_pct: 100};
    tb_top.u_env.start();
  endtask

  task automatic clean();
    tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
  endtask

  // request builders
  function automatic slp_unit_t avc_unit(int unsigned mb_x, bit left, bit intra, int unsigned cbp);
    slp_unit_t unit;
    unit = '0;
    unit.mb_x = 9'(mb_x);
    unit.left_avail = left;
    unit.intra = intra;
    unit.cbp = 6'(cbp);
    return unit;
  endfunction

  function automatic slp_unit_t random_unit();
    slp_unit_t unit;
    unit = avc_unit(gen().below(40), gen().chance(50), gen().chance(60), gen().below(48));
    unit.above_avail = gen().chance(50);
    unit.skip = !unit.intra && gen().chance(30);
    if (unit.skip) unit.cbp = '0;
    return unit;
  endfunction

  function automatic void insert_request(slp_job script, int unsigned at, slp_syn_req_t req);
    slp_item item;
    item = new(req);
    script.items.insert(at, item);
  endfunction

  // the target request at index at; a snapshot or a save enables its kind
  function automatic void insert_target(slp_job script, int unsigned at, target_e target);
    slp_syn_req_t req;
    case (target)
      TargetUnit: begin
        req = script.blank(SynUnit);
        req.unit = random_unit();
      end
      TargetSnapshot: begin
        req = script.blank(SynSnapshot);
        req.snap = gen().chance(50) ? SnapWpp : SnapDep;
        if (req.snap == SnapWpp) script.save_wpp = 1;
        else script.save_dep = 1;
      end
      TargetAbort: begin
        req = script.blank(SynAbort);
        req.abort_code = slp_err_e'(8'(gen().next()));
      end
      default: begin
        req = script.blank(SynTerminate);
        req.term = TermEndOfSlice;
        req.value = 16'd1;
        req.save_end = 1'b1;
        script.save_dep = 1;
      end
    endcase
    insert_request(script, at, req);
  endfunction

  // a request with a field outside its range
  function automatic slp_syn_req_t bad_request(slp_job script);
    slp_syn_req_t req;
    case (gen().below(4))
      0: begin
        req = script.blank(SynBypass);
        req.count = gen().chance(50) ? 5'd0 : 5'(gen().range(17, 31));
      end
      1: begin
        req = script.blank(SynRaw);
        req.count = 5'(gen().range(17, 31));
      end
      2: begin
        req = script.blank(SynTerminate);
        req.term = slp_term_e'(2'd3);
      end
      default: req = script.blank(slp_syn_op_e'(4'(gen().range(9, 15))));
    endcase
    req.value = 16'(gen().next());
    return req;
  endfunction

  function automatic slp_syn_req_t abort_request(slp_job script);
    slp_syn_req_t req;
    req = script.blank(SynAbort);
    req.abort_code = slp_err_e'(8'(gen().next()));
    return req;
  endfunction

  // A place between two requests where a new one may go: not inside a PCM path, whose
  // raw requests must follow their terminate bin.
  function automatic bit free_gap(slp_job script, int unsigned at);
    slp_syn_req_t prev;
    if (at == 0 || at > script.items.size()) return 0;
    prev = script.items[at-1].req;
    if (prev.op == SynTerminate && prev.term == TermPcm && prev.value[0]) return 0;
    if (prev.op == SynRaw && !prev.reinit) return 0;
    return 1;
  endfunction

  function automatic int unsigned random_gap(slp_job script);
    int unsigned at;
    for (int tries = 0; tries < 20; tries++) begin
      at = gen().range(1, script.items.size() - 1);
      if (free_gap(script, at)) return at;
    end
    return 1;
  endfunction

  function automatic void residuals(slp_job script, output int unsigned at[$]);
    at.delete();
    foreach (script.items[i]) if (script.items[i].req.op == SynResidual) at.push_back(i);
  endfunction

  function automatic int unsigned record_beats_of(slp_block blk);
    slp_beat_t beats[$];
    blk.records(beats);
    return beats.size();
  endfunction

  // initialization failures: an offset of 510 or 511 or a slice too short for nine bits
  function automatic bit init_failure(slp_syn_req_t req, slp_err_e err);
    if (req.op == SynBegin) return err == ErrArithRange || err == ErrSliceUnderrun;
    return req.op == SynRaw && req.reinit && err == ErrArithRange;
  endfunction

  // The answers of the interface specification (Syntax port): an initialization
  // failure is charged to the next request, which word 6 does not count, while the
  // begin or the SynRaw is answered RspOk, the SynRaw with its bits.
  function automatic void spec_answers(unit_case c);
    slp_result res;
    slp_job script;
    int at;
    res = c.job.model_result;
    script = c.job.script;
    c.rsp = res.rsp;
    c.blocks = res.block_count;
    c.charged = res.err_item;
    at = res.err_item;
    if (Encoder || at < 0 || at >= script.items.size()) return;
    if (!init_failure(script.items[at].req, res.err)) return;
    c.rsp[at].status = RspOk;
    c.charged = at + 1;
  endfunction

  function automatic unit_case new_case(string name, slp_tb_job job, bit lockstep);
    unit_case c;
    c = new();
    c.name = name;
    c.job = job;
    c.lockstep = lockstep;
    spec_answers(c);
    if (job.model_result.err != ErrNone) begin
      job.check_mode  = JobCode;
      job.expect_code = job.model_result.err;
    end
    job.play = 0;
    return c;
  endfunction

  // a decoder job on given bytes
  function automatic unit_case dec_case(string name, slp_job script, byte unsigned bytes[$],
                                        bit lockstep);
    tb_top.u_env.tag_script(script);
    return new_case(name, tb_top.u_env.dec_job_bytes(script, bytes), lockstep);
  endfunction

  // every response checked, in lockstep each request held until the one before is answered
  task automatic play_case(unit_case c);
    tb_top.u_env.submit(c.job);
    tb_top.u_env.play_checked(c.job, c.rsp, c.lockstep);
    note($sformatf("job %0d: %s, %s", c.job.tag(), c.name, mode_name(c)));
    if ($test$plusargs("SHOW_REQUESTS"))
      foreach (c.job.script.items[i])
      note($sformatf("  %0d %s: %s", i, tb_top.u_syn.req_image(c.job.script.items[i].req),
                     c.rsp[i].status.name()));
    cases.push_back(c);
  endtask

  function automatic string mode_name(unit_case c);
    return c.lockstep ? "lockstep" : "streamed";
  endfunction

  // the answers the case text gives, checked in the specification's answers
  function automatic void expect_statuses(unit_case c, slp_rsp_status_e statuses[$]);
    foreach (statuses[i])
    check(i < c.rsp.size() && c.rsp[i].status == statuses[i], $sformatf(
          "test construction: %s answers request %0d %s, not %s",
          c.name,
          i,
          (i < c.rsp.size()) ? c.rsp[i].status.name() : "nothing",
          statuses[i].name()
          ));
  endfunction

  function automatic void expect_model(unit_case c, slp_err_e err, int item, int pos = -1);
    slp_result res;
    res = c.job.model_result;
    check(res.err == err && res.err_item == item && !res.not_run &&
            (pos < 0 || res.err_pos == pos), $sformatf(
          "test construction: %s, the model gives %s at request %0d byte %0d, expected %s at request %0d",
          c.name,
          err_name(
              res.err
          ),
          res.err_item,
          res.err_pos,
          err_name(
              err
          ),
          item
          ));
  endfunction

  function automatic bit open_block(unit_case c);
    foreach (c.job.script.items[i])
    if (i >= c.charged && c.job.script.items[i].req.op == SynResidual) return 1;
    return 0;
  endfunction

  // The records of every block answered RspOk are the model's. Word 3 may also count
  // the header slot and sub-block beats of a block still open when the job ended
  // (interface specification, Coefficient records), and nothing is written past it.
  function automatic void check_dec_records(unit_case c, string where);
    slp_tb_job job;
    slp_result exp;
    job = c.job;
    exp = job.model_result;
    tb_top.u_env.check_failed_records(where, job, exp.records,
                                      open_block(c) ? job.record_len : exp.record_bytes);
  endfunction

  // A failed job: code and flags, word 6, word 1 where the specification fixes it,
  // word 3 and the records, and the saved sets. A job that the model runs cleanly was
  // checked whole by the environment.
  function automatic void check_case(unit_case c);
    slp_tb_job job;
    slp_result exp;
    slp_result prior;
    slp_result upper;
    slp_job head;
    slp_cmpl_t got;
    slp_cmpl_t want;
    string where;

    job = c.job;
    exp = job.model_result;
    where = $sformatf("%s job %0d (%s)", c.name, job.tag(), mode_name(c));
    if (!job.done) begin
      fail($sformatf("%s: no completion record", where));
      return;
    end
    if (exp.err == ErrNone) return;
    got  = job.got;
    want = exp.cmpl(job.tag());
    if (got.code != want.code || got.flags[4:0] != want.flags[4:0]) begin
      fail($sformatf("%s: %s, expected %s", where, cmpl_image(got), cmpl_image(want)));
      return;
    end
    tb_top.u_env.check_count(where, "blocks", got.blocks, c.blocks);
    check(got.cycles != 0, $sformatf("%s: a job that ran reports 0 cycles", where));

    if (Encoder) begin
      tb_top.u_env.check_count(where, "terminate bins", got.term_bins, want.term_bins);
      // after a record error word 3 can count beats that were read ahead
      if (c.reads_ahead)
        tb_top.u_env.check_within(where, "record bytes", got.record_bytes, want.record_bytes,
                     job.record_len);
      else tb_top.u_env.check_count(where, "record bytes", got.record_bytes, want.record_bytes);
    end else if (c.overflow) begin
      // the overflow can be found before the block's last bin, and with requests
      // streamed the engine may have begun later ones
      head = job.script.first_items(exp.err_item);
      head.record_capacity = 0;
      prior = tb_top.u_env.scratch.decode(head, job.slice_bytes);
      if (c.lockstep) begin
        upper = exp;
      end else begin
        head = job.script.copy();
        head.record_capacity = 0;
        upper = tb_top.u_env.scratch.decode(head, job.slice_bytes);
      end
      tb_top.u_env.check_within(where, "terminate bins", got.term_bins, prior.term_bins, upper.term_bins);
      tb_top.u_env.check_within(where, "error position", got.err_pos, prior.stream_bytes, upper.stream_bytes);
      check_dec_records(c, where);
    end else begin
      tb_top.u_env.check_count(where, "terminate bins", got.term_bins, want.term_bins);
      tb_top.u_env.check_count(where, "error position", got.err_pos, want.err_pos);
      check_dec_records(c, where);
    end
    tb_top.u_env.host.check_sets(job, want);
  endfunction

  task automatic finish();
    tb_top.u_env.finish_all();
    foreach (cases[i]) check_case(cases[i]);
    note($sformatf("checked: %0d cases", cases.size()));
    cases.delete();
  endtask

  // The case of the review: an H.264 slice of the one byte 0x40, which holds eight of
  // the nine bits of the initialization, and a SynUnit two requests behind the begin.
  // Then the same with other latencies, in lockstep, with a snapshot or a SynAbort in
  // place of the unit, and in H.265.
  function automatic slp_job cut_script(slp_std_e standard, target_e target);
    slp_job script;
    script = new(standard, 0, 26);
    script.add_begin();
    script.add_regular((standard == StdAvc) ? AvcMbTypeI : HevcSplitCu, 0);
    if (target == TargetUnit) script.add_unit(avc_unit(0, 0, 1, 0));
    else insert_target(script, 2, target);
    script.add_regular((standard == StdAvc) ? AvcMbTypeI + 1 : HevcSplitCu + 1, 0);
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  task automatic unit_init_cut();
    byte unsigned bytes[$];
    slp_rsp_status_e statuses[$];
    int unsigned latencies[6] = '{MemLatency, 1, 2, 4, 6, 12};
    target_e targets[3] = '{TargetUnit, TargetSnapshot, TargetAbort};
    unit_case c;
    bit ok;

    require_decoder(ok);
    if (!ok) return;
    bytes = '{8'h40};
    statuses = '{RspOk, RspAborted, RspAborted, RspAborted, RspAborted};
    stream_start(MemLatency);

    // the case as found, then at other latencies
    foreach (latencies[l]) begin
      tb_top.u_env.finish_all();
      mem_fixed_latency(latencies[l]);
      for (int lockstep = 0; lockstep < 2; lockstep++) begin
        c = dec_case($sformatf("slice 40, unit third, latency %0d", latencies[l]),
                     cut_script(StdAvc, TargetUnit), bytes, lockstep);
        expect_model(c, ErrSliceUnderrun, 0, 1);
        expect_statuses(c, statuses);
        play_case(c);
        if (l == 0 && lockstep == 0) clean();
      end
      clean();
    end
    finish();

    // other targets and H.265
    mem_fixed_latency(MemLatency);
    for (int s = 0; s < 2; s++) begin
      foreach (targets[t]) begin
        for (int lockstep = 0; lockstep < 2; lockstep++) begin
          c = dec_case($sformatf("slice 40, %s %s third", s ? "H.265" : "H.264",
                                 targets[t].name()), cut_script(s ? StdHevc : StdAvc,
                                                                targets[t]), bytes, lockstep);
          expect_model(c, ErrSliceUnderrun, 0, 1);
          expect_statuses(c, statuses);
          play_case(c);
        end
        clean();
      end
    end
    finish();
  endtask

  // slice bytes whose first nine bits are the given offset
  function automatic void offset_bytes(int unsigned offset, output byte unsigned bytes[$]);
    bytes.delete();
    bytes.push_back(8'hFF);
    bytes.push_back(8'(((offset & 1) << 7) | gen().below(128)));
    repeat (gen().range(0, 6)) bytes.push_back(8'(gen().range(4, 255)));
  endfunction

  // one request ahead of the target, of a kind that the port can take second
  function automatic void lead_request(slp_job script, int unsigned kind);
    slp_block blk;
    case (kind)
      0:
      script.add_regular((script.standard == StdAvc) ? AvcMbTypeI : HevcSplitCu, gen().chance(50));
      1: script.add_bypass(gen().range(1, 16), gen().next());
      2: script.add_terminate(gen().chance(50) ? TermEndOfSlice : TermPcm, 0);
      default: begin
        if (script.standard == StdAvc) begin
          script.add_unit(avc_unit(0, 0, 1, 15));
        end else begin
          blk = gen().hevc_block(gen().range(2, 4), 0, 0, 0, 0, 22, 7);
          script.add_residual(blk);
        end
      end
    endcase
  endfunction

  // requests after the target up to the end of the slice
  function automatic void tail_requests(slp_job script);
    int unsigned blk_idx;
    if (script.standard == StdAvc) begin
      blk_idx = gen().below(16);
      script.add_unit(avc_unit(1, 1, 1, 1 << (blk_idx / 4)));
      script.add_regular(AvcMbTypeI, 0);
      script.add_residual(gen().avc_block(2, blk_idx, 0, 1));
    end else begin
      script.add_regular(HevcCbfLuma, 1);
      script.add_residual(gen().hevc_block(2, 0, gen().below(3), 0, 0, 22, 1));
    end
    script.add_terminate(gen().chance(50) ? TermMustEnd : TermEndOfSlice, 1);
  endfunction

  // Initial offsets of 510 and 511 with the target first or second after the begin, in
  // both standards, streamed and in lockstep. The request after the begin is charged.
  task automatic unit_init_offset();
    target_e targets[3] = '{TargetUnit, TargetSnapshot, TargetAbort};
    slp_rsp_status_e statuses[$];
    byte unsigned bytes[$];
    slp_job script;
    slp_std_e standard;
    unit_case c;
    string place;
    int unsigned offset;
    int unsigned count;
    bit ok;

    require_decoder(ok);
    if (!ok) return;
    stream_start(MemLatency);
    count = 0;
    foreach (targets[t]) begin
      for (int unsigned k = 0; k < 16; k++) begin
        standard = k[0] ? StdHevc : StdAvc;
        offset = k[1] ? 511 : 510;
        script = new(standard, gen().range(0, (standard == StdAvc) ? 3 : 2), gen().range(0, QpMax));
        script.zero_prefix = gen().range(0, 2);
        script.add_begin();

        // the lead request takes every kind in turn, in both standards
        if (k[2]) lead_request(script, (k / 8) * 2 + t % 2);
        insert_target(script, script.items.size(), targets[t]);
        tail_requests(script);
        offset_bytes(offset, bytes);
        place = "first";
        if (k[2]) place = "second";
        c = dec_case($sformatf("offset %0d, %s %s %s", offset, standard.name(), targets[t].name(),
                               place), script, bytes, k[3] ^ k[1]);
        expect_model(c, ErrArithRange, 0, 2);
        statuses.delete();
        statuses.push_back(RspOk);
        repeat (script.items.size() - 1) statuses.push_back(RspAborted);
        expect_statuses(c, statuses);
        play_case(c);
        count++;
        if (count % 4 == 0) clean();
      end
      finish();
    end
  endtask

  // One or more H.264 macroblocks, the last of them I_PCM with samples bytes, or an H.265
  // CU with pcm_flag. raw_at is the SynRaw that re-initializes.
  function automatic slp_job pcm_script(slp_std_e standard, int unsigned lead, int unsigned samples,
                                        output int unsigned raw_at);
    slp_job script;
    slp_unit_t unit;
    int unsigned cbp;
    int unsigned value;

    script = new(standard, 0, gen().range(0, QpMax));
    script.zero_prefix = gen().range(0, 2);
    script.add_begin();
    for (int unsigned m = 0; m < lead; m++) begin
      if (m != 0) script.add_terminate(TermEndOfSlice, 0);
      if (standard == StdAvc) begin
        cbp = gen().range(1, 15);
        script.add_unit(avc_unit(m, m != 0, 1, cbp));
        gen().syntax_bins(script, 0, 84);
        for (int unsigned b = 0; b < 16; b++)
        if (cbp[b/4]) script.add_residual(gen().avc_block(2, b, 0, script.block_count()));
      end else begin
        gen().syntax_bins(script, HevcSaoMerge, HevcTransformSkip + 1);
        script.add_regular(HevcCbfLuma, 1);
        script.add_residual(gen().hevc_block(gen().range(2, 4), 0, 0, 0, 0, 22,
                                             script.block_count()));
      end
    end

    // the PCM path: its bin, samples from the byte boundary, re-initialization
    if (lead != 0) script.add_terminate(TermEndOfSlice, 0);
    if (standard == StdAvc) begin
      unit = avc_unit(lead, lead != 0, 1, 0);
      unit.ipcm = 1'b1;
      script.add_unit(unit);
      script.add_regular(AvcMbTypeI, 1);
    end else begin
      gen().syntax_bins(script, HevcSaoMerge, HevcTransformSkip + 1);
    end
    script.add_terminate(TermPcm, 1);
    for (int unsigned i = 0; i < samples; i += 2) begin
      // samples of 4 or more, so that no emulation-prevention byte joins them
      value = (gen().range(4, 255) << 8) | gen().range(4, 255);
      if (i + 1 < samples) script.add_raw(16, value, i == 0, i + 2 >= samples);
      else script.add_raw(8, value & 8'hFF, i == 0, 1);
    end
    raw_at = script.items.size() - 1;
    return script;
  endfunction

  // The slice up to the last PCM sample as the model codes it, then nine bits that give
  // the offset and a few more bytes.
  function automatic void reinit_bytes(slp_job script, int unsigned raw_at, int unsigned offset,
                                       output byte unsigned bytes[$]);
    slp_job head;
    byte unsigned tail[$];
    head = script.first_items(raw_at + 1);
    raw_encode(head, bytes);
    offset_bytes(offset, tail);
    repeat (2) tail.push_back(8'(gen().range(4, 255)));
    foreach (tail[i]) bytes.push_back(tail[i]);
  endfunction

  // H.264 I_PCM macroblocks whose re-initialization finds 510 or 511, followed by a
  // SynUnit (right behind the SynRaw or behind an end_of_slice_flag), a snapshot or a
  // SynAbort, then more requests. A few H.265 pcm_flag paths with a SynUnit as well.
  task automatic unit_raw_reinit();
    target_e targets[3] = '{TargetUnit, TargetSnapshot, TargetAbort};
    byte unsigned bytes[$];
    slp_job script;
    slp_std_e standard;
    target_e target;
    unit_case c;
    string place;
    int unsigned raw_at;
    int unsigned offset;
    int unsigned samples;
    bit behind_eos;
    bit ok;

    require_decoder(ok);
    if (!ok) return;
    stream_start(MemLatency);
    for (int unsigned k = 0; k < 24; k++) begin
      standard = (k >= 20) ? StdHevc : StdAvc;
      target = (k < 12 || k >= 20) ? TargetUnit : targets[(k/2)%3];
      offset = k[0] ? 511 : 510;
      behind_eos = (standard == StdAvc) && k[2] && (k < 12);
      samples = k[3] ? 384 : gen().range(1, 24);
      script = pcm_script(standard, k[1] ? gen().range(1, 3) : 0, samples, raw_at);
      if (behind_eos) script.add_terminate(TermEndOfSlice, 0);
      insert_target(script, script.items.size(), target);
      tail_requests(script);
      reinit_bytes(script, raw_at, offset, bytes);
      place = "";
      if (behind_eos) place = "end_of_slice_flag then ";
      c = dec_case($sformatf("%s PCM of %0d bytes, offset %0d, %s%s", standard.name(), samples,
                             offset, place, target.name()), script, bytes, ^k[3:0]);
      expect_model(c, ErrArithRange, raw_at);
      check(c.rsp[raw_at].status == RspOk && c.charged == raw_at + 1, $sformatf(
            "test construction: %s, the SynRaw at %0d is answered %s", c.name, raw_at,
            c.rsp[raw_at].status.name()));
      play_case(c);
      if (k % 3 == 2) clean();
      if (k % 8 == 7) finish();
    end
    finish();
  endtask

  // Decoder: a random job with the error of the cause right before the target, or null
  // when this draw gives no such job.
  function automatic unit_case dec_random_case(cause_e cause, target_e target, bit lockstep);
    slp_job script;
    slp_result probe;
    slp_block blk;
    byte unsigned bytes[$];
    int unsigned at[$];
    int unsigned raw_at;
    int unsigned length;
    int unsigned ahead;
    int unsigned size;
    int unsigned pick;
    int magnitude;
    int err_at;
    unit_case c;

    if (cause == CauseReinit)
      script = pcm_script(gen().pick_standard(), gen().range(0, 2), gen().range(1, 40), raw_at);
    else script = gen().random_job();
    if (cause == CauseReinit) tail_requests(script);
    tb_top.u_env.tag_script(script);
    tb_top.u_env.bytes_of(script, bytes);
    err_at = -1;

    case (cause)
      CauseInitRange: begin
        while (bytes.size() < 2) bytes.push_back(8'h55);
        bytes[0] = 8'hFF;
        bytes[1] = 8'((gen().below(2) << 7) | (bytes[1] & 8'h7F));
        err_at = 0;
      end
      CauseInitShort: begin
        bytes = '{8'(gen().range(4, 255))};
        err_at = 0;
      end
      CauseReinit: begin
        reinit_bytes(script, raw_at, gen().chance(50) ? 511 : 510, bytes);
        err_at = raw_at;
      end
      CauseUnderrun: begin
        if (bytes.size() < 3) return null;
        length = gen().range(2, bytes.size() - 1);
        while (bytes.size() > length) void'(bytes.pop_back());
        probe = tb_top.u_env.scratch.decode(script, bytes);
        if (probe.err != ErrSliceUnderrun || probe.err_item < 1) return null;
        err_at = probe.err_item;
      end
      CauseLevel: begin
        residuals(script, at);
        if (at.size() == 0) return null;
        pick = at[gen().below(at.size())];
        blk = script.items[pick].blk;
        magnitude = gen().chance(50) ? int'(gen().range(32769, 40000)) :
            int'(gen().range(70_000, 170_000));
        if (gen().chance(50)) magnitude = -magnitude;
        if (script.standard == StdAvc)
          blk.coef[avc_slot(blk.cat, script.field_pic, gen().below(avc_max_coeff(blk.cat)))] =
              magnitude;
        else blk.set(gen().below(blk.side()), gen().below(blk.side()), magnitude);
        raw_encode(script, bytes);
        err_at = pick;
      end
      CauseOverflow: begin
        residuals(script, at);
        ahead = 0;
        foreach (at[i]) begin
          size = BeatBytes * record_beats_of(script.items[at[i]].blk);
          if (size > BeatBytes && gen().chance(40)) begin
            err_at = at[i];
            script.record_capacity = ahead + BeatBytes * gen().range(
                (ahead == 0) ? 1 : 0, size / BeatBytes - 1);
            break;
          end
          ahead += size;
        end
        if (err_at < 0) return null;
      end
      CauseTermValue: begin
        foreach (script.items[i])
        if (script.items[i].req.op == SynTerminate && script.items[i].req.term == TermEndOfSlice &&
            !script.items[i].req.value[0] && gen().chance(50)) begin
          err_at = i;
          break;
        end
        if (err_at < 0) return null;
        script.items[err_at].req.term = TermMustEnd;
      end
      CauseRequest: begin
        err_at = random_gap(script);
        insert_request(script, err_at, bad_request(script));
      end
      CauseAbort: begin
        err_at = random_gap(script);
        insert_request(script, err_at, abort_request(script));
      end
      default: begin
        err_at = script.items.size() - 1;
        if (gen().chance(50)) bytes.push_back(8'(gen().range(1, 255)));
      end
    endcase

    insert_target(script, err_at + 1, target);
    c = dec_case($sformatf("%s %s then %s", script.standard.name(), cause.name(), target.name()),
                 script, bytes, lockstep);
    probe = c.job.model_result;
    c.overflow = (cause == CauseOverflow);
    if (cause == CauseEnd) begin
      if (probe.err != ErrNone && !(probe.err == ErrTrailing && probe.err_item == err_at))
        return null;
    end else begin
      if (probe.err_item != err_at || probe.not_run) return null;
      case (cause)
        CauseInitRange, CauseReinit: if (probe.err != ErrArithRange) return null;
        CauseInitShort, CauseUnderrun: if (probe.err != ErrSliceUnderrun) return null;
        CauseLevel: if (probe.err != ErrLevelRange && probe.err != ErrEgkPrefix) return null;
        CauseOverflow: if (probe.err != ErrRecordOverflow) return null;
        CauseTermValue: if (probe.err != ErrTermValue) return null;
        CauseRequest: if (probe.err != ErrRequest) return null;
        default: if (probe.err != ErrParserAbort) return null;
      endcase
    end
    return c;
  endfunction

  // A fault in the record of block number nb: the stream ends before its header (0), its
  // first sub-block holds only zeros (1) or a header field is wrong (2). Returns 0 when
  // the block cannot take the fault.
  function automatic bit record_fault(ref slp_beat_t beats[$], input int unsigned nb,
                                      input int unsigned kind, output string detail);
    int unsigned heads[$];
    slp_rec_hdr_t hdr;
    record_headers(beats, heads);
    hdr = slp_rec_hdr_t'(beats[heads[nb]]);
    case (kind)
      0: begin
        if (heads[nb] == 0) return 0;
        while (beats.size() > heads[nb]) void'(beats.pop_back());
        detail = " (records end before the block)";
      end
      1: begin
        if (hdr.sb_count == 0) return 0;
        beats[heads[nb]+1] = '0;
        beats[heads[nb]+2] = '0;
        detail = " (first sub-block empty)";
      end
      default: begin
        if (gen().chance(50)) hdr.magic = 4'hC;
        else hdr.blk_tag = ~hdr.blk_tag;
        beats[heads[nb]] = slp_beat_t'(hdr);
        detail = " (header field)";
      end
    endcase
    return 1;
  endfunction

  // a clean job with room for every byte, and with the records of the script or given ones
  function automatic unit_case enc_case(string name, slp_job script, slp_beat_t beats[$],
                                        bit lockstep);
    byte unsigned bytes[$];
    tb_top.u_env.tag_script(script);
    tb_top.u_env.bytes_of(script, bytes);
    script.slice_capacity = bytes.size() + 64;
    return new_case(name, tb_top.u_env.enc_job_records(script, beats), lockstep);
  endfunction

  // Encoder: H.264 and H.265 blocks whose last record before the target fails, in every
  // way the encoder can find, streamed and in lockstep.
  task automatic unit_record_cut();
    slp_job script;
    slp_job whole;
    slp_block blk;
    slp_beat_t beats[$];
    slp_std_e standard;
    target_e target;
    unit_case c;
    string detail;
    int unsigned blocks;
    int unsigned err_at;
    int unsigned count;
    int unsigned fault;
    bit ok;

    ok = Encoder;
    if (!ok) begin
      fail("this test runs on the encoder build only");
      return;
    end
    stream_start(MemLatency);
    count = 0;
    for (int unsigned k = 0; k < 48; k++) begin
      standard = k[0] ? StdHevc : StdAvc;
      fault = (k / 2) % 3;
      target = target_e'((k / 6) % 4);
      script = new(standard, 0, gen().range(20, 40));
      script.add_begin();
      blocks = gen().range(1, 3);
      if (standard == StdAvc) begin
        script.add_unit(avc_unit(0, 0, 1, 1));
        script.add_regular(AvcMbTypeI, 0);
        for (int unsigned b = 0; b < blocks; b++) begin
          blk = gen().avc_block(2, b, 0, b);
          if (blk.nonzero_count() == 0) blk.coef[0] = 1;
          script.add_residual(blk);
        end
      end else begin
        for (int unsigned b = 0; b < blocks; b++) begin
          script.add_regular(HevcCbfLuma, 1);
          script.add_residual(gen().hevc_block(gen().range(2, 5), 0, 0, 0, 0, 22, b));
        end
      end
      err_at = script.items.size() - 1;
      insert_target(script, script.items.size(), target);
      tail_requests(script);
      whole = script.copy();
      whole.records(beats);
      if (!record_fault(beats, blocks - 1, (fault == 0 && blocks == 1) ? 2 : fault, detail))
        fail("test construction: a block without a sub-block");
      c = enc_case($sformatf("%s %0d blocks, last%s, then %s", standard.name(), blocks, detail,
                             target.name()), script, beats, (k / 3 + k / 24) % 2);
      c.reads_ahead = 1;
      check(c.job.model_result.err inside {ErrRecordField, ErrRecordUnderrun, ErrRecordEmpty} &&
              c.job.model_result.err_item == err_at, $sformatf(
            "test construction: %s, the model gives %s at request %0d, expected request %0d",
            c.name, err_name(c.job.model_result.err), c.job.model_result.err_item, err_at));
      play_case(c);
      count++;
      if (count % 3 == 0) clean();
      if (count % 12 == 0) finish();
    end
    finish();
  endtask

  // Encoder: a random job with the error of the cause right before the target.
  function automatic unit_case enc_random_case(cause_e cause, target_e target, bit lockstep);
    slp_job script;
    slp_result probe;
    slp_beat_t beats[$];
    byte unsigned bytes[$];
    int unsigned at[$];
    int unsigned nb;
    slp_syn_req_t req;
    int err_at;
    string detail;
    unit_case c;

    script = gen().random_job();
    tb_top.u_env.tag_script(script);
    tb_top.u_env.bytes_of(script, bytes);
    script.records(beats);
    detail = "";
    err_at = -1;

    case (cause)
      CauseRecord: begin
        residuals(script, at);
        if (at.size() == 0) return null;
        nb = gen().below(at.size());
        err_at = at[nb];
        if (!record_fault(beats, nb, gen().below(3), detail)) return null;
      end
      CauseTermValue: begin
        err_at = random_gap(script);
        req = script.blank(SynTerminate);
        req.term = TermMustEnd;
        insert_request(script, err_at, req);
      end
      CauseRequest: begin
        err_at = random_gap(script);
        insert_request(script, err_at, bad_request(script));
      end
      CauseAbort: begin
        err_at = random_gap(script);
        insert_request(script, err_at, abort_request(script));
      end
      default: err_at = script.items.size() - 1;
    endcase

    insert_target(script, err_at + 1, target);
    tb_top.u_env.tag_script(script);

    // room for every byte of the clean script, so that no job overflows by the bytes that
    // its pipeline holds when the error is found
    script.slice_capacity = bytes.size() + 64;
    c = new_case($sformatf("%s %s then %s", script.standard.name(), cause.name(), target.name()),
                 tb_top.u_env.enc_job_records(script, beats), lockstep);
    c.reads_ahead = (cause == CauseRecord);
    c.name = {c.name, detail};
    probe = c.job.model_result;
    if (cause == CauseEnd) return (probe.err == ErrNone) ? c : null;
    if (probe.err_item != err_at || probe.not_run) return null;
    case (cause)
      CauseRecord:
      if (!(probe.err inside {ErrRecordField, ErrRecordUnderrun, ErrRecordEmpty})) return null;
      CauseTermValue: if (probe.err != ErrTermValue) return null;
      CauseRequest: if (probe.err != ErrRequest) return null;
      default: if (probe.err != ErrParserAbort) return null;
    endcase
    return c;
  endfunction

  // Random jobs of both standards with an error right before a SynUnit, a snapshot, a
  // SynAbort or a terminate that saves a set, streamed and in lockstep, at several
  // memory latencies, a clean job after every second one.
  task automatic unit_cut_random();
    unit_case c;
    cause_e cause;
    target_e target;
    int unsigned count;
    int unsigned kinds;
    bit lockstep;

    count = (job_count != 0) ? job_count : RandomCases;
    kinds = Encoder ? $size(EncCauses) : $size(DecCauses);
    stream_start(Latencies[0]);
    for (int unsigned j = 0; j < count; j++) begin
      if (j % GroupCases == 0 && j != 0) begin
        finish();
        mem_fixed_latency(Latencies[(j/GroupCases)%$size(Latencies)]);
      end
      cause = Encoder ? EncCauses[j%kinds] : DecCauses[j%kinds];
      target = target_e'((j / kinds + j % kinds) % int'(Targets));
      lockstep = (j / kinds / int'(Targets)) % 2;
      c = null;
      for (int tries = 0; tries < CaseTries && c == null; tries++)
      c = Encoder ? enc_random_case(cause, target, lockstep) :
          dec_random_case(cause, target, lockstep);
      if (c == null) begin
        fail($sformatf("test construction: no job for %s then %s in %0d tries", cause.name(),
                       target.name(), CaseTries));
        continue;
      end
      cause_seen[cause]++;
      target_seen[target]++;
      play_case(c);
      if (j % 2 == 1) clean();
    end
    finish();
    for (int unsigned k = 0; k < kinds; k++) begin
      cause = Encoder ? EncCauses[k] : DecCauses[k];
      check(cause_seen[cause] != 0, $sformatf("cover: no job with %s", cause.name()));
    end
    for (int t = 0; t < int'(Targets); t++) begin
      target = target_e'(t);
      check(target_seen[t] != 0, $sformatf("cover: no job with %s", target.name()));
    end
  endtask

endmodule
