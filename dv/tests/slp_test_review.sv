module slp_test_review;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  // a 1920x1088 picture in macroblocks
  localparam int unsigned PicWidthMbs = 120;
  localparam int unsigned PicHeightMbs = 68;

  // mb_skip_flag of P slices with both neighbors skipped or unavailable (ctxIdxInc 0)
  localparam int unsigned AvcSkipCtx = 11;

  // first count past the 16-bit fields of completion word 6
  localparam int unsigned PastSaturation = 65540;

  // slices of each standard with a cleared stop bit
  localparam int unsigned PerStandard = 5;

  // cycles within which a job that failed before its begin must complete, far above
  // what a completion write takes at the bus model's latencies
  localparam longint unsigned NotRunBound = 20_000;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "wdog_skip_slice": wdog_skip_slice();
      "count_blocks": count_blocks();
      "count_terminates": count_terminates();
      "err_stop_bit": err_stop_bit();
      "axi_error_pairs": axi_error_pairs();
      "err_prefetch_unbegun": err_prefetch_unbegun();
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

  // the parser holds every request until the response to the one before has arrived
  task automatic play_lockstep(slp_tb_job job);
    slp_syn_item_t item;
    foreach (job.script.items[i]) begin
      item.req = job.script.items[i].req;
      item.rsp = job.model_result.rsp[i];
      item.job_tag = job.tag();
      item.index = i;
      item.mode = RspExact;
      tb_top.u_syn.push(item);
      do @(negedge tb_top.clk_i); while (!tb_top.u_syn.idle());
    end
  endtask

  // one skipped H.264 macroblock of a whole-picture slice
  function automatic slp_unit_t skip_unit(int unsigned addr);
    slp_unit_t unit;
    unit = '0;
    unit.mb_x = 9'(addr % PicWidthMbs);
    unit.left_avail = (addr % PicWidthMbs) != 0;
    unit.above_avail = addr >= PicWidthMbs;
    unit.skip = 1;
    return unit;
  endfunction

  // a P slice of the whole picture with every macroblock skipped
  function automatic slp_job skip_slice(bit units);
    slp_job script;
    int unsigned total;

    script = new(StdAvc, gen().range(1, 3), gen().range(20, 40));
    script.add_begin();
    total = PicWidthMbs * PicHeightMbs;
    for (int unsigned addr = 0; addr < total; addr++) begin
      script.add_regular(AvcSkipCtx, 1);
      if (units) script.add_unit(skip_unit(addr));
      script.add_terminate(TermEndOfSlice, addr + 1 == total);
    end
    return script;
  endfunction

  function automatic void report_budget(string name, slp_tb_job job);
    longint unsigned budget;
    budget = longint'(WdogBaseReset) + longint'(WdogPerByteReset) * job.slice_len;
    note($sformatf(
         "%s: job %0d, %0d cycles in its completion record, %0d requests, budget without blocks %0d",
         name,
         job.tag(),
         job.got.cycles,
         job.script.items.size(),
         budget
         ));
  endfunction

  // Every macroblock of a picture skipped: no residual block is walked, so the
  // watchdog at its reset budget must never fire, however slowly the parser runs.
  task automatic wdog_skip_slice();
    logic [ApbDataW-1:0] value;
    slp_tb_job eager;
    slp_tb_job bins_only;
    slp_tb_job lockstep;

    tb_top.u_env.start();
    tb_top.u_env.reg_read(RegWdogBase, value);
    check(value == WdogBaseReset, $sformatf("WDOG_BASE %0d, reset value %0d", value, WdogBaseReset
          ));
    tb_top.u_env.reg_read(RegWdogPerByte, value);
    check(value == WdogPerByteReset, $sformatf(
          "WDOG_PER_BYTE %0d, reset value %0d", value, WdogPerByteReset));
    tb_top.u_env.reg_read(RegWdogPerBlock, value);
    check(value == WdogPerBlockReset, $sformatf(
          "WDOG_PER_BLOCK %0d, reset value %0d", value, WdogPerBlockReset));

    // unit requests as a conforming parser sends them
    eager = tb_top.u_env.make_job(skip_slice(1));
    check(eager.model_result.ok() && eager.model_result.block_count == 0, $sformatf(
          "test construction: the model codes the skipped picture to %s with %0d blocks",
          err_name(
              eager.model_result.err
          ),
          eager.model_result.block_count
          ));
    submit(eager);
    tb_top.u_env.finish_all();
    report_budget("eager parser", eager);

    // mb_skip_flag and end_of_slice_flag bins alone
    bins_only = tb_top.u_env.make_job(skip_slice(0));
    submit(bins_only);
    tb_top.u_env.finish_all();
    report_budget("bins only", bins_only);

    lockstep = tb_top.u_env.make_job(skip_slice(1));
    lockstep.play = 0;
    submit(lockstep);
    play_lockstep(lockstep);
    tb_top.u_env.finish_all(8_000_000);
    report_budget("lockstep parser", lockstep);

    clean();
    tb_top.u_env.finish_all();
  endtask

  // The block count of a failed job, which the scoreboard checks only for exact jobs,
  // and the decoder's error position. The encoder's position is informative only.
  function automatic void check_failed_blocks(slp_tb_job job);
    slp_cmpl_t exp;
    string where;

    where = $sformatf("job %0d", job.tag());
    if (!job.done) begin
      fail($sformatf("%s did not complete", where));
      return;
    end
    exp = job.model_result.cmpl(job.tag());
    check(job.got.blocks == exp.blocks, $sformatf(
          "%s: blocks %0d in the completion record after %0d residual requests, expected %0d",
          where,
          job.got.blocks,
          job.model_result.block_count,
          exp.blocks
          ));
    if (!Encoder)
      check(job.got.err_pos == exp.err_pos, $sformatf(
            "%s: error position %0d, expected %0d", where, job.got.err_pos, exp.err_pos));
  endfunction

  // H.264 inter macroblocks with cbp 0x2F: 16 luma 4x4, 2 chroma DC and 8 chroma AC
  // blocks, each a single coded_block_flag of 0. A level of 32768 in the first luma
  // block of macroblock error_mb makes that block fail.
  function automatic slp_job empty_blocks_slice(int unsigned mbs, int error_mb = -1);
    slp_job script;
    slp_unit_t unit;
    slp_block blk;
    int unsigned tag;

    script = new(StdAvc, gen().range(1, 3), gen().range(20, 40));
    script.add_begin();
    tag = 0;
    for (int unsigned mb = 0; mb < mbs; mb++) begin
      if (mb != 0) script.add_terminate(TermEndOfSlice, 0);
      unit = '0;
      unit.mb_x = 9'(mb % PicWidthMbs);
      unit.left_avail = (mb % PicWidthMbs) != 0;
      unit.above_avail = mb >= PicWidthMbs;
      unit.cbp = 6'h2F;
      script.add_regular(AvcSkipCtx + 32'(unit.left_avail) + 32'(unit.above_avail), 0);
      script.add_unit(unit);
      for (int unsigned b = 0; b < 16; b++) begin
        blk = slp_block::avc(2, b, 0, tag++ % 65536);
        if (int'(mb) == error_mb && b == 0) blk.coef[avc_scan(0, 0)] = 32768;
        script.add_residual(blk);
      end
      for (int unsigned c = 1; c <= 2; c++) script.add_residual(slp_block::avc(3, 0, c, tag++ % 65536));
      for (int unsigned c = 1; c <= 2; c++)
      for (int unsigned b = 0; b < 4; b++) script.add_residual(slp_block::avc(4, b, c, tag++ % 65536));
    end
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // beat index of the header of block n in a record stream
  function automatic int header_beat(slp_beat_t beats[$], int unsigned n);
    slp_rec_hdr_t hdr;
    int unsigned at;
    at = 0;
    for (int unsigned i = 0; i < beats.size();) begin
      if (at == n) return i;
      hdr = slp_rec_hdr_t'(beats[i]);
      i += 1 + SbBeats * hdr.sb_count;
      at++;
    end
    return -1;
  endfunction

  // More than 65,535 residual blocks in one job, clean and with an error in a block
  // past the 65,536th: the block count of word 6 saturates instead of wrapping.
  task automatic count_blocks();
    int unsigned mbs;
    int unsigned error_mb;
    int beat;
    slp_job script;
    slp_tb_job whole;
    slp_tb_job failed;
    slp_rec_hdr_t hdr;
    slp_beat_t beats[$];
    byte unsigned bytes[$];
    longint unsigned start;

    tb_top.u_env.start();
    mbs = (PastSaturation + 25) / 26;
    start = cycle;
    whole = tb_top.u_env.make_job(empty_blocks_slice(mbs));
    check(whole.model_result.ok() && whole.model_result.block_count > 65536, $sformatf(
          "test construction: the model runs %0d blocks, %s",
          whole.model_result.block_count,
          err_name(
              whole.model_result.err
          )
          ));
    submit(whole);
    tb_top.u_env.finish_all(8_000_000);
    note($sformatf("job of %0d blocks: %0d cycles", whole.model_result.block_count, cycle - start));
    clean();

    // the first luma block of the macroblock after the 65,536th block fails
    error_mb = (65536 + 25) / 26;
    script = empty_blocks_slice(error_mb + 2, Encoder ? -1 : int'(error_mb));
    tb_top.u_env.tag_script(script);
    if (Encoder) begin
      script.records(beats);
      beat = header_beat(beats, 26 * error_mb);
      if (beat >= 0) begin
        hdr = slp_rec_hdr_t'(beats[beat]);
        hdr.blk_tag = hdr.blk_tag ^ 16'h5A5A;
        beats[beat] = slp_beat_t'(hdr);
      end
      failed = tb_top.u_env.enc_job_records(script, beats);
    end else begin
      raw_encode(script, bytes);
      failed = tb_top.u_env.dec_job_bytes(script, bytes);
    end
    check(failed.model_result.err == (Encoder ? ErrRecordField : ErrLevelRange) &&
          failed.model_result.block_count == 26 * error_mb + 1, $sformatf(
          "test construction: the model fails the job with %s in block count %0d",
          err_name(
              failed.model_result.err
          ),
          failed.model_result.block_count
          ));
    failed.check_mode  = JobCode;
    failed.expect_code = failed.model_result.err;
    submit(failed);
    clean();
    tb_top.u_env.finish_all(8_000_000);
    check_failed_blocks(failed);
  endtask

  // More than 65,535 terminate bins in one H.265 job: every CTU ends with an
  // end_of_slice_segment_flag of 0. The watchdog budget is raised so that only the
  // counts are judged here.
  task automatic count_terminates();
    slp_job script;
    slp_tb_job whole;
    longint unsigned start;

    tb_top.u_env.start();
    tb_top.u_env.reg_write(RegWdogBase, 32'd100_000_000);
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
    script.add_begin();
    for (int unsigned ctu = 0; ctu < PastSaturation; ctu++) begin
      script.add_regular(HevcSplitCu + ctu % 3, ctu % 7 == 0);
      if (ctu % 4096 == 0) begin
        script.add_regular(HevcCbfLuma, 1);
        script.add_residual(gen().hevc_block(2, 0, gen().below(3), 0, 0, 30, ctu / 4096));
      end
      script.add_terminate(TermEndOfSlice, ctu + 1 == PastSaturation);
    end
    start = cycle;
    whole = tb_top.u_env.make_job(script);
    check(whole.model_result.ok() && whole.model_result.term_bins > 65536, $sformatf(
          "test construction: the model runs %0d terminate bins, %s",
          whole.model_result.term_bins,
          err_name(
              whole.model_result.err
          )
          ));
    submit(whole);
    tb_top.u_env.finish_all(8_000_000);
    note($sformatf("job of %0d terminate bins: %0d cycles", whole.model_result.term_bins,
                   cycle - start));
    tb_top.u_env.reg_write(RegWdogBase, WdogBaseReset);
    clean();
    tb_top.u_env.finish_all();
  endtask

  // Slices of both standards with the rbsp_stop_one_bit cleared, each followed by a
  // clean job. The final terminate of 1 must fail the trailing check at the byte that
  // holds the stop bit and be answered RspAborted.
  task automatic err_stop_bit();
    slp_job script;
    slp_tb_job job;
    slp_tb_job played[$];
    byte unsigned bytes[$];
    byte unsigned rbsp[$];
    int unsigned index[$];
    int unsigned found[2];
    int unsigned stop_byte;
    int unsigned last;
    int unsigned expected[3];
    slp_std_e standard;

    if (Encoder) begin
      fail("err_stop_bit is a decoder test");
      return;
    end
    tb_top.u_env.start();
    found = '{0, 0};
    for (int tries = 0; tries < 200 && (found[0] < PerStandard || found[1] < PerStandard); tries++)
    begin
      standard = (tries % 2 == 0) ? StdAvc : StdHevc;
      if (found[standard] >= PerStandard) continue;
      script = (standard == StdAvc) ? gen().avc_job() : gen().hevc_job();
      last = script.items.size() - 1;
      script.items[last].req.term = (found[standard] % 2 == 0) ? TermMustEnd : TermEndOfSlice;
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, bytes);

      // clear the last 1 bit of the slice data
      ep_remove(bytes, script.zero_prefix, rbsp, index);
      stop_byte = rbsp.size() - 1;
      rbsp[stop_byte] = rbsp[stop_byte] & (rbsp[stop_byte] - 8'd1);
      ep_insert(rbsp, script.zero_prefix, bytes);

      // a stop bit that was also the last bin's bit can change that bin
      if (tb_top.u_env.scratch.decode(script, bytes).err != ErrTrailing) continue;
      job = tb_top.u_env.dec_job_bytes(script, bytes);
      job.check_err_pos = 1;
      submit(job);
      played.push_back(job);
      found[standard]++;

      job = tb_top.u_env.make_job(gen().random_job());
      submit(job);
      played.push_back(job);
    end
    check(found[0] == PerStandard && found[1] == PerStandard, $sformatf(
          "test construction: %0d H.264 and %0d H.265 slices end in ErrTrailing, %0d each wanted",
          found[0],
          found[1],
          PerStandard
          ));
    tb_top.u_env.finish_all();

    // every terminate over a cleared stop bit is answered RspAborted, never RspEnded
    expected = '{0, 0, 0};
    foreach (played[j]) foreach (played[j].model_result.rsp[i])
    expected[played[j].model_result.rsp[i].status]++;
    check(tb_top.u_syn.status_count[RspEnded] == expected[RspEnded] &&
          tb_top.u_syn.status_count[RspAborted] == expected[RspAborted], $sformatf(
          "responses: %0d ended and %0d aborted, expected %0d ended and %0d aborted",
          tb_top.u_syn.status_count[RspEnded],
          tb_top.u_syn.status_count[RspAborted],
          expected[RspEnded],
          expected[RspAborted]
          ));
  endtask

  // first cycle of an error response on each channel once the pair is released
  bit pair_watch = 0;
  bit r_error_seen;
  bit b_error_seen;
  longint unsigned r_error_at;
  longint unsigned b_error_at;

  always @(posedge tb_top.clk_i) begin
    if (pair_watch) begin
      if (tb_top.rvalid && tb_top.rresp != AxiRespOkay && !r_error_seen) begin
        r_error_seen = 1;
        r_error_at   = cycle;
      end
      if (tb_top.bvalid && tb_top.bresp != AxiRespOkay && !b_error_seen) begin
        b_error_seen = 1;
        b_error_at   = cycle;
      end
    end
  end

  function automatic bit read_hanging(logic [AxiIdW-1:0] id);
    for (int unsigned k = 0; k < tb_top.u_mem.rd_q[id].size(); k++)
    if (tb_top.u_mem.rd_q[id][k].hang) return 1;
    return 0;
  endfunction

  function automatic void release_reads(logic [AxiIdW-1:0] id);
    for (int unsigned k = 0; k < tb_top.u_mem.rd_q[id].size(); k++) tb_top.u_mem.rd_q[id][k].hang = 0;
  endfunction

  // a short H.265 job whose input fits one burst
  function automatic slp_job short_script();
    slp_job script;
    slp_block blk;
    script = new(StdHevc, gen().range(0, 2), gen().range(24, 36));
    script.add_begin();
    for (int unsigned b = 0; b < 2; b++) begin
      if (b != 0) script.add_terminate(TermEndOfSlice, 0);
      script.add_regular(HevcSplitCu, 0);
      script.add_regular(HevcCbfLuma, 1);
      blk = gen().hevc_block(2, 0, gen().below(3), 0, 0, 30, b);
      script.add_residual(blk);
    end
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // The writer's output gets error B responses, held until it has ended. The reader
  // runs behind it and waits for its input, whose first burst gets an error R
  // response, held as well. Both are then released in the same cycle or one cycle
  // apart, in either order. The writer fails with ErrAxiWrite after running to its
  // end, and the reader with ErrAxiRead.
  task automatic axi_error_pairs();
    int offsets[6] = '{0, 1, -1, 0, -1, 1};
    logic [AxiIdW-1:0] in_id;
    logic [AxiIdW-1:0] out_id;
    logic [1:0] resp;
    slp_tb_job writer;
    slp_tb_job reader;
    slp_cmpl_t exp;
    longint unsigned start;
    longint unsigned low;
    longint unsigned high;
    bit ready;
    int lead;
    int unsigned aligned;

    in_id  = Encoder ? IdRecordRd : IdSliceRd;
    out_id = Encoder ? IdSliceWr : IdRecordWr;
    tb_top.u_env.start();
    aligned = 0;
    foreach (offsets[round]) begin
      resp = (round % 2 == 0) ? AxiRespSlvErr : AxiRespDecErr;

      // writer: responses and contexts exact, because every bin precedes the error
      writer = tb_top.u_env.make_job(short_script());
      tb_top.u_env.place(writer);
      low  = Encoder ? writer.slice_addr : writer.record_addr;
      high = low + (Encoder ? writer.slice_len : writer.record_len) - 1;
      tb_top.u_mem.add_fault(low, high, 1, resp, -1);
      tb_top.u_mem.hold_b[out_id] = 1;
      submit(writer);
      writer.check_mode  = JobCode;
      writer.expect_code = ErrAxiWrite;

      reader = tb_top.u_env.make_job(short_script());
      reader.check_mode = JobCode;
      reader.expect_code = ErrAxiRead;
      tb_top.u_env.place(reader);
      low  = Encoder ? reader.record_addr : reader.slice_addr;
      high = low + (Encoder ? reader.record_len : reader.slice_len) - 1;
      tb_top.u_mem.add_fault(low, high, 0, resp ^ 2'b01, 1, 1);
      submit(reader);

      // both responses held, the reader begun, and the writer's last bursts given
      // time to arrive
      start = cycle;
      do begin
        @(negedge tb_top.clk_i);
        ready = tb_top.u_syn.end_cycle.exists(writer.tag()) &&
            tb_top.u_syn.begin_cycle.exists(reader.tag()) && read_hanging(in_id) &&
            tb_top.u_mem.b_q[out_id].size() != 0;
      end while (!ready && cycle - start < 50_000);
      check(ready, $sformatf(
            "test construction: round %0d never held both errors (writer ended %0d, reader begun %0d, read held %0d, B held %0d)",
            round,
            tb_top.u_syn.end_cycle.exists(
                writer.tag()
            ),
            tb_top.u_syn.begin_cycle.exists(
                reader.tag()
            ),
            read_hanging(
                in_id
            ),
            tb_top.u_mem.b_q[out_id].size()
            ));
      repeat (100) @(negedge tb_top.clk_i);

      // release: lead is the cycles from the B error to the R error
      lead = offsets[round];
      note($sformatf("round %0d: jobs %0d and %0d, R error %0d cycles after the B error", round,
                     writer.tag(), reader.tag(), lead));
      mem_cfg.r_gap_pct = 0;
      mem_cfg.b_gap_pct = 0;
      r_error_seen = 0;
      b_error_seen = 0;
      pair_watch = 1;
      if (lead >= 0) tb_top.u_mem.hold_b[out_id] = 0;
      if (lead <= 0) release_reads(in_id);
      @(negedge tb_top.clk_i);
      if (lead > 0) release_reads(in_id);
      if (lead < 0) tb_top.u_mem.hold_b[out_id] = 0;
      start = cycle;
      while (!(r_error_seen && b_error_seen) && cycle - start < 1000) @(negedge tb_top.clk_i);
      pair_watch = 0;
      if (r_error_seen && b_error_seen && longint'(r_error_at) - longint'(b_error_at) == lead)
        aligned++;
      else
        note($sformatf(
             "round %0d: R error at %0d (seen %0d), B error at %0d (seen %0d), wanted %0d apart",
             round,
             r_error_at,
             r_error_seen,
             b_error_at,
             b_error_seen,
             lead
             ));
      mem_cfg.r_gap_pct = 20;
      mem_cfg.b_gap_pct = 20;

      clean();
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();

      // the writer ran to its end before its error, so its counts are whole
      exp = writer.model_result.cmpl(writer.tag());
      check(writer.got.regular_bins == exp.regular_bins && writer.got.bypass_bins == exp.bypass_bins
            && writer.got.term_bins == exp.term_bins && writer.got.blocks == exp.blocks, $sformatf(
            "job %0d: %s, expected counts of %s", writer.tag(), cmpl_image(writer.got), cmpl_image(exp)
            ));
    end
    check(aligned == $size(offsets), $sformatf(
          "test construction: %0d of %0d rounds gave the error responses at the planned offsets",
          aligned,
          $size(
              offsets
          )
          ));
  endtask

  // A job prepared behind another whose input read fails after the job before it
  // has ended. The failure comes before the job's begin, so the job completes
  // ErrAxiRead and NotRun: by itself when the parser never begins it, and with its
  // begin answered RspAborted when the begin arrives after the error.
  task automatic err_prefetch_unbegun();
    int unsigned delays[4] = '{0, 100, 0, 100};
    logic [AxiIdW-1:0] in_id;
    slp_tb_job first;
    slp_tb_job reader;
    longint unsigned start;
    longint unsigned low;
    bit ready;
    bit begun;

    in_id = Encoder ? IdRecordRd : IdSliceRd;
    tb_top.u_env.start();
    foreach (delays[round]) begin
      begun = round < 2;
      first = tb_top.u_env.make_job(short_script());
      submit(first);
      reader = tb_top.u_env.make_job(short_script());
      reader.check_mode = JobCode;
      reader.expect_code = ErrAxiRead;
      reader.expect_not_run = 1;
      reader.play = 0;
      tb_top.u_env.place(reader);
      low = Encoder ? reader.record_addr : reader.slice_addr;
      tb_top.u_mem.add_fault(low, low + (Encoder ? reader.record_len : reader.slice_len) - 1, 0,
                             (round % 2 == 0) ? AxiRespDecErr : AxiRespSlvErr, 1, 1);
      submit(reader);

      start = cycle;
      do begin
        @(negedge tb_top.clk_i);
        ready = first.done && read_hanging(in_id);
      end while (!ready && cycle - start < 50_000);
      check(ready, $sformatf(
            "test construction: round %0d, job %0d done %0d with the read of job %0d held %0d",
            round,
            first.tag(),
            first.done,
            reader.tag(),
            read_hanging(
                in_id
            )
            ));
      repeat (delays[round]) @(negedge tb_top.clk_i);
      r_error_seen = 0;
      pair_watch = 1;
      release_reads(in_id);
      start = cycle;
      while (!r_error_seen && cycle - start < 1000) @(negedge tb_top.clk_i);
      pair_watch = 0;

      if (begun) begin
        repeat (50) @(negedge tb_top.clk_i);
        reader.play = 1;
        tb_top.u_env.queue_script(reader);
      end
      start = cycle;
      while (!reader.done && cycle - start < NotRunBound) @(negedge tb_top.clk_i);
      if (!reader.done) begin
        fail($sformatf("job %0d: no completion %0d cycles after its read error, %s", reader.tag(),
                       cycle - start, begun ? "with its begin sent" : "without a begin"));
        tb_top.finish_test();
      end
      clean();
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
    end
  endtask

endmodule
