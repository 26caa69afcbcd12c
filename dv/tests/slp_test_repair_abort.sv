module slp_test_repair_abort;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  localparam int unsigned MemLatency = 3;

  // H.264 mb_type of I slices, first context
  localparam int unsigned AvcMbTypeI = 3;

  // slow record writes
  localparam int unsigned SlowWriteMin = 60;
  localparam int unsigned SlowWriteMax = 120;
  localparam int unsigned SlowReadyMin = 30;
  localparam int unsigned SlowReadyMax = 70;

  // extra latency of every slice read burst when the reads flow slowly
  localparam int unsigned SlowReadMin = 60;
  localparam int unsigned SlowReadMax = 200;

  // Cycles without a W beat after which a walk that has not pulsed done is taken to
  // wait for held slice data. The first block's sub-blocks are written while it is
  // decoded, so a gap this long means the walk has stopped.
  localparam int unsigned QuietCycles = 1200;

  // cycles that a job may take after its end was set off, and the limit on the whole
  // wait for the first block
  localparam longint unsigned JobLimit = 400_000;
  localparam longint unsigned AnchorLimit = 200_000;

  // cycles after the first block's done at which the job is ended
  localparam int unsigned AbortOffsets[24] = '{
      0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 14, 16, 20, 24, 30, 40, 50, 60, 75, 90, 105, 120, 135, 150
  };
  localparam int unsigned ErrorOffsets[12] = '{0, 1, 2, 4, 7, 12, 20, 35, 55, 80, 115, 150};
  localparam int unsigned WatchdogOffsets[10] = '{0, 1, 2, 4, 8, 16, 32, 64, 100, 150};
  localparam int unsigned TimeoutOffsets[6] = '{0, 5, 20, 50, 100, 150};
  localparam int unsigned ResetOffsets[12] = '{0, 1, 3, 5, 8, 12, 20, 32, 50, 75, 110, 150};

  typedef enum int {
    EndHostAbort,
    EndReadError,
    EndWatchdog,
    EndBusTimeout,
    EndSoftReset
  } end_e;

  // held: slice reads past the fast part wait until the test releases them; slow: every
  // slice read burst is answered late
  typedef enum int {
    ReadsHeld,
    ReadsSlow,
    ReadsPrompt
  } reads_e;

  // one job shape: the whole script with its final end_of_slice_segment_flag, the
  // played script without it, the slice and where the first block ends
  class abort_shape;
    string name;
    slp_job whole;
    slp_job played;
    byte unsigned bytes[$];
    int unsigned first_end;
    int unsigned first_index;
    int unsigned residuals;
    slp_result full;
  endclass

  // one job as played and its outcome
  class abort_case;
    string name;
    abort_shape shape;
    slp_job script;
    slp_tb_job job;
    slp_result full;
    end_e kind;
    reads_e reads;
    int unsigned offset;
    int unsigned fast_bytes;
    longint unsigned boundary;
    bit done_seen;
    longint unsigned anchor_cycle;
    longint unsigned end_cycle;
    bit first_open;
    bit window_wait;
  endclass

  int unsigned kinds_seen[string];

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "abort_after_done": abort_after_done();
      "abort_after_done_reset": abort_after_done_reset();
      "abort_after_done_timeout": abort_after_done_timeout();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  function automatic void seen_kind(string kind);
    kinds_seen[kind] = kinds_seen.exists(kind) ? kinds_seen[kind] + 1 : 1;
  endfunction

  function automatic int unsigned seen_count(string kind);
    return kinds_seen.exists(kind) ? kinds_seen[kind] : 0;
  endfunction

  // jobs of one end kind that ended after the first block's done
  function automatic int unsigned after_done_count(string kind);
    return seen_count({kind, ": done, first block unanswered at the end, then RspOk"}) +
        seen_count({kind, ": done, first block unanswered at the end, then RspAborted"}) +
        seen_count({kind, ": first block answered before the end"});
  endfunction

  // walk done pulses and W beats, seen at the top level
  longint unsigned walk_dones = 0;
  longint unsigned last_done_cycle = 0;
  longint unsigned last_w_cycle = 0;

`ifndef SLP_GATES
`ifndef SLP_ENC
  always @(posedge tb_top.clk_i) begin
    if (tb_top.u_dut.hevc_done_valid === 1'b1 || tb_top.u_dut.avc_done_valid === 1'b1) begin
      walk_dones++;
      last_done_cycle = cycle;
    end
  end
`endif
`endif

  // the engine holds a request for want of slice bits
  function automatic bit window_stall();
`ifndef SLP_GATES
`ifndef SLP_ENC
    return tb_top.u_dut.stall_cause.window === 1'b1;
