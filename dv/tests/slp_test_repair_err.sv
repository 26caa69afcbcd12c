module slp_test_repair_err;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  // H.264 mb_type of I slices, first context
  localparam int unsigned AvcMbTypeI = 3;

  // magnitudes whose escape code is longer than the standards allow
  localparam int unsigned EscapeMin = 70_000;
  localparam int unsigned EscapeMax = 170_000;

  // too long prefixes per standard: hits per bit offset, slices with emulation
  // prevention ahead of the failing byte, and the most jobs drawn
  localparam int unsigned OffsetHits = 3;
  localparam int unsigned EscapedHits = 8;
  localparam int unsigned PrefixJobsMax = 240;

  localparam logic [31:0] PerBlockLarge = 32'h0010_0000;
  localparam logic [31:0] PerBlockMax = 32'hFFFF_FFFF;

  // distance kept between a budget and the least cycles that the block needs, far
  // above the latency of the watchdog check and of the abort
  localparam int unsigned WdogMargin = 64;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "errpos_init": errpos_init();
      "errpos_steps": errpos_steps();
      "wdog_block_budget": wdog_block_budget();
      "wdog_block_random": wdog_block_random();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  task automatic submit(slp_tb_job job);
    tb_top.u_env.submit(job);
  endtask

  task automatic clean();
    submit(tb_top.u_env.make_job(gen().random_job()));
  endtask

  // the job's requests, each held until the response before it when lockstep is set
  task automatic play(slp_tb_job job, bit lockstep, slp_rsp_check_e mode);
    slp_syn_item_t item;
    foreach (job.script.items[i]) begin
      item.req = job.script.items[i].req;
      item.rsp = job.model_result.rsp[i];
      item.job_tag = job.tag();
      item.index = i;
      item.mode = mode;
      tb_top.u_syn.push(item);
      if (lockstep) do @(negedge tb_top.clk_i); while (!tb_top.u_syn.idle());
    end
  endtask

  task automatic submit_play(slp_tb_job job, bit lockstep, slp_rsp_check_e mode);
    job.play = 0;
    submit(job);
    play(job, lockstep, mode);
  endtask

  slp_tb_job failing_jobs[$];

  // H.265 level range errors, whose position is checked as a bound
  slp_tb_job bounded_jobs[$];

  // a decoder job on given bytes, failing as the model decodes them, with its error
  // position and block count checked
  function automatic slp_tb_job errpos_job(slp_job script, byte unsigned bytes[$]);
    slp_tb_job job;
    script.tag = 0;
    tb_top.u_env.tag_script(script);
    job = tb_top.u_env.dec_job_bytes(script, bytes);
    job.check_mode = JobCode;
    job.expect_code = job.model_result.err;

    // The walk checks an H.265 level's range once its sub-block is complete, and the
    // model as soon as the level is, so the engine's position may lie further on.
    if (script.standard == StdHevc && job.model_result.err == ErrLevelRange)
      bounded_jobs.push_back(job);
    else job.check_err_pos = 1;
    check(job.model_result.err != ErrNone && !job.model_result.not_run, $sformatf(
          "test construction: the model decodes job %0d without an error", script.tag));
    failing_jobs.push_back(job);
    return job;
  endfunction

  // the failing step of every job whose position differs, for the log
  function automatic void show_positions();
    slp_result res;
    foreach (failing_jobs[i]) begin
      res = failing_jobs[i].model_result;
      if (!failing_jobs[i].done || failing_jobs[i].got.err_pos == res.err_pos) continue;
      note($sformatf(
           "job %0d (%s): %s at slice data bit %0d (bit %0d of its byte from the top), %0d of %0d bytes stored ahead of that byte, position %0d, expected %0d",
           failing_jobs[i].tag(),
           failing_jobs[i].script.standard.name(),
           err_name(
               res.err
           ),
           res.err_bit - 1,
           (res.err_bit - 1) % 8,
           res.err_pos - 1,
           failing_jobs[i].slice_len,
           failing_jobs[i].got.err_pos,
           res.err_pos
           ));
    end
  endfunction

  // A failure of the decoder's initialization is found by the first bin, so the begin
  // starts the job and every later request is aborted.
  task automatic submit_init_failure(slp_tb_job job);
    slp_syn_item_t item;
    job.play = 0;
    submit(job);
    foreach (job.script.items[i]) begin
      item.req = job.script.items[i].req;
      item.rsp = '0;
      item.rsp.op = item.req.op;
      item.rsp.status = RspOk;
      item.job_tag = job.tag();
      item.index = i;
      item.mode = (i == 0) ? RspExact : RspMustAbort;
      tb_top.u_syn.push(item);
    end
  endtask

  function automatic slp_job first_bin_script(slp_std_e standard, int unsigned zero_prefix);
    slp_job script;
    script = new(standard, 0, gen().range(0, QpMax));
    script.zero_prefix = zero_prefix;
    script.add_begin();
    script.add_regular((standard == StdHevc) ? HevcSplitCu : AvcMbTypeI, gen().chance(50));
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // slices too short for the nine bits of the initialization, and initial offsets of
  // 510 and 511, with emulation-prevention bytes ahead of the data
  task automatic errpos_init();
    byte unsigned bytes[$];
    slp_job script;
    slp_tb_job job;
    slp_std_e standard;
    int unsigned zero_prefix;
    int unsigned kind;
    int unsigned expected;

    tb_top.u_env.start();

    // a one-byte slice (0x40) with eight of the nine bits
    script = new(StdHevc, 0, 30);
    script.add_begin();
    script.add_regular(HevcSplitCu, 0);
    script.add_terminate(TermEndOfSlice, 1);
    bytes = '{8'h40};
    job   = errpos_job(script, bytes);
    check(job.model_result.err == ErrSliceUnderrun && job.model_result.err_pos == 1, $sformatf(
          "test construction: the model gives %s at byte %0d for the slice 40",
          err_name(
              job.model_result.err
          ),
          job.model_result.err_pos
          ));
    submit_init_failure(job);
    clean();

    for (int rep = 0; rep < 24; rep++) begin
      standard = (rep % 2) ? StdAvc : StdHevc;
      kind = rep / 6;
      // an emulation-prevention byte can precede the first data byte only after two
      // zero bytes of the NAL unit
      zero_prefix = (kind % 2) ? 2 : (rep / 2) % 3;
      bytes.delete();
      if (kind % 2) bytes.push_back(8'h03);
      if (kind < 2) begin
        // not a lone 0x03, which would be an emulation-prevention byte after the prefix
        bytes.push_back(8'(gen().below(256)));
        if (bytes[$] == 8'h03) bytes[$] = 8'h04;
      end else begin
        bytes.push_back(8'hFF);
        repeat (gen().range(1, 6)) bytes.push_back(8'(gen().below(256)));
      end
      script = first_bin_script(standard, zero_prefix);
      job = errpos_job(script, bytes);
      expected = (kind < 2) ? 1 + kind % 2 : 2 + kind % 2;
      check(
          job.model_result.err == ((kind < 2) ? ErrSliceUnderrun : ErrArithRange) &&
                job.model_result.err_pos == expected,
          $sformatf(
          "test construction: case %0d, the model gives %s at byte %0d, expected byte %0d",
          rep,
          err_name(
              job.model_result.err
          ),
          job.model_result.err_pos,
          expected
          ));
      submit_init_failure(job);
      if (rep % 4 == 3) clean();
    end
    tb_top.u_env.finish_all();
    show_positions();
  endtask

  // Bins ahead of the first block that move its bits through every offset of a byte.
  // A run of zero bypass bins at the start of the slice codes zero bytes, so the
  // stored slice carries emulation-prevention bytes.
  function automatic void lead_in(slp_job script);
    int unsigned count;
    if (gen().chance(40)) repeat (gen().range(1, 4)) script.add_bypass(16, 0);
    gen().syntax_bins(script, (script.standard == StdHevc) ? HevcSaoMerge : 0,
                      (script.standard == StdHevc) ? HevcTransformSkip + 1 : 84);
    if (gen().chance(70)) begin
      count = gen().range(1, 16);
      script.add_bypass(count, gen().below(1 << count));
    end
  endfunction

  // A script whose first block holds a level of the given magnitude at a random
  // position. With calm set, the H.265 levels coded before it in its sub-block stay
  // at 3 or below, so cRiceParam is 0 when its remaining level is read.
  function automatic slp_job level_script(slp_std_e standard, int unsigned magnitude, bit calm);
    slp_job script;
    slp_block blk;
    slp_unit_t unit;
    int unsigned log2_size;
    int unsigned scan_idx;
    int unsigned x;
    int unsigned y;
    int unsigned sb;
    int unsigned blk_idx;
    int unsigned slot;
    int level;

    level = gen().chance(50) ? -int'(magnitude) : int'(magnitude);
    script = new(standard, gen().range(0, (standard == StdHevc) ? 2 : 3), gen().range(0, QpMax));
    script.zero_prefix = gen().range(0, 2);
    script.add_begin();
    if (standard == StdHevc) begin
      lead_in(script);
      log2_size = gen().range(2, 5);
      scan_idx = (log2_size <= 3) ? gen().below(3) : 0;
      blk = gen().hevc_block(log2_size, 0, scan_idx, 0, 0, gen().range(16, 40));
      x = gen().below(blk.side());
      y = gen().below(blk.side());
      if (calm) begin
        sb = (y / 4) * (blk.side() / 4) + x / 4;
        foreach (blk.coef[i])
        if (((i / blk.side()) / 4) * (blk.side() / 4) + (i % blk.side()) / 4 == sb &&
            (blk.coef[i] > 3 || blk.coef[i] < -3))
          blk.coef[i] = (blk.coef[i] < 0) ? -3 : 3;
      end
      blk.set(x, y, level);
      script.add_regular(HevcCbfLuma, 1);
      script.add_residual(blk);
    end else begin
      script.field_pic = gen().chance(30);
      lead_in(script);
      blk_idx = gen().below(16);
      unit = '0;
      unit.mb_x = 9'(gen().below(8));
      unit.intra = 1;
      unit.cbp = 6'(1 << (blk_idx / 4));
      script.add_unit(unit);
      if (gen().chance(50)) gen().syntax_bins(script, 0, 84);
      blk = gen().avc_block(2, blk_idx, 0, 0, script.field_pic);
      slot = avc_slot(2, script.field_pic, gen().below(16));
      blk.coef[slot] = level;
      script.add_residual(blk);
      for (int unsigned b = (blk_idx / 4) * 4; b < (blk_idx / 4) * 4 + 4; b++)
      if (b != blk_idx) script.add_residual(gen().avc_block(2, b, 0, b, script.field_pic));
    end
    script.add_terminate(TermMustEnd, 1);
    return script;
  endfunction

  // A 4x4 block whose last scan position holds the given magnitude, so its remaining
  // level is read first with cRiceParam 0, and every other position holds a level
  // that needs a remaining level too.
  function automatic slp_block crowded_block(int unsigned magnitude);
    slp_block blk;
    int unsigned scan[$];
    blk = slp_block::hevc(2);
    hevc_scan(2, 0, scan);
    foreach (scan[p])
    blk.coef[scan[p]] = (gen().chance(50) ? -1 : 1) *
        int'((p == 15) ? magnitude : gen().range(4, 40));
    return blk;
  endfunction

  // a failing decoder job whose responses match the model's until the job is aborted
  task automatic submit_failing(slp_job script, byte unsigned bytes[$], output slp_tb_job job);
    job = errpos_job(script, bytes);
    submit_play(job, 0, RspPrefix);
  endtask

  // rbsp bit of the failing step, and emulation-prevention bytes ahead of its byte
  function automatic int unsigned fail_offset(slp_tb_job job);
    return (job.model_result.err_bit - 1) % 8;
  endfunction

  function automatic int unsigned escapes_before(slp_tb_job job);
    return (job.model_result.err_pos - 1) - (job.model_result.err_bit - 1) / 8;
  endfunction

  // a random job with a run of zero bypass bins after its begin
  function automatic slp_job escaped_job();
    slp_job script;
    slp_syn_req_t req;
    slp_item item;
    script = gen().random_job();
    repeat (gen().range(
        1, 3
    )) begin
      req = script.blank(SynBypass);
      req.count = 5'd16;
      item = new(req);
      script.items.insert(1, item);
    end
    return script;
  endfunction

  // Levels with escape codes longer than the standards allow, then the other errors
  // that the model finds in slice data. Every error position is the model's.
  task automatic errpos_steps();
    byte unsigned bytes[$];
    byte unsigned clean_bytes[$];
    slp_job script;
    slp_job cut;
    slp_tb_job job;
    slp_std_e standard;
    int unsigned offset_hits[2][8];
    int unsigned escaped[2];
    int unsigned drawn[2];
    int unsigned levels[2];
    int unsigned count;
    int unsigned magnitude;
    int unsigned stop;
    int last_eos;
    bit covered;
    int magnitudes[2][$];

    tb_top.u_env.start();
    tb_top.u_env.gen.must_end_percent = 100;
    foreach (offset_hits[s, b]) offset_hits[s][b] = 0;
    escaped = '{0, 0};
    drawn   = '{0, 0};
    levels  = '{0, 0};

    // prefixes of 18 or 15 ones, until each standard has met every bit offset
    for (int unsigned s = 0; s < 2; s++) begin
      standard = s ? StdAvc : StdHevc;
      forever begin
        covered = escaped[s] >= EscapedHits;
        foreach (offset_hits[s][b]) if (offset_hits[s][b] < OffsetHits) covered = 0;
        if (covered || drawn[s] >= PrefixJobsMax) break;
        drawn[s]++;
        magnitude = gen().range(EscapeMin, EscapeMax);
        script = level_script(standard, magnitude, gen().chance(80));
        raw_encode(script, bytes);
        job = errpos_job(script, bytes);
        submit_play(job, 0, RspPrefix);
        if (job.model_result.err == ErrEgkPrefix) begin
          offset_hits[s][fail_offset(job)]++;
          if (escapes_before(job) != 0) escaped[s]++;
        end else begin
          check(job.model_result.err == ErrLevelRange, $sformatf(
                "test construction: the model decodes a level of %0d to %s",
                magnitude,
                err_name(
                    job.model_result.err
                )
                ));
          levels[s]++;
        end
        if (drawn[s] % 6 == 0) clean();
        if (tb_top.u_env.submitted - tb_top.u_env.completed > 12) tb_top.u_env.finish_all();
      end
      note($sformatf(
           "%s: %0d jobs, %0d with a prefix past the limit, bit offsets %0d %0d %0d %0d %0d %0d %0d %0d, %0d behind emulation-prevention bytes",
           standard.name(),
           drawn[s],
           drawn[s] - levels[s],
           offset_hits[s][0],
           offset_hits[s][1],
           offset_hits[s][2],
           offset_hits[s][3],
           offset_hits[s][4],
           offset_hits[s][5],
           offset_hits[s][6],
           offset_hits[s][7],
           escaped[s]
           ));
      foreach (offset_hits[s][b])
      check(offset_hits[s][b] >= OffsetHits, $sformatf(
            "test construction: %s, the failing prefix bit at offset %0d in %0d jobs only",
            standard.name(),
            b,
            offset_hits[s][b]
            ));
      check(escaped[s] >= EscapedHits, $sformatf(
            "test construction: %s, %0d slices with emulation prevention ahead of the failing bit",
            standard.name(),
            escaped[s]
            ));
    end
    tb_top.u_env.finish_all();

    // levels out of range with legal prefixes, and with the largest Rice parameters
    magnitudes[0] = '{32768, 32769, 32770, 40000, 100000, 170000};
    magnitudes[1] = '{32768, 32769, 32770, 32775, 32781};
    for (int unsigned s = 0; s < 2; s++) begin
      standard = s ? StdAvc : StdHevc;
      count = 0;
      for (int rep = 0; rep < 60 && count < 12; rep++) begin
        script = level_script(standard, magnitudes[s][rep%magnitudes[s].size()], rep % 3 == 0);
        raw_encode(script, bytes);
        if (tb_top.u_env.scratch.decode(script, bytes).err != ErrLevelRange) continue;
        submit_failing(script, bytes, job);
        count++;
        if (count % 4 == 0) clean();
      end
      check(count == 12, $sformatf(
            "test construction: %s, %0d slices with a level out of range", standard.name(), count));
    end

    // H.265: the level is the first of its sub-block, and the levels after it need
    // remaining levels of their own
    for (int rep = 0; rep < 6; rep++) begin
      script = new(StdHevc, gen().range(0, 2), gen().range(0, QpMax));
      script.zero_prefix = gen().range(0, 2);
      script.add_begin();
      lead_in(script);
      script.add_regular(HevcCbfLuma, 1);
      script.add_residual(crowded_block(gen().range(32769, 32772)));
      script.add_terminate(TermMustEnd, 1);
      raw_encode(script, bytes);
      submit_failing(script, bytes, job);
      check(job.model_result.err == ErrLevelRange, $sformatf(
            "test construction: a crowded sub-block decodes to %s", err_name(job.model_result.err)
            ));
    end
    tb_top.u_env.finish_all();

    // slice data cut short, some of it behind emulation-prevention bytes
    count = 0;
    for (int rep = 0; rep < 80 && count < 12; rep++) begin
      script = (rep % 2) ? escaped_job() : gen().random_job();
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, bytes);
      repeat (gen().range(1, 3)) if (bytes.size() > 2) void'(bytes.pop_back());
      if (tb_top.u_env.scratch.decode(script, bytes).err != ErrSliceUnderrun) continue;
      submit_failing(script, bytes, job);
      count++;
      if (count % 4 == 0) clean();
    end
    check(count == 12, $sformatf("test construction: %0d slices cut short", count));
    tb_top.u_env.finish_all();

    // bytes after the stop bit
    count = 0;
    for (int rep = 0; rep < 80 && count < 12; rep++) begin
      script = (rep % 2) ? escaped_job() : gen().random_job();
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, clean_bytes);
      bytes = clean_bytes;
      case (count % 4)
        // a stray byte
        0: bytes.push_back(8'(gen().range(1, 255)));
        // an alignment bit set, or the stop bit cleared
        1: begin
          stop = 0;
          while (stop < 7 && !bytes[bytes.size()-1][stop]) stop++;
          bytes[bytes.size()-1] ^= 8'(1 << gen().below(stop + 1));
        end
        // a nonzero byte behind cabac_zero_words
        default: begin
          repeat (gen().range(
              1, 3
          )) begin
            bytes.push_back(8'h00);
            bytes.push_back(8'h00);
            bytes.push_back(8'h03);
          end
          if (count % 4 == 3) bytes.push_back(8'h00);
          bytes.push_back(8'(gen().range(1, 255)));
        end
      endcase
      if (tb_top.u_env.scratch.decode(script, bytes).err != ErrTrailing) continue;
      submit_failing(script, bytes, job);
      count++;
      if (count % 4 == 0) clean();
    end
    check(count == 12, $sformatf("test construction: %0d slices with trailing data", count));
    tb_top.u_env.finish_all();

    // a terminate that must end the job decoded as 0
    count = 0;
    for (int rep = 0; rep < 80 && count < 8; rep++) begin
      script   = (rep % 2) ? escaped_job() : gen().random_job();
      last_eos = -1;
      foreach (script.items[i])
      if (script.items[i].req.op == SynTerminate && script.items[i].req.term == TermEndOfSlice &&
            script.items[i].req.value[0] == 0)
        last_eos = i;
      if (last_eos < 0) continue;
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, bytes);
      cut = script.copy();
      while (cut.items.size() > last_eos + 1) void'(cut.items.pop_back());
      cut.items[last_eos].req.term = TermMustEnd;
      submit_failing(cut, bytes, job);
      check(job.model_result.err == ErrTermValue, $sformatf(
            "test construction: the cut script decodes to %s", err_name(job.model_result.err)));
      count++;
      if (count % 4 == 0) clean();
    end
    check(count == 8, $sformatf(
          "test construction: %0d scripts with an end_of_slice bin of 0", count));
    tb_top.u_env.finish_all();
    check_bounded();
    show_positions();
  endtask

  // an H.265 level range position covers the failing level's bits and stays in the slice
  function automatic void check_bounded();
    foreach (bounded_jobs[i]) begin
      check(bounded_jobs[i].done, $sformatf("job %0d did not complete", bounded_jobs[i].tag()));
      if (!bounded_jobs[i].done) continue;
      check(bounded_jobs[i].got.err_pos >= bounded_jobs[i].model_result.err_pos &&
                bounded_jobs[i].got.err_pos <= bounded_jobs[i].slice_len &&
                bounded_jobs[i].got.blocks == bounded_jobs[i].model_result.block_count,
            $sformatf(
            "job %0d: level range error at byte %0d in block count %0d, expected byte %0d to %0d, count %0d",
            bounded_jobs[i].tag(),
            bounded_jobs[i].got.err_pos,
            bounded_jobs[i].got.blocks,
            bounded_jobs[i].model_result.err_pos,
            bounded_jobs[i].slice_len,
            bounded_jobs[i].model_result.block_count
            ));
    end
    note($sformatf("%0d H.265 level range positions checked as a bound", bounded_jobs.size()));
  endfunction

  task automatic wdog_registers(logic [31:0] base, logic [31:0] per_byte, logic [31:0] per_block);
    tb_top.u_env.reg_write(RegWdogBase, base);
    tb_top.u_env.reg_write(RegWdogPerByte, per_byte);
    tb_top.u_env.reg_write(RegWdogPerBlock, per_block);
  endtask

  // blocks with every coefficient nonzero
  function automatic slp_block dense_hevc(int unsigned log2_size, int unsigned max_level,
                                          int unsigned blk_tag = 0);
    slp_block blk;
    blk = slp_block::hevc(log2_size, 0, (log2_size <= 3) ? gen().below(3) : 0, 0, blk_tag);
    foreach (blk.coef[i])
    blk.coef[i] = (gen().chance(50) ? -1 : 1) * int'(gen().range(1, max_level));
    return blk;
  endfunction

  function automatic slp_block dense_avc(int unsigned blk_idx);
    slp_block blk;
    blk = slp_block::avc(2, blk_idx, 0, blk_idx);
    foreach (blk.coef[i]) blk.coef[i] = (gen().chance(50) ? -1 : 1) * int'(gen().range(1, 20));
    return blk;
  endfunction

  // begin, regular bins, one block, an end_of_slice_segment_flag of 1
  function automatic slp_job block_job(slp_std_e standard, int unsigned leading, slp_block blk);
    slp_job script;
    slp_unit_t unit;
    script = new(standard, 0, gen().range(20, 40));
    script.add_begin();
    if (standard == StdAvc) begin
      unit = '0;
      unit.intra = 1;
      unit.cbp = 6'(1 << (blk.blk_idx / 4));
      script.add_unit(unit);
    end
    repeat (leading) script.add_regular((standard == StdHevc) ? HevcCbfLuma : AvcMbTypeI, 1);
    script.add_residual(blk);
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  task automatic lockstep_clean(slp_job script);
    slp_tb_job job;
    job = tb_top.u_env.make_job(script);
    check(job.model_result.ok(), $sformatf(
          "test construction: the model codes job %0d to %s",
          job.tag(),
          err_name(
              job.model_result.err
          )
          ));
    submit_play(job, 1, RspExact);
  endtask

  // Least cycles in which the engine can walk the job's bins beyond the given regular
  // bins: two regular or four bypass bins per cycle.
  function automatic int unsigned least_cycles(slp_result res, int unsigned other_regular,
                                               int unsigned other_bypass);
    int unsigned regular;
    int unsigned bypass;
    regular = res.regular_bins - other_regular;
    bypass  = res.bypass_bins - other_bypass;
    return (regular / 2 > bypass / 4) ? regular / 2 : bypass / 4;
  endfunction

  // A lockstep job that the watchdog must end. Counting starts with the first residual
  // request, and a block's cycles cannot exceed the cycles from its acceptance to its
  // response, so the block that is aborted must have used up the budget of the
  // requests so far. The last block needs more cycles than the whole budget.
  task automatic expect_watchdog(slp_job script, logic [31:0] base, logic [31:0] per_block,
                                 int unsigned other_regular, int unsigned other_bypass = 0);
    slp_tb_job job;
    longint unsigned key;
    longint unsigned walked;
    longint unsigned budget;
    int unsigned blocks;
    int unsigned least;
    int aborted;

    job = tb_top.u_env.make_job(script);
    blocks = script.block_count();
    least = least_cycles(job.model_result, other_regular, other_bypass);
    budget = longint'(base) + longint'(per_block) * blocks;
    check(job.model_result.ok() && least > budget + WdogMargin, $sformatf(
          "test construction: job %0d codes to %s, its last block needs %0d cycles, budget %0d",
          job.tag(),
          err_name(
              job.model_result.err
          ),
          least,
          budget
          ));
    job.check_mode  = JobCode;
    job.expect_code = ErrWatchdog;
    wdog_registers(base, 0, per_block);
    submit_play(job, 1, RspPrefix);
    tb_top.u_env.finish_all();

    // the aborted block and the cycles the blocks up to it can have been counted
    aborted = -1;
    blocks  = 0;
    walked  = 0;
    foreach (job.script.items[i]) begin
      key = tb_top.u_syn.time_key(job.tag(), i);
      if (job.script.items[i].req.op == SynResidual) begin
        blocks++;
        walked += tb_top.u_syn.answer_at[key] - tb_top.u_syn.accept_at[key] + 1;
      end
      if (tb_top.u_syn.answer_status[key] == RspAborted) begin
        aborted = i;
        break;
      end
    end
    budget = longint'(base) + longint'(per_block) * blocks;
    note($sformatf(
         "watchdog base %0d per block %0d: job %0d aborted at request %0d, block %0d, after %0d block cycles, budget %0d",
         base,
         per_block,
         job.tag(),
         aborted,
         blocks,
         walked,
         budget
         ));
    if (aborted < 0 || job.script.items[aborted].req.op != SynResidual) begin
      fail($sformatf(
           "job %0d: the watchdog aborted request %0d, not a residual request", job.tag(), aborted
           ));
      return;
    end
    check(job.got.blocks == blocks, $sformatf(
          "job %0d: %0d blocks in the completion record, the watchdog fired in block %0d",
          job.tag(),
          job.got.blocks,
          blocks
          ));
    check(walked > budget, $sformatf(
          "job %0d: the watchdog fired after at most %0d counted cycles, budget %0d",
          job.tag(),
          walked,
          budget
          ));
  endtask

  // A block after a regular bin, and its neighbors, with WDOG_BASE and WDOG_PER_BYTE 0:
  // every block brings its own budget. Then budgets that a large block overruns.
  task automatic wdog_block_budget();
    logic [31:0] per_byte[2];
    slp_job script;
    slp_job head;
    slp_result probe;
    slp_tb_job job;
    int unsigned needed;

    tb_top.u_env.start();
    tb_top.u_syn.record_times = 1;
    wdog_registers(0, 0, PerBlockLarge);

    // begin, regular bin, 8x8 block with 64 coefficients, end_of_slice_segment_flag 1
    for (int rep = 0; rep < 4; rep++) lockstep_clean(block_job(StdHevc, 1, dense_hevc(3, 30)));
    lockstep_clean(block_job(StdHevc, 0, dense_hevc(3, 30)));
    lockstep_clean(block_job(StdHevc, 3, dense_hevc(3, 30)));
    lockstep_clean(block_job(StdHevc, 1, dense_hevc(5, 8)));
    lockstep_clean(block_job(StdAvc, 1, dense_avc(gen().below(16))));
    lockstep_clean(block_job(StdAvc, 0, dense_avc(gen().below(16))));
    tb_top.u_env.finish_all();

    // an encoder with no room: the block as its first request overflows
    if (Encoder) begin
      per_byte = '{0, WdogPerByteReset};
      foreach (per_byte[k]) begin
        wdog_registers(0, per_byte[k], PerBlockLarge);
        job = tb_top.u_env.make_job(block_job(StdHevc, 0, dense_hevc(3, 30)));
        needed = job.model_result.stream_bytes;
        job.slice_len = 0;
        job.model_result.err = ErrStreamOverflow;
        job.model_result.overflow = 1;
        job.model_result.bytes_needed = needed;
        job.model_result.stream_bytes = 0;
        // the capacity plus one, the first byte that did not fit
        job.model_result.err_pos = 1;
        submit_play(job, 1, RspExact);
        tb_top.u_env.finish_all();
      end
    end

    // the largest per-block budget
    wdog_registers(0, 0, PerBlockMax);
    lockstep_clean(block_job(StdHevc, 1, dense_hevc(3, 30)));
    lockstep_clean(block_job(StdHevc, 0, dense_hevc(4, 12)));
    lockstep_clean(block_job(StdAvc, 1, dense_avc(gen().below(16))));
    submit(tb_top.u_env.make_job(block_job(StdHevc, 1, dense_hevc(3, 30))));
    tb_top.u_env.finish_all();

    // budgets that one 32x32 block overruns
    expect_watchdog(block_job(StdHevc, 1, dense_hevc(5, 20)), 0, 16, 1);
    expect_watchdog(block_job(StdHevc, 0, dense_hevc(5, 20)), 0, 200, 0);
    expect_watchdog(block_job(StdHevc, 1, dense_hevc(5, 20)), 0, 360, 1);
    expect_watchdog(block_job(StdHevc, 1, dense_hevc(5, 20)), 300, 0, 1);
    expect_watchdog(block_job(StdHevc, 0, dense_hevc(5, 20)), 150, 150, 0);

    // small blocks ahead of the large one: each adds its budget
    script = new(StdHevc, 0, 30);
    script.add_begin();
    for (int unsigned b = 0; b < 3; b++) begin
      script.add_regular(HevcCbfLuma, 1);
      script.add_residual(gen().hevc_block(2, 0, gen().below(3), 0, 0, 30, b));
    end
    script.add_regular(HevcCbfLuma, 1);
    script.add_residual(dense_hevc(5, 20, 3));
    script.add_terminate(TermEndOfSlice, 1);
    head = script.copy();
    while (head.items.size() > 7) void'(head.items.pop_back());
    head.add_terminate(TermEndOfSlice, 1);
    head.tag = 0;
    tb_top.u_env.tag_script(head);
    probe = tb_top.u_env.scratch.encode(head);
    expect_watchdog(script, 0, 110, probe.regular_bins + 1, probe.bypass_bins);

    // a clean job once the budget is large again
    wdog_registers(0, 0, PerBlockLarge);
    lockstep_clean(block_job(StdHevc, 1, dense_hevc(3, 30)));
    tb_top.u_env.finish_all();
  endtask

  // shape 0 as drawn, 1 blocks first, 2 blocks back to back, 3 a regular bin and then
  // the blocks
  function automatic void reshape(slp_job script, int unsigned shape);
    slp_item kept[$];
    slp_syn_req_t req;
    slp_item item;
    bit ahead;

    if (shape == 0) return;
    ahead = 1;
    foreach (script.items[i]) begin
      req = script.items[i].req;
      if (req.op == SynResidual) ahead = 0;
      if ((req.op == SynRegular || req.op == SynBypass) && (ahead || shape == 2)) continue;
      if (shape == 2 && req.op == SynTerminate && req.value[0] == 0) continue;
      kept.push_back(script.items[i]);
      if (i == 0 && shape == 3) begin
        req = script.blank(SynRegular);
        req.ctx = CtxW'((script.standard == StdHevc) ? HevcSplitCu : AvcMbTypeI);
        req.value = 16'(gen().below(2));
        item = new(req);
        kept.push_back(item);
      end
    end
    script.items = kept;
  endfunction

  // random clean jobs of both standards with WDOG_BASE and WDOG_PER_BYTE 0 and a large
  // budget per block, lockstep and streamed
  task automatic wdog_block_random();
    logic [31:0] per_block[3];
    slp_job script;
    slp_tb_job job;

    tb_top.u_env.start();
    per_block = '{PerBlockLarge, PerBlockMax, 32'(gen().range(32'h0010_0000, 32'hFFFF_FFFE))};
    for (int unsigned g = 0; g < 3; g++) begin
      tb_top.u_env.finish_all();
      wdog_registers(0, 0, per_block[g]);
      for (int unsigned i = 0; i < 16; i++) begin
        script = (i % 2) ? gen().avc_job() : gen().hevc_job();
        reshape(script, (i / 2) % 4);
        job = tb_top.u_env.make_job(script);
        check(job.model_result.ok(), $sformatf(
              "test construction: the model codes job %0d to %s",
              job.tag(),
              err_name(
                  job.model_result.err
              )
              ));
        if ((i / 8 + g) % 2) submit_play(job, 1, RspExact);
        else submit(job);
      end
    end
    tb_top.u_env.finish_all();
  endtask

endmodule
