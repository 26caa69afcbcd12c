module slp_test_repair_walk;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  localparam int unsigned MemLatency = 3;
  localparam int unsigned CutCapacity = 2592;
  localparam int unsigned CutRepeats = 16;
  localparam int unsigned SweepJobs = 24;

  // H.264 mb_type of I slices, first context
  localparam int unsigned AvcMbTypeI = 3;

  // a level whose escape code is longer than the standards allow
  localparam int unsigned EscapeMin = 70_000;
  localparam int unsigned EscapeMax = 170_000;

  // Levels outside -32768 to 32767 with a legal escape code. In H.265 four levels of
  // 100 ahead of it raise cRiceParam to 4. In H.264 the UEG0 suffix of a magnitude
  // up to 32781 has 14 prefix ones.
  localparam int unsigned RangeRamp = 100;
  localparam int unsigned HevcOverMin = 33_000;
  localparam int unsigned HevcOverMax = 60_000;
  localparam int unsigned AvcOverMin = 32_769;
  localparam int unsigned AvcOverMax = 32_781;

  // slow record writes of the second pass
  localparam int unsigned SlowWriteMin = 60;
  localparam int unsigned SlowWriteMax = 120;
  localparam int unsigned SlowReadyMin = 30;
  localparam int unsigned SlowReadyMax = 70;

  typedef enum int {
    FirstDense32,
    FirstFew32,
    FirstMany32,
    FirstDense16,
    FirstDense8,
    FirstKinds
  } first_e;

  typedef enum int {
    CutUnderrun,
    LongEscape,
    LevelOverRange
  } fault_e;

  // One failing job: the script, its slice, where the first block ends, and the model's
  // bounds on what the engine may report beyond the model's own counts.
  class walk_case;
    string name;
    slp_job script;
    byte unsigned bytes[$];
    int unsigned first_end;
    slp_tb_job job;
    slp_result prior;
    int unsigned open_sub_blocks;
  endclass

  walk_case cases[$];
  int unsigned kinds_seen[string];

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "walk_done_cut": walk_done_cut();
      "walk_done_sweep": walk_done_sweep();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  function automatic void seen_kind(string kind);
    kinds_seen[kind] = kinds_seen.exists(kind) ? kinds_seen[kind] + 1 : 1;
  endfunction

  task automatic require_decoder(output bit ok);
    ok = !Encoder;
    if (!ok) fail("this test runs on the decoder build only");
  endtask

  // memory of the case: latency 3, every channel prompt
  function automatic void prompt_memory();
    mem_fixed_latency(MemLatency);
  endfunction

  // record writes answered late and W beats accepted in part of the cycles
  function automatic void slow_writes();
    mem_fixed_latency(MemLatency);
    mem_cfg.wr_lat_min  = SlowWriteMin;
    mem_cfg.wr_lat_max  = SlowWriteMax;
    mem_cfg.w_ready_pct = gen().range(SlowReadyMin, SlowReadyMax);
  endfunction

  // block builders
  // a 32x32 block that lists count sub-blocks, each with its first coefficient set
  function automatic slp_block few_hevc(int unsigned count, int unsigned blk_tag);
    slp_block blk;
    logic [63:0] picked;
    int unsigned sb;
    blk = slp_block::hevc(5, 0, 0, 0, blk_tag);
    picked = '0;
    while (slp_model::popcount(picked) < count) begin
      sb = gen().below(64);
      if (picked[sb]) continue;
      picked[sb] = 1;
      for (int unsigned k = 0; k < 16; k++)
      if (k == 0 || gen().chance(30)) blk.set((sb % 8) * 4 + k % 4, (sb / 8) * 4 + k / 4,
                                               gen().signed_level(20));
    end
    return blk;
  endfunction

  function automatic slp_block first_block(first_e kind);
    slp_block blk;
    case (kind)
      FirstDense32: blk = gen().dense_hevc(5, 40, 0);
      FirstFew32: blk = few_hevc(gen().range(2, 4), 0);
      FirstMany32: blk = gen().hevc_block(5, 0, 0, 0, 0, gen().range(4, 12), 0);
      FirstDense16: blk = gen().dense_hevc(4, 30, 0);
      default: blk = gen().dense_hevc(3, 30, 0);
    endcase
    return blk;
  endfunction

  // raster position of scan position p of the last sub-block of an H.265 block
  function automatic int unsigned last_scan_pos(slp_block blk, int unsigned p = 15);
    int unsigned sb_scan[$];
    int unsigned in_scan[$];
    int unsigned sb_side;
    int unsigned sb;
    sb_side = blk.side() / 4;
    hevc_scan(blk.log2_size - 2, blk.scan_idx, sb_scan);
    hevc_scan(2, blk.scan_idx, in_scan);
    sb = sb_scan[sb_scan.size()-1];
    return ((sb / sb_side) * 4 + in_scan[p] / 4) * blk.side() + (sb % sb_side) * 4 +
        in_scan[p] % 4;
  endfunction

  // The next block is dense, so the bins of its first sub-block need more than the
  // bits that a cut one byte after the first block leaves. Its remaining levels are
  // read from the final scan position down. With a long escape the first has a
  // prefix past the limit, and with a level out of range the fifth is out of range.
  function automatic slp_block next_hevc(int unsigned log2_size, fault_e fault);
    slp_block blk;
    blk = gen().dense_hevc(log2_size, gen().range(8, 40), 1);
    if (fault == LongEscape)
      blk.coef[last_scan_pos(blk)] = gen().either_sign(gen().range(EscapeMin, EscapeMax));
    if (fault == LevelOverRange) begin
      for (int unsigned p = 12; p <= 15; p++)
      blk.coef[last_scan_pos(blk, p)] = gen().either_sign(RangeRamp);
      blk.coef[last_scan_pos(blk, 11)] =
          gen().either_sign(gen().range(HevcOverMin, HevcOverMax));
    end
    return blk;
  endfunction

  // scripts: begin, the finished block, the next block, a regular bin, end of slice
  function automatic slp_job hevc_script(slp_block first, slp_block next);
    slp_job script;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
    script.add_begin();
    script.add_residual(first);
    script.add_residual(next);
    script.add_regular(HevcSplitCu, gen().chance(50));
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // H.264: a dense luma 4x4 block and the next one of its 8x8 quadrant, or a dense
  // Intra16x16 DC block and the first AC block
  function automatic slp_job avc_script(bit dc_first, fault_e fault);
    slp_job script;
    slp_unit_t unit;
    slp_block next;
    int unsigned quad;
    int unsigned last;

    script = new(StdAvc, 0, gen().range(20, 40));
    script.add_begin();
    unit = '0;
    unit.mb_x = 9'(gen().below(8));
    unit.intra = 1;
    quad = gen().below(4);
    if (dc_first) begin
      unit.intra16x16 = 1;
      unit.cbp = 6'h0F;
    end else begin
      unit.cbp = 6'(1 << quad);
    end
    script.add_unit(unit);
    if (dc_first) begin
      script.add_residual(gen().dense_avc(0, 0, 0, 40));
      next = gen().dense_avc(1, 0, 1, gen().range(8, 40));
    end else begin
      script.add_residual(gen().dense_avc(2, 4 * quad, 0, 40));
      next = gen().dense_avc(2, 4 * quad + 1, 1, gen().range(8, 40));
    end
    last = avc_slot(next.cat, 0, avc_max_coeff(next.cat) - 1);
    if (fault == LongEscape)
      next.coef[last] = gen().either_sign(gen().range(EscapeMin, EscapeMax));
    if (fault == LevelOverRange)
      next.coef[last] = gen().either_sign(gen().range(AvcOverMin, AvcOverMax));
    script.add_residual(next);
    script.add_regular(AvcMbTypeI, gen().chance(50));
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // the script's requests before index, as the model decodes them from bytes
  function automatic slp_result decode_before(slp_job script, byte unsigned bytes[$],
                                              int unsigned index);
    slp_job head;
    head = script.first_items(index);
    head.record_capacity = 0;
    return tb_top.u_env.scratch.decode(head, bytes);
  endfunction

  // Local helper, not part of the model: the model's coder and walks decode the
  // script up to the block that fails, and the sub-blocks holding a level when the
  // walk stops bound the sub-blocks that can be complete. No beat of that block
  // can be written before one of its sub-blocks is complete.
  function automatic int unsigned open_sub_blocks(slp_job script, byte unsigned bytes[$],
                                                  int unsigned failing);
    slp_coder coder;
    slp_avc_walk avc;
    slp_hevc_walk hevc;
    slp_syn_req_t req;
    slp_block blk;
    byte unsigned rbsp[$];
    int unsigned nal_index[$];
    int unsigned block;

    coder = new(0);
    avc = new();
    hevc = new();
    coder.ctx = init_bank(script.standard, script.init_type, script.slice_qp);
    ep_remove(bytes, script.zero_prefix, rbsp, nal_index);
    coder.dec.load(rbsp);
    block = 0;
    foreach (script.items[k]) begin
      req = script.items[k].req;
      case (req.op)
        SynBegin: coder.start();
        SynRegular: void'(coder.regular(req.ctx, 0));
        SynUnit: if (script.standard == StdAvc) avc.unit(req.unit);
        SynResidual: begin
          blk = slp_block::from_resid(script.standard,
                                      slp_model::normalize(script.standard, req.resid));
          if (script.standard == StdAvc) void'(avc.residual(coder, blk, script.field_pic));
          else hevc.residual(coder, blk, script.sign_hiding);
          if (block == failing) return slp_model::popcount(blk.bitmap());
          block++;
        end
        default: ;
      endcase
    end
    return 0;
  endfunction

  // a failing job on the slice and record capacity given
  function automatic walk_case make_case(string name, slp_job script, byte unsigned bytes[$],
                                         int unsigned first_end, int unsigned capacity);
    walk_case c;
    slp_job copy;
    slp_result res;
    c = new();
    c.name = name;
    copy = script.copy();
    copy.tag = 0;
    copy.record_capacity = capacity;
    tb_top.u_env.tag_script(copy);
    c.script = copy;
    c.bytes = bytes;
    c.first_end = first_end;
    c.job = tb_top.u_env.dec_job_bytes(copy, bytes);
    res = c.job.model_result;
    check(res.err != ErrNone && !res.not_run && res.err_block >= 0, $sformatf(
          "test construction: %s job %0d decodes to %s", name, copy.tag, err_name(res.err)));
    c.job.check_mode = JobCode;
    c.job.expect_code = res.err;
    c.job.play = 0;
    c.prior = decode_before(copy, bytes, copy.residual_item(res.err_block));
    c.open_sub_blocks = open_sub_blocks(copy, bytes, res.err_block);
    return c;
  endfunction

  // slice bytes of a script and the escaped bytes that hold the first block's bits
  function automatic void slice_of(input slp_job script, input fault_e fault,
                                   output byte unsigned bytes[$], output int unsigned first_end);
    slp_result head;
    if (fault != CutUnderrun) raw_encode(script, bytes);
    else tb_top.u_env.bytes_of(script, bytes);
    head = decode_before(script, bytes, script.residual_item(0) + 1);
    check(head.err == ErrNone && head.blocks.size() == 1, $sformatf(
          "test construction: the first block decodes to %s", err_name(head.err)));
    first_end = head.stream_bytes;
  endfunction

  function automatic int unsigned records_of(slp_job script);
    slp_beat_t beats[$];
    foreach (script.items[i])
    if (script.items[i].req.op == SynResidual) script.items[i].blk.records(beats);
    return BeatBytes * beats.size();
  endfunction

  // the failing job with every response checked, then a clean job
  task automatic submit_case(walk_case c);
    tb_top.u_env.submit(c.job);
    tb_top.u_env.play_checked(c.job, c.job.model_result.rsp);
    cases.push_back(c);
    tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
  endtask

  // Completion record and records. A block answered RspOk has its records complete,
  // and word 3 counts them, plus the header slot and the sub-block beats of the
  // failing block if any of its sub-blocks can be complete.
  function automatic void check_case(walk_case c);
    slp_tb_job job;
    slp_result res;
    slp_cmpl_t got;
    slp_cmpl_t exp;
    string where;
    int unsigned most;

    job = c.job;
    res = job.model_result;
    where = $sformatf("%s job %0d", c.name, job.tag());
    if (!job.done) begin
      fail($sformatf("%s: no completion record", where));
      return;
    end
    got = job.got;
    exp = res.cmpl(job.tag());
    note($sformatf("%s: %s", where, cmpl_image(got)));
    if (got.code != exp.code || got.flags[4:0] != exp.flags[4:0]) begin
      fail($sformatf("%s: %s, expected %s", where, cmpl_image(got), cmpl_image(exp)));
      return;
    end
    tb_top.u_env.check_count(where, "blocks (word 6)", got.blocks, exp.blocks);
    tb_top.u_env.check_count(where, "terminate bins", got.term_bins, exp.term_bins);

    // an H.265 level range error is found at the last bin of its sub-block
    if (c.script.standard == StdHevc && res.err == ErrLevelRange)
      tb_top.u_env.check_within(where, "error position", got.err_pos, exp.err_pos, job.slice_len);
    else tb_top.u_env.check_count(where, "error position", got.err_pos, exp.err_pos);

    // every bin before the failing block was answered
    tb_top.u_env.check_within(where, "regular bins", got.regular_bins, c.prior.regular_bins, 32'hFFFF_FFFF);
    tb_top.u_env.check_within(where, "bypass bins", got.bypass_bins, c.prior.bypass_bins, 32'hFFFF_FFFF);
    tb_top.u_env.check_within(where, "stream bytes", got.stream_bytes, c.prior.stream_bytes, job.slice_len);
    check(got.cycles != 0, $sformatf("%s: a job that ran reports 0 cycles", where));

    most = res.record_bytes;
    if (c.open_sub_blocks != 0) most += BeatBytes * (1 + SbBeats * c.open_sub_blocks);
    if (most > job.record_len) most = job.record_len;
    tb_top.u_env.check_failed_records(where, job, res.records, most);
  endfunction

  task automatic finish();
    tb_top.u_env.finish_all();
    foreach (cases[i]) check_case(cases[i]);
    note($sformatf("checked: %0d failing jobs", cases.size()));
    cases.delete();
  endtask

  function automatic string outcome(walk_case c);
    slp_result res;
    res = c.job.model_result;
    return $sformatf(
        "slice %0d bytes, record capacity %0d, first block ends in byte %0d, model: %s at byte %0d (slice data bit %0d) in block %0d, first block %s, record bytes %0d",
        c.bytes.size(),
        c.job.record_len,
        c.first_end,
        err_name(
            res.err
        ),
        res.err_pos,
        res.err_bit,
        res.err_block,
        res.rsp[c.script.residual_item(0)].status.name(),
        res.record_bytes
    );
  endfunction

  // the slice and the requests, for reducing a failure to a case
  function automatic void show_slice(walk_case c);
    string text;
    text = "";
    foreach (c.bytes[i]) text = {text, $sformatf("%02h", c.bytes[i])};
    note($sformatf("%s: qp %0d init type %0d, slice %s", c.name, c.script.slice_qp,
                   c.script.init_type, text));
    foreach (c.script.items[i])
    note($sformatf("  request %0d: %s", i, tb_top.u_syn.req_image(c.script.items[i].req)));
  endfunction

  // The case: begin, a 32x32 block of 1,024 nonzero coefficients, a second block, a
  // regular bin and end_of_slice_segment_flag 1, cut one byte after the 32x32
  // block's last bit. Record capacity 2,592, memory latency 3, requests streamed.
  // Sixteen value sets, the second block 8x8, 4x4, 16x16 and 32x32 in turn.
  task automatic walk_done_cut();
    int unsigned sizes[4] = '{3, 2, 4, 5};
    slp_job script;
    slp_job alone;
    byte unsigned bytes[$];
    byte unsigned alone_bytes[$];
    int unsigned first_end;
    walk_case c;
    slp_result res;
    bit ok;

    require_decoder(ok);
    if (!ok) return;
    prompt_memory();
    syn_cfg = '{gap_pct: 0, gap_max: 0, rsp_ready_pct: 100};
    tb_top.u_env.start();
    for (int unsigned rep = 0; rep < CutRepeats; rep++) begin
      script = hevc_script(first_block(FirstDense32), next_hevc(sizes[rep % 4], CutUnderrun));
      tb_top.u_env.tag_script(script);
      slice_of(script, CutUnderrun, bytes, first_end);

      alone = script.copy();
      alone.items.delete();
      alone.add_begin();
      alone.add_residual(script.items[1].blk);
      alone.add_terminate(TermEndOfSlice, 1);
      tb_top.u_env.bytes_of(alone, alone_bytes);

      while (bytes.size() > first_end + 1) void'(bytes.pop_back());
      c = make_case($sformatf("cut after the 32x32 block (second block %0dx%0d)",
                              1 << sizes[rep % 4], 1 << sizes[rep % 4]), script, bytes, first_end,
                    CutCapacity);
      note($sformatf("%s: %s, the 32x32 block alone with its terminate %0d bytes", c.name,
                     outcome(c), alone_bytes.size()));
      res = c.job.model_result;
      check(
          res.err == ErrSliceUnderrun && res.err_pos == first_end + 1 && res.block_count == 2 &&
              res.record_bytes == 2064 && res.rsp[1].status == RspOk &&
              res.rsp[1].sb_count == 64 && res.rsp[2].status == RspAborted &&
              res.rsp[3].status == RspAborted && res.rsp[4].status == RspAborted &&
              c.open_sub_blocks == 0,
          $sformatf("test construction: %s: %s", c.name, outcome(c)));
      submit_case(c);
    end
    finish();
  endtask

  // One pass of the sweep under one memory timing. Each failing job is followed by a
  // clean one, and both complete before the next pair.
  task automatic sweep_pass(walk_case pass[$], bit slow);
    foreach (pass[i]) begin
      if (slow) slow_writes();
      else prompt_memory();
      submit_case(pass[i]);
      finish();
    end
  endtask

  // one job of the sweep, played once per memory timing
  class walk_shape;
    string name;
    slp_job script;
    byte unsigned bytes[$];
    int unsigned first_end;
    int unsigned capacity;
  endclass

  // Shapes of the case: the finished block's size and density, the next block's
  // size from 4x4 to 32x32, the cut a byte before, at or after the end of the
  // finished block, or a full slice whose next block carries an escape code past
  // the limit or a level out of range in its first sub-block. Jobs 5, 11, 17 and 23
  // are H.264. The same jobs run with prompt memory and with slow record writes.
  task automatic walk_done_sweep();
    walk_shape shapes[$];
    walk_shape shape;
    walk_case pass[$];
    walk_case c;
    slp_result res;
    first_e first;
    fault_e fault;
    int unsigned next_log2;
    int unsigned avc_index;
    int shift;
    string kind;
    string timing;
    bit ok;

    require_decoder(ok);
    if (!ok) return;
    syn_cfg = '{gap_pct: 0, gap_max: 0, rsp_ready_pct: 100};
    prompt_memory();
    tb_top.u_env.start();

    for (int unsigned j = 0; j < SweepJobs; j++) begin
      shape = new();
      if (j % 8 == 3) fault = LongEscape;
      else if (j % 8 == 7) fault = LevelOverRange;
      else fault = CutUnderrun;
      shift = int'(j % 3) - 1;
      if (j % 6 == 5) begin
        // H.264: 4x4 cut after, DC cut at the end, 4x4 with a long escape, DC with a
        // level out of range
        avc_index = j / 6;
        if (avc_index == 2) fault = LongEscape;
        else if (avc_index == 3) fault = LevelOverRange;
        else fault = CutUnderrun;
        shift = (avc_index == 0) ? 1 : 0;
        shape.script = avc_script(avc_index % 2 == 1, fault);
        if (avc_index % 2 == 1) kind = "H.264 DC then AC";
        else kind = "H.264 4x4 then 4x4";
      end else begin
        first = first_e'(j % FirstKinds);
        next_log2 = 2 + (j / 2) % 4;
        shape.script = hevc_script(first_block(first), next_hevc(next_log2, fault));
        kind = $sformatf("H.265 %s then %0dx%0d", first.name(), 1 << next_log2, 1 << next_log2);
      end
      tb_top.u_env.tag_script(shape.script);
      slice_of(shape.script, fault, shape.bytes, shape.first_end);
      if (fault == CutUnderrun) begin
        while (shape.bytes.size() > int'(shape.first_end) + shift) void'(shape.bytes.pop_back());
        kind = {kind, $sformatf(", cut %0d", shift)};
      end else if (fault == LongEscape) begin
        kind = {kind, ", long escape"};
      end else begin
        kind = {kind, ", level out of range"};
      end
      shape.capacity = records_of(shape.script) + BeatBytes * gen().range(0, 3);
      shape.name = $sformatf("sweep %0d (%s)", j, kind);
      shapes.push_back(shape);
    end

    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      if (pass_index == 0) timing = "prompt";
      else timing = "slow writes";
      pass.delete();
      foreach (shapes[j]) begin
        c = make_case($sformatf("%s, %s", shapes[j].name, timing),
                      shapes[j].script, shapes[j].bytes, shapes[j].first_end, shapes[j].capacity);
        res = c.job.model_result;
        if (pass_index == 0) note($sformatf("%s: %s", c.name, outcome(c)));
        if (pass_index == 0 && $test$plusargs("SHOW_SLICE")) show_slice(c);
        if (res.err_block == 1 && res.rsp[c.script.residual_item(0)].status == RspOk)
          seen_kind({err_name(res.err), " after a finished block"});
        else if (res.err_block == 0) seen_kind({err_name(res.err), " in the first block"});
        else seen_kind({err_name(res.err), " elsewhere"});
        pass.push_back(c);
      end
      sweep_pass(pass, pass_index == 1);
      note($sformatf("%s pass done, %0d errors", timing, errors));
    end

    foreach (kinds_seen[k]) note($sformatf("cover: %0d jobs with %s", kinds_seen[k], k));
    check(kinds_seen.exists("ErrSliceUnderrun(05) after a finished block") &&
              kinds_seen["ErrSliceUnderrun(05) after a finished block"] >= 20,
          "test construction: fewer than 20 underruns after a finished block");
    check(kinds_seen.exists("ErrEgkPrefix(02) after a finished block") &&
              kinds_seen["ErrEgkPrefix(02) after a finished block"] >= 6,
          "test construction: fewer than 6 prefix errors after a finished block");
    check(kinds_seen.exists("ErrLevelRange(04) after a finished block") &&
              kinds_seen["ErrLevelRange(04) after a finished block"] >= 6,
          "test construction: fewer than 6 level range errors after a finished block");
    check(kinds_seen.exists("ErrSliceUnderrun(05) in the first block"),
          "test construction: no cut inside the first block");
  endtask

endmodule