`endif
`endif
    return 0;
  endfunction

  always @(posedge tb_top.clk_i) if (tb_top.wvalid === 1'b1 && tb_top.wready === 1'b1) last_w_cycle = cycle;

  task automatic require_decoder(output bit ok);
    ok = !Encoder;
    if (!ok) fail("this test runs on the decoder build only");
`ifdef SLP_GATES
    ok = 0;
    fail("this test needs the walks' done pulses, which a netlist does not have");
`endif
  endtask

  // requests back to back, responses taken at once and timed, prompt memory
  task automatic start_cases(output bit ok);
    require_decoder(ok);
    if (!ok) return;
    syn_cfg = '{gap_pct: 0, gap_max: 0, rsp_ready_pct: 100};
    tb_top.u_syn.record_times = 1;
    mem_fixed_latency(MemLatency);
    tb_top.u_env.start();
  endtask

  // memory: prompt reads, record writes late and W beats accepted in part of the cycles
  function automatic void slow_writes();
    mem_fixed_latency(MemLatency);
    mem_cfg.wr_lat_min  = SlowWriteMin;
    mem_cfg.wr_lat_max  = SlowWriteMax;
    mem_cfg.w_ready_pct = gen().range(SlowReadyMin, SlowReadyMax);
  endfunction

  // block builders
  // requests after the blocks: regular bins, a bypass group and an end_of_slice_flag of 0
  function automatic void add_tail(slp_job script, int unsigned ctx);
    script.add_regular(ctx, gen().chance(50));
    script.add_bypass(gen().range(1, 8), gen().below(256));
    script.add_terminate(TermEndOfSlice, 0);
    script.add_regular(ctx, gen().chance(50));
  endfunction

  // H.265: begin, a dense block (32x32 in most jobs), a dense block of any size, the tail
  function automatic slp_job hevc_whole(int unsigned first_log2, int unsigned next_log2);
    slp_job script;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
    script.add_begin();
    script.add_residual(gen().dense_hevc(first_log2, 40, 0));
    script.add_residual(gen().dense_hevc(next_log2, gen().range(8, 40), 1));
    add_tail(script, HevcSplitCu);
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // H.264: begin, a unit, four dense luma 4x4 blocks of one 8x8 quadrant, the tail
  function automatic slp_job avc_whole();
    slp_job script;
    slp_unit_t unit;
    int unsigned quad;
    script = new(StdAvc, 0, gen().range(20, 40));
    script.add_begin();
    unit = '0;
    unit.mb_x = 9'(gen().below(8));
    unit.intra = 1;
    quad = gen().below(4);
    unit.cbp = 6'(1 << quad);
    script.add_unit(unit);
    for (int unsigned b = 0; b < 4; b++)
    script.add_residual(gen().dense_avc(2, 4 * quad + b, b, (b == 0) ? 40 : gen().range(8, 40)));
    add_tail(script, AvcMbTypeI);
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  function automatic int unsigned residuals_in(slp_job script, int unsigned from,
                                               int unsigned upto);
    int unsigned count;
    count = 0;
    for (int unsigned i = from; i < upto && i < script.items.size(); i++)
    if (script.items[i].req.op == SynResidual) count++;
    return count;
  endfunction

  // the model's decode of the first count requests, the job ended after them
  function automatic slp_result decode_first(slp_job script, byte unsigned bytes[$],
                                             int unsigned count);
    slp_job head;
    head = script.first_items(count);
    head.record_capacity = 0;
    head.cut_code = ErrHostAbort;
    return tb_top.u_env.scratch.decode(head, bytes);
  endfunction

  function automatic abort_shape make_shape(slp_std_e standard);
    abort_shape shape;
    slp_result head;
    int unsigned first_log2;
    int unsigned next_log2;
    shape = new();
    if (standard == StdHevc) begin
      first_log2 = gen().chance(70) ? 5 : gen().range(3, 4);
      next_log2  = gen().range(2, 5);
      shape.whole = hevc_whole(first_log2, next_log2);
      shape.name  = $sformatf("H.265 dense %0dx%0d then %0dx%0d", 1 << first_log2, 1 << first_log2,
                             1 << next_log2, 1 << next_log2);
    end else begin
      shape.whole = avc_whole();
      shape.name  = "H.264 four dense 4x4";
    end
    tb_top.u_env.tag_script(shape.whole);
    tb_top.u_env.bytes_of(shape.whole, shape.bytes);
    shape.first_index = shape.whole.residual_item(0);
    head = decode_first(shape.whole, shape.bytes, shape.first_index + 1);
    check(head.blocks.size() == 1 && head.rsp[shape.first_index].status == RspOk, $sformatf(
          "test construction: %s: the first block decodes to %s", shape.name, err_name(head.err)));
    shape.first_end = head.stream_bytes;
    shape.played = shape.whole.copy();
    void'(shape.played.items.pop_back());
    shape.played.cut_code = ErrHostAbort;
    shape.residuals = residuals_in(shape.played, 0, shape.played.items.size());
    shape.full = tb_top.u_env.scratch.decode(shape.played, shape.bytes);
    check(shape.full.err == ErrHostAbort && shape.full.blocks.size() == shape.residuals, $sformatf(
          "test construction: %s: the played script decodes to %s with %0d blocks", shape.name,
          err_name(shape.full.err), shape.full.blocks.size()));
    return shape;
  endfunction

  // The slice is placed so that a 4 KB boundary follows its first fast_bytes bytes.
  // No burst crosses the boundary, so the reads of the bytes behind it can be held
  // while the first block's bytes flow.
  function automatic void place_case(abort_case c);
    slp_tb_job job;
    longint unsigned region;
    byte unsigned pad[$];
    job = c.job;
    region = tb_top.u_env.alloc(job.slice_len + 8192, 0);
    c.boundary = ((region + c.fast_bytes + 4095) >> 12) << 12;
    job.slice_addr = c.boundary - c.fast_bytes;
    tb_top.u_mem.write_bytes(job.slice_addr, job.slice_bytes);
    for (int unsigned i = 0; i < 2 * BeatBytes; i++) pad.push_back(8'(gen().range(1, 255)));
    tb_top.u_mem.write_bytes(job.slice_addr + job.slice_len, pad);
    job.record_addr = tb_top.u_env.alloc(job.record_len, 0);
    tb_top.u_mem.fill(job.record_addr, job.record_len + BeatBytes, 8'hEE);
    tb_top.u_mem.allow_writes(job.record_addr, job.record_addr + job.record_len - 1);
    job.placed = 1;
  endfunction

  function automatic abort_case make_case(abort_shape shape, end_e kind, reads_e reads,
                                          int unsigned offset, bit whole);
    abort_case c;
    int unsigned shifts[6] = '{0, 1, 2, 4, 8, 16};
    c = new();
    c.shape = shape;
    c.kind = kind;
    c.reads = reads;
    c.offset = offset;
    c.script = whole ? shape.whole.copy() : shape.played.copy();
    c.script.tag = 0;
    tb_top.u_env.tag_script(c.script);
    c.job = tb_top.u_env.dec_job_bytes(c.script, shape.bytes);
    c.full = c.job.model_result;
    c.job.check_mode = JobLenient;
    c.job.check_ctx = 0;
    c.job.play = 0;
    c.fast_bytes = shape.first_end + shifts[gen().below(6)];
    if (c.fast_bytes > shape.bytes.size()) c.fast_bytes = shape.bytes.size();
    c.name = $sformatf("%s, %s, %s, offset %0d, fast %0d of %0d bytes (first block %0d)",
                       shape.name, kind.name(), reads.name(), offset, c.fast_bytes,
                       shape.bytes.size(), shape.first_end);
    place_case(c);
    return c;
  endfunction

  // Slice reads behind the boundary: held without an answer, or answered late. The whole
  // slice is slow in the second case.
  function automatic void set_reads(abort_case c);
    longint unsigned slice_end;
    tb_top.u_mem.clear_faults();
    slice_end = c.job.slice_addr + c.job.slice_len + 2 * BeatBytes;
    case (c.reads)
      ReadsHeld: tb_top.u_mem.add_fault(c.boundary, slice_end, 0, AxiRespOkay, -1, 1);
      ReadsSlow:
      tb_top.u_mem.add_fault(c.job.slice_addr, slice_end, 0, AxiRespOkay, -1, 0,
                             gen().range(SlowReadMin, SlowReadMax));
      default: ;
    endcase
  endfunction

  // Answer the held slice reads, the first with resp. A burst issued later gets the
  // error instead when none is held.
  function automatic int unsigned release_reads(abort_case c, logic [1:0] resp);
    int unsigned count;
    int unsigned size;
    count = 0;
    size  = tb_top.u_mem.rd_q[IdSliceRd].size();
    for (int unsigned i = 0; i < size; i++) begin
      if (!tb_top.u_mem.rd_q[IdSliceRd][i].hang) continue;
      tb_top.u_mem.rd_q[IdSliceRd][i].hang = 0;
      tb_top.u_mem.rd_q[IdSliceRd][i].due  = cycle;
      if (count == 0 && resp != AxiRespOkay) begin
        tb_top.u_mem.rd_q[IdSliceRd][i].resp = resp;
        tb_top.u_mem.read_errors++;
      end
      count++;
    end
    tb_top.u_mem.clear_faults();
    if (count == 0 && resp != AxiRespOkay)
      tb_top.u_mem.add_fault(c.boundary, c.job.slice_addr + c.job.slice_len + 2 * BeatBytes, 0,
                             resp, 1);
    return count;
  endfunction

  // queue the played script, each response exact until the job ends and aborted after
  function automatic void queue_case(abort_case c);
    slp_syn_item_t item;
    foreach (c.script.items[i]) begin
      item.req = c.script.items[i].req;
      item.rsp = c.full.rsp[i];
      item.mode = RspPrefix;
      item.job_tag = c.job.tag();
      item.index = i;
      tb_top.u_syn.push(item);
    end
  endfunction

  function automatic longint unsigned key_of(abort_case c, int unsigned index);
    return tb_top.u_syn.time_key(c.job.tag(), index);
  endfunction

  function automatic bit answered(abort_case c, int unsigned index);
    return tb_top.u_syn.answer_at.exists(key_of(c, index));
  endfunction

  // the slice and the requests, for reducing a failure to a case
  function automatic void show_case(abort_case c);
    string text;
    if (!$test$plusargs("SHOW_SLICE")) return;
    text = "";
    foreach (c.shape.bytes[i]) text = {text, $sformatf("%02h", c.shape.bytes[i])};
    note($sformatf("%s: qp %0d init type %0d, slice %s", c.name, c.script.slice_qp,
                   c.script.init_type, text));
    foreach (c.script.items[i])
    note($sformatf("  request %0d: %s", i, tb_top.u_syn.req_image(c.script.items[i].req)));
  endfunction

  // the first block had no response yet when the end was set off
  function automatic bit first_open_at_end(abort_case c);
    longint unsigned key;
    key = key_of(c, c.shape.first_index);
    return !tb_top.u_syn.answer_at.exists(key) || tb_top.u_syn.answer_at[key] >= c.end_cycle;
  endfunction

  // Wait for the first block's done, or for the walk to stop on held data: no W beat
  // for QuietCycles once the begin has been answered.
  task automatic until_anchor(abort_case c, longint unsigned dones_before);
    longint unsigned start;
    start = cycle;
    forever begin
      @(posedge tb_top.clk_i);
      if (walk_dones > dones_before) begin
        c.done_seen = 1;
        c.anchor_cycle = last_done_cycle;
        return;
      end
      if (answered(c, 0) && cycle - last_w_cycle > QuietCycles &&
          cycle - tb_top.u_syn.answer_at[key_of(c, 0)] > QuietCycles) begin
        c.anchor_cycle = cycle;
        return;
      end
      if (tb_top.u_env.jobs.size() == 0 || cycle - start > AnchorLimit) begin
        c.anchor_cycle = cycle;
        return;
      end
    end
  endtask

  task automatic until_cycle(longint unsigned target);
    while (cycle < target) @(posedge tb_top.clk_i);
  endtask

  // the job from its submission to the event that ends it
  task automatic play_case(abort_case c);
    longint unsigned dones_before;
    longint unsigned release_at;
    logic [1:0] resp;

    if (c.reads == ReadsPrompt) mem_fixed_latency(MemLatency);
    slow_writes();
    set_reads(c);
    dones_before = walk_dones;
    tb_top.u_env.submit(c.job);
    queue_case(c);
    until_anchor(c, dones_before);

    until_cycle(c.anchor_cycle + c.offset);
    c.window_wait = window_stall();
    case (c.kind)
      EndHostAbort: begin
        tb_top.u_env.set_ctrl(32'(1) << CtrlAbort);
        c.end_cycle = cycle;
        release_at = cycle + gen().range(0, 200);
        until_cycle(release_at);
        void'(release_reads(c, AxiRespOkay));
      end
      EndReadError: begin
        resp = gen().chance(50) ? AxiRespSlvErr : AxiRespDecErr;
        void'(release_reads(c, resp));
        c.end_cycle = cycle;
      end
      EndWatchdog: begin
        void'(release_reads(c, AxiRespOkay));
        c.end_cycle = cycle;
      end
      // the held reads stay unanswered, and the check, off until now, finds them
      EndBusTimeout: begin
        tb_top.u_env.reg_write(RegBusTimeout, gen().range(1, 100));
        c.end_cycle = cycle;
      end
      default: ;
    endcase
  endtask

  // requests answered before the first RspAborted
  function automatic int unsigned carried_out(abort_case c);
    longint unsigned key;
    foreach (c.script.items[i]) begin
      key = key_of(c, i);
      if (!tb_top.u_syn.answer_status.exists(key)) return i;
      if (tb_top.u_syn.answer_status[key] == RspAborted) return i;
    end
    return c.script.items.size();
  endfunction

  // Record beats: those of the blocks answered RspOk as the model writes them, and
  // behind them up to word 3 only beats that hold the model's record of that slot or
  // the buffer fill. Nothing is written past word 3.
  function automatic void check_beats(abort_case c, int unsigned ok_beats, int unsigned written,
                                      bit complete);
    slp_beat_t seen;
    slp_beat_t fill;
    string where;
    int unsigned wrong;
    int unsigned missing;
    string wrong_text;
    slp_tb_job job;

    job = c.job;
    where = $sformatf("%s job %0d", c.name, job.tag());
    fill = {BeatBytes{8'hEE}};
    wrong = 0;
    missing = 0;
    wrong_text = "";
    for (int unsigned i = 0; i < job.record_len / BeatBytes; i++) begin
      seen = tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i);
      if (i < ok_beats && complete) begin
        if (seen === c.full.records[i]) continue;
      end else if (i < ok_beats || i < written / BeatBytes) begin
        if (seen === fill || (i < c.full.records.size() && seen === c.full.records[i])) continue;
      end else begin
        if (seen === fill) continue;
      end
      if (wrong == 0)
        fail($sformatf(
             "%s: record beat %0d at %h: %h, expected %s%0s (%0d beats of blocks answered RspOk, word 3 %0d)",
             where,
             i,
             job.record_addr + BeatBytes * i,
             seen,
             (i < c.full.records.size()) ? $sformatf("%h", c.full.records[i]) : "the fill",
             (i < ok_beats && complete) ? "" : " or the fill",
             ok_beats,
             written
             ));
      wrong++;
      if (wrong <= 6) wrong_text = {wrong_text, $sformatf(" %0d", i)};
    end
    if (wrong > 1)
      fail($sformatf("%s: %0d record beats wrong (beats%s)", where, wrong, wrong_text));
  endfunction

  // Completion record, records and responses of a job that an abort, an error or the
  // watchdog ended. The requests carried out before the first RspAborted give the
  // model's lower bounds. A block answered RspOk has its records complete and counted.
  function automatic void check_case(abort_case c, slp_err_e code, bit clean_allowed);
    slp_tb_job job;
    slp_cmpl_t got;
    slp_result prior;
    string where;
    int unsigned done_items;
    int unsigned ok_blocks;
    int unsigned later_blocks;
    int unsigned ok_bytes;
    int unsigned least_blocks;
    int unsigned most_blocks;

    job = c.job;
    where = $sformatf("%s job %0d", c.name, job.tag());
    c.first_open = first_open_at_end(c);
    show_case(c);
    if (!job.done) begin
      fail($sformatf("%s: no completion record", where));
      return;
    end
    got = job.got;
    done_items = carried_out(c);
    prior = (done_items == c.script.items.size()) ? c.full :
        decode_first(c.script, c.shape.bytes, done_items);
    ok_blocks = prior.blocks.size();
    later_blocks = c.shape.residuals - ok_blocks;
    ok_bytes = prior.record_bytes;
    note($sformatf("%s: %s; %0d requests carried out, %0d blocks answered RspOk, first block %s%s",
                   where, cmpl_image(got), done_items, ok_blocks,
                   c.done_seen ? "done" : "not done", c.first_open ? ", unanswered at the end" : ""));

    // a job that the watchdog might have left alone runs to its end
    if (clean_allowed && got.code == ErrNone) begin
      check(done_items == c.script.items.size() && c.full.err == ErrNone, $sformatf(
            "%s: completed without an error after %0d of %0d requests", where, done_items,
            c.script.items.size()));
      tb_top.u_env.check_count(where, "blocks (word 6)", got.blocks, c.full.block_count);
      tb_top.u_env.check_count(where, "record bytes", got.record_bytes, c.full.record_bytes);
      check_beats(c, c.full.records.size(), got.record_bytes, 1);
      seen_kind("clean end");
      return;
    end

    if (got.code != code || got.flags[CmplFlagError] != 1'b1 || got.flags[CmplFlagNotRun]) begin
      fail($sformatf("%s: %s, expected code %s, run", where, cmpl_image(got), err_name(code)));
      return;
    end

    // Word 6 counts the blocks answered RspOk and the block in progress when the job
    // ended. An abort or a read error that comes after the first block's done finds
    // the walk in a later block.
    least_blocks = (ok_blocks == 0) ? 1 : ok_blocks;
    if (c.done_seen && later_blocks != 0 && (c.kind == EndHostAbort || c.kind == EndReadError || c.kind == EndBusTimeout) &&
        least_blocks < 2)
      least_blocks = 2;
    most_blocks = (later_blocks == 0) ? ok_blocks : c.shape.residuals;
    tb_top.u_env.check_within(where, "blocks (word 6)", got.blocks, least_blocks, most_blocks);

    // counts of the requests carried out
    tb_top.u_env.check_within(where, "regular bins", got.regular_bins, prior.regular_bins, 32'hFFFF_FFFF);
    tb_top.u_env.check_within(where, "bypass bins", got.bypass_bins, prior.bypass_bins, 32'hFFFF_FFFF);
    tb_top.u_env.check_within(where, "terminate bins", got.term_bins, prior.term_bins, c.full.term_bins);
    tb_top.u_env.check_within(where, "stream bytes", got.stream_bytes, prior.stream_bytes, job.slice_len);
    tb_top.u_env.check_within(where, "error position", got.err_pos, prior.stream_bytes, job.slice_len);
    check(got.cycles != 0, $sformatf("%s: a job that ran reports 0 cycles", where));

    // records
    if (got.record_bytes % BeatBytes != 0 || got.record_bytes < ok_bytes ||
        got.record_bytes > c.full.record_bytes)
      fail($sformatf(
           "%s: %0d record bytes in word 3, expected %0d to %0d in whole beats (blocks answered RspOk to every block)",
           where,
           got.record_bytes,
           ok_bytes,
           c.full.record_bytes
           ));
    check_beats(c, ok_bytes / BeatBytes, got.record_bytes, 1);

    if (c.done_seen && c.first_open && ok_blocks >= 1) seen_kind({c.kind.name(), ": done, first block unanswered at the end, then RspOk"});
    if (c.done_seen && c.first_open && ok_blocks == 0) seen_kind({c.kind.name(), ": done, first block unanswered at the end, then RspAborted"});
    if (c.done_seen && !c.first_open) seen_kind({c.kind.name(), ": first block answered before the end"});
    if (!c.done_seen) seen_kind({c.kind.name(), ": no done before the end"});
    if (c.done_seen && c.window_wait) seen_kind({c.kind.name(), ": done, engine waiting for slice bits at the end"});
  endfunction

  task automatic wdog_registers(logic [31:0] base, logic [31:0] per_byte, logic [31:0] per_block);
    tb_top.u_env.reg_write(RegWdogBase, base);
    tb_top.u_env.reg_write(RegWdogPerByte, per_byte);
    tb_top.u_env.reg_write(RegWdogPerBlock, per_block);
  endtask

  // a clean job after each case, checked exactly by the environment
  task automatic clean_follower();
    mem_fixed_latency(MemLatency);
    tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
    tb_top.u_env.finish_all(JobLimit);
  endtask

  task automatic run_case(abort_case c, slp_err_e code, bit clean_allowed = 0);
    play_case(c);
    tb_top.u_env.finish_all(JobLimit);
    tb_top.u_mem.clear_faults();
    if (c.kind == EndWatchdog) wdog_registers(WdogBaseReset, WdogPerByteReset, WdogPerBlockReset);
    check_case(c, code, clean_allowed);
    clean_follower();
  endtask


  // One watchdog probe on the whole script: did the first block pass before the
  // watchdog fired?
  task automatic wdog_probe(input abort_shape shape, input int unsigned budget, output bit passed);
    abort_case c;
    wdog_registers(budget, 0, 0);
    c = make_case(shape, EndWatchdog, ReadsPrompt, 0, 1);
    c.name = {c.name, $sformatf(", budget %0d", budget)};
    run_case(c, ErrWatchdog, 1);
    passed = tb_top.u_syn.answer_status.exists(key_of(c, shape.first_index)) &&
        tb_top.u_syn.answer_status[key_of(c, shape.first_index)] == RspOk;
  endtask

  // The smallest budget with which the first block is answered RspOk, then budgets from
  // there into the cycles after its done, with the reads held or slow.
  task automatic watchdog_sweep(slp_std_e standard);
    abort_shape shape;
    abort_case c;
    int unsigned low;
    int unsigned high;
    int unsigned middle;
    bit passed;

    shape = make_shape(standard);
    high = 2 * (shape.full.regular_bins + shape.full.bypass_bins) + 256;
    wdog_probe(shape, high, passed);
    check(passed, $sformatf("test construction: %s: the first block fails with a budget of %0d",
                            shape.name, high));
    if (!passed) return;
    low = 0;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      wdog_probe(shape, middle, passed);
      if (passed) high = middle;
      else low = middle;
    end
    note($sformatf("%s: the first block passes with a watchdog budget of %0d", shape.name, high));

    foreach (WatchdogOffsets[i]) begin
      wdog_registers(high + WatchdogOffsets[i], 0, 0);
      c = make_case(shape, EndWatchdog, (i % 2 == 0) ? ReadsSlow : ReadsHeld, 0, 0);
      c.offset = gen().range(0, 100);
      c.name = {c.name, $sformatf(", budget %0d + %0d", high, WatchdogOffsets[i])};
      run_case(c, ErrWatchdog);
    end
    wdog_registers(WdogBaseReset, WdogPerByteReset, WdogPerBlockReset);
  endtask

  // H.265 and H.264 jobs (begin, a dense block, more blocks, more requests) ended by a
  // host abort, by a read error on the slice bytes behind the first block and by the
  // watchdog, at a swept number of cycles after the first block's done, with slow record
  // writes and with the slice reads held or slow.
  task automatic abort_after_done();
    abort_shape shape;
    abort_case c;
    slp_std_e standard;
    bit ok;

    start_cases(ok);
    if (!ok) return;

    for (int unsigned s = 0; s < 2; s++) begin
      standard = (s == 0) ? StdHevc : StdAvc;

      // host aborts, the reads held and slow in turn
      foreach (AbortOffsets[i]) begin
        if (standard == StdAvc && i % 2 == 1) continue;
        if (i % 4 == 0) shape = make_shape(standard);
        c = make_case(shape, EndHostAbort, (i % 2 == 0) ? ReadsHeld : ReadsSlow, AbortOffsets[i], 0);
        run_case(c, ErrHostAbort);
        if (standard == StdHevc) begin
          c = make_case(shape, EndHostAbort, (i % 2 == 0) ? ReadsSlow : ReadsHeld, AbortOffsets[i],
                        0);
          run_case(c, ErrHostAbort);
        end
      end

      // read errors on the held slice bytes that the next block needs
      foreach (ErrorOffsets[i]) begin
        if (i % 4 == 0) shape = make_shape(standard);
        c = make_case(shape, EndReadError, ReadsHeld, ErrorOffsets[i], 0);
        run_case(c, ErrAxiRead);
      end

      watchdog_sweep(standard);
    end

    foreach (kinds_seen[k]) note($sformatf("cover: %0d jobs: %s", kinds_seen[k], k));
    check(after_done_count("EndHostAbort") >= 20,
          "test construction: fewer than 20 host aborts after the first block's done");
    check(after_done_count("EndReadError") >= 8,
          "test construction: fewer than 8 read errors after the first block's done");
  endtask

  // A bus time-out on the held reads. The hung reads stay outstanding, so the pin
  // reset of the engine and the interconnect follows before a clean job.
  task automatic timeout_case(abort_case c);
    logic [ApbDataW-1:0] value;
    tb_top.u_env.reg_write(RegBusTimeout, 0);
    play_case(c);
    tb_top.u_env.finish_all(JobLimit);
    check_case(c, ErrBusTimeout, 0);
    tb_top.u_env.reg_read(RegStatus, value);
    check(value[StatusBusHang], $sformatf("%s: no STATUS.BUS_HANG after the bus time-out", c.name));
    tb_top.u_env.monitor_on = 0;
    tb_top.pin_reset();
    tb_top.u_env.forget_jobs();
    tb_top.u_mem.clear_faults();
    tb_top.u_env.cycles(8);
    tb_top.u_env.start();
    clean_follower();
  endtask

  // The same jobs ended by a bus time-out on the held slice reads, the check switched
  // on 0 to 150 cycles after the first block's done pulse
  task automatic abort_after_done_timeout();
    abort_shape shape;
    abort_case c;
    slp_std_e standard;
    bit ok;

    start_cases(ok);
    if (!ok) return;

    for (int unsigned s = 0; s < 2; s++) begin
      standard = (s == 0) ? StdHevc : StdAvc;
      foreach (TimeoutOffsets[i]) begin
        if (i % 3 == 0) shape = make_shape(standard);
        c = make_case(shape, EndBusTimeout, ReadsHeld, TimeoutOffsets[i], 0);
        timeout_case(c);
      end
    end

    foreach (kinds_seen[k]) note($sformatf("cover: %0d jobs: %s", kinds_seen[k], k));
    check(after_done_count("EndBusTimeout") >= 8,
          "test construction: fewer than 8 bus time-outs after the first block's done");
  endtask

  // registers as a reset leaves them
  task automatic check_cleared(string after);
    logic [ApbDataW-1:0] value;
    tb_top.u_env.reg_read(RegDescHead, value);
    check(value == 0, $sformatf("DESC_HEAD %0d after %s", value, after));
    tb_top.u_env.reg_read(RegCmplHead, value);
    check(value == 0, $sformatf("CMPL_HEAD %0d after %s", value, after));
    tb_top.u_env.reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS %h after %s", value, after));
    tb_top.u_env.reg_read(RegCtrl, value);
    check(value == 0, $sformatf("CTRL %h after %s", value, after));
  endtask

  // Soft reset in the window. The drain ends once the held reads are answered, every
  // owed response comes back, and the records written are the model's or untouched.
  task automatic reset_case(abort_case c);
    logic [ApbDataW-1:0] value;
    longint unsigned start;
    longint unsigned release_at;
    int unsigned done_items;
    slp_result prior;
    string where;

    play_case(c);
    where = $sformatf("%s job %0d", c.name, c.job.tag());
    tb_top.u_env.monitor_on = 0;
    tb_top.u_apb.allow_waits = 1;
    tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
    c.end_cycle = cycle;
    tb_top.u_syn.expect_all_aborted();
    tb_top.u_syn.drop_unsent();
    start = cycle;
    release_at = cycle + gen().range(0, 300);
    until_cycle(release_at);
    void'(release_reads(c, AxiRespOkay));
    do tb_top.u_apb.read(RegCtrl, value); while (value[CtrlSoftReset] && cycle - start < JobLimit);
    check(!value[CtrlSoftReset], $sformatf("%s: soft reset did not complete in %0d cycles", where,
                                           JobLimit));
    check(tb_top.u_mem.idle(), $sformatf(
          "%s: soft reset done with %0d reads, %0d writes and %0d W beats outstanding",
          where,
          tb_top.u_mem.reads_out,
          tb_top.u_mem.writes_out,
          tb_top.u_mem.w_q.size()
          ));
    while (tb_top.u_syn.owed() != 0 && cycle - start < JobLimit) tb_top.u_env.cycles(8);
    check(tb_top.u_syn.owed() == 0, $sformatf("%s: %0d requests left unanswered by the soft reset",
                                              where, tb_top.u_syn.owed()));
    tb_top.u_apb.read(RegIrqStatus, value);
    check(value == (32'(1) << IrqSoftResetDone), $sformatf(
          "%s: IRQ_STATUS %h after the soft reset, expected SOFT_RESET_DONE alone", where, value));
    tb_top.u_apb.allow_waits = 0;
    tb_top.u_env.reg_write(RegIrqStatus, 32'h7F);

    done_items = carried_out(c);
    c.first_open = first_open_at_end(c);
    prior = (done_items == c.script.items.size()) ? c.full :
        decode_first(c.script, c.shape.bytes, done_items);
    note($sformatf("%s: soft reset after %0d cycles, %0d requests carried out, %0d blocks answered RspOk, first block %s%s",
                   where, cycle - start, done_items, prior.blocks.size(),
                   c.done_seen ? "done" : "not done", c.first_open ? ", unanswered at the end" : ""));
    check_beats(c, prior.record_bytes / BeatBytes, c.job.record_len, 0);
    if (c.done_seen && c.window_wait) seen_kind("soft reset: done, engine waiting for slice bits");
    if (c.done_seen && c.first_open) seen_kind("soft reset: done, first block unanswered");
    else if (c.done_seen) seen_kind("soft reset: first block answered before the reset");
    else seen_kind("soft reset: no done before the reset");

    tb_top.u_mem.clear_faults();
    tb_top.u_env.forget_jobs();
    tb_top.u_env.hold_cmpl = 0;
    check_cleared($sformatf("the soft reset of %s", where));
  endtask

  // After the reset: the same shape played whole and a random job, both exact
  task automatic clean_after_reset(abort_shape shape);
    slp_job again;
    slp_tb_job job;
    mem_fixed_latency(MemLatency);
    tb_top.u_env.start();
    again = shape.whole.copy();
    again.tag = 0;
    tb_top.u_env.tag_script(again);
    job = tb_top.u_env.dec_job_bytes(again, shape.bytes);
    check(job.model_result.ok(), $sformatf("test construction: %s decodes to %s", shape.name,
                                           err_name(job.model_result.err)));
    tb_top.u_env.submit(job);
    tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
    tb_top.u_env.finish_all(JobLimit);
    check(job.done && job.got.code == ErrNone, $sformatf(
          "the job after the soft reset did not complete cleanly: %s", cmpl_image(job.got)));
  endtask

  // The same window ended by a soft reset, then clean jobs against the model
  task automatic abort_after_done_reset();
    abort_shape shape;
    abort_case c;
    slp_std_e standard;
    bit ok;

    start_cases(ok);
    if (!ok) return;

    for (int unsigned s = 0; s < 2; s++) begin
      standard = (s == 0) ? StdHevc : StdAvc;
      foreach (ResetOffsets[i]) begin
        if (i % 3 == 0) shape = make_shape(standard);
        c = make_case(shape, EndSoftReset, (i % 2 == 0) ? ReadsHeld : ReadsSlow, ResetOffsets[i], 0);
        reset_case(c);
        clean_after_reset(shape);
      end
    end

    foreach (kinds_seen[k]) note($sformatf("cover: %0d jobs: %s", kinds_seen[k], k));
    check(seen_count("soft reset: done, first block unanswered") +
          seen_count("soft reset: first block answered before the reset") >= 12,
          "test construction: fewer than 12 soft resets after the first block's done");
  endtask

endmodule
