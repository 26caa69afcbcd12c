module slp_test_repair_bus;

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

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "slice_beat_race": slice_beat_race();
      "slice_beat_sweep": slice_beat_sweep();
      "slice_burst_abort": slice_burst_abort();
      "record_beat_sweep": record_beat_sweep();
      "record_overflow_fit": record_overflow_fit();
      "record_overflow_sweep": record_overflow_sweep();
      default: found = 0;
    endcase
    if (found) report();
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  // Output bytes that a job may write, from address low. Every strobed byte of an
  // output W beat inside [low, low + limit) is compared as the beat is sent, so a wrong
  // beat is seen even when a later one overwrites it. A strict window fails at once, a
  // loose one keeps the offset of its first wrong byte for a check after completion.
  // Bytes past the expected ones are wrong unless the tail is open.
  class out_window;
    string name;
    longint unsigned low;
    byte unsigned bytes[$];
    longint unsigned limit;
    bit strict;
    bit open_tail;
    longint first_bad;
    int unsigned beats;
    int unsigned reported;
  endclass

  out_window windows[$];

  // write bursts in AW order, and W beats not yet matched to one
  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned beats;
  } aw_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } w_t;

  aw_t aw_q[$];
  w_t w_q[$];
  int unsigned w_index;

  // cover: beats compared, and jobs whose end met an output burst half sent
  int unsigned beats_checked = 0;
  int unsigned bytes_checked = 0;
  bit output_burst_open = 0;
  bit aborted_in_burst = 0;
  int unsigned ends_in_burst = 0;

  function automatic void watch(out_window window);
    windows.push_back(window);
  endfunction

  function automatic void unwatch(out_window window);
    foreach (windows[i])
    if (windows[i] == window) begin
      windows.delete(i);
      return;
    end
  endfunction

  function automatic out_window find_window(longint unsigned addr);
    foreach (windows[i])
    if (addr >= windows[i].low && addr < windows[i].low + windows[i].limit) return windows[i];
    return null;
  endfunction

  function automatic void beat_error(out_window window, aw_t aw, int unsigned index,
                                     longint unsigned offset, byte unsigned seen);
    if (!window.strict) begin
      if (window.first_bad < 0 || offset < window.first_bad) window.first_bad = offset;
      return;
    end
    window.reported++;
    if (window.reported > 3) return;
    if (offset >= window.bytes.size())
      fail($sformatf(
           "%s: W beat %0d of the burst at %h writes byte %0d (%02h), past the %0d bytes expected",
           window.name,
           index,
           aw.addr,
           offset,
           seen,
           window.bytes.size()
           ));
    else
      fail($sformatf(
           "%s: W beat %0d of the burst at %h carries byte %0d as %02h, expected %02h",
           window.name,
           index,
           aw.addr,
           offset,
           seen,
           window.bytes[offset]
           ));
  endfunction

  function automatic void check_beat(aw_t aw, int unsigned index, w_t beat);
    longint unsigned base;
    longint unsigned addr;
    longint unsigned offset;
    out_window window;
    out_window counted;
    byte unsigned seen;

    counted = null;
    base = (aw.addr & ~longint'(BeatBytes - 1)) + BeatBytes * index;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      if (!beat.strb[b]) continue;
      addr = base + b;
      window = find_window(addr);
      if (window == null) continue;
      if (counted != window) window.beats++;
      counted = window;
      offset = addr - window.low;
      seen = beat.data[8*b+:8];
      bytes_checked++;
      if (offset >= window.bytes.size()) begin
        if (!window.open_tail) beat_error(window, aw, index, offset, seen);
      end else if (seen != window.bytes[offset]) begin
        beat_error(window, aw, index, offset, seen);
        break;
      end
    end
    if (counted != null) beats_checked++;
  endfunction

  always @(posedge tb_top.clk_i) begin
    aw_t aw;
    w_t  beat;
    if (!tb_top.mem_rst_ni) begin
      aw_q.delete();
      w_q.delete();
      w_index = 0;
      output_burst_open = 0;
    end else begin
      if (tb_top.awvalid && tb_top.awready) begin
        aw.id = tb_top.awid;
        aw.addr = tb_top.awaddr;
        aw.beats = tb_top.awlen + 1;
        aw_q.push_back(aw);
      end
      if (tb_top.wvalid && tb_top.wready) begin
        beat.data = tb_top.wdata;
        beat.strb = tb_top.wstrb;
        w_q.push_back(beat);
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        check_beat(aw_q[0], w_index, w_q.pop_front());
        w_index++;
        if (w_index == aw_q[0].beats) begin
          void'(aw_q.pop_front());
          w_index = 0;
        end
      end
      output_burst_open = aw_q.size() != 0 && aw_q[0].id == OutputId && w_index != 0;
      if (tb_top.syn_rsp_valid && tb_top.syn_rsp_ready && tb_top.syn_rsp.status == RspAborted &&
          output_burst_open)
        aborted_in_burst = 1;
    end
  end

  function automatic void report();
    note($sformatf(
         "checked: %0d output beats (%0d bytes) as sent, %0d jobs ended with an output burst half sent",
         beats_checked,
         bytes_checked,
         ends_in_burst
         ));
  endfunction

  function automatic out_window new_window(string name, longint unsigned low,
                                           longint unsigned limit, bit strict);
    out_window window;
    window = new();
    window.name = name;
    window.low = low;
    window.limit = limit;
    window.strict = strict;
    window.first_bad = -1;
    return window;
  endfunction

  function automatic out_window slice_window(slp_tb_job job, bit strict);
    out_window window;
    window = new_window($sformatf("job %0d slice", job.tag()), job.slice_addr, job.slice_len, strict
    );
    window.bytes = job.model_result.bytes;
    return window;
  endfunction

  function automatic out_window record_window(slp_tb_job job, slp_beat_t beats[$], bit open_tail);
    out_window window;
    window = new_window($sformatf("job %0d records", job.tag()), job.record_addr, job.record_len, 1
    );
    foreach (beats[i])
    for (int unsigned b = 0; b < BeatBytes; b++) window.bytes.push_back(beats[i][8*b+:8]);
    window.open_tail = open_tail;
    return window;
  endfunction

  // the engine's pin reset with the parser and the interconnect; the host starts again
  task automatic fresh_engine();
    tb_top.u_env.monitor_on = 0;
    while (tb_top.u_apb.busy) @(posedge tb_top.clk_i);
    tb_top.rst_ni <= 1'b0;
    tb_top.mem_rst_ni <= 1'b0;
    tb_top.syn_rst_ni <= 1'b0;
    @(posedge tb_top.clk_i);
    tb_top.u_env.forget_jobs();
    repeat (4) @(posedge tb_top.clk_i);
    tb_top.rst_ni <= 1'b1;
    tb_top.mem_rst_ni <= 1'b1;
    tb_top.syn_rst_ni <= 1'b1;
    repeat (8) @(posedge tb_top.clk_i);
    tb_top.u_env.start();
  endtask

  task automatic require(bit encoder, output bit ok);
    ok = (Encoder == encoder);
    if (!ok) fail($sformatf("this test runs on the %s build only", encoder ? "encoder" : "decoder"));
  endtask

  // An encoder job's slice buffer at a chosen offset from a 4 KB boundary, its records
  // where the environment puts them
  function automatic void place_enc(slp_tb_job job, int unsigned offset);
    longint unsigned base;
    job.record_addr = tb_top.u_env.alloc(job.record_len, 0);
    foreach (job.record_beats[i])
    for (int unsigned b = 0; b < BeatBytes; b++)
    tb_top.u_mem.write8(job.record_addr + BeatBytes * i + b, job.record_beats[i][8*b+:8]);
    base = tb_top.u_env.alloc(job.slice_len + 8192, 0);
    job.slice_addr = (((base + 4095) >> 12) << 12) + offset;
    tb_top.u_mem.fill(job.slice_addr, job.slice_len + BeatBytes, 8'hCD);
    tb_top.u_mem.allow_writes(job.slice_addr, job.slice_addr + job.slice_len - 1);
    if (job.script.save_wpp)
      tb_top.u_mem.allow_writes(job.script.wpp_addr, job.script.wpp_addr + SnapBytes - 1);
    if (job.script.save_dep)
      tb_top.u_mem.allow_writes(job.script.dep_addr, job.script.dep_addr + SnapBytes - 1);
    job.placed = 1;
  endfunction

  // bytes past the given count keep their fill
  function automatic void check_slice_tail(slp_tb_job job, int unsigned from);
    byte unsigned seen[$];
    tb_top.u_mem.read_bytes(job.slice_addr + from, job.slice_len + BeatBytes - from, seen);
    foreach (seen[i])
    if (seen[i] != 8'hCD) begin
      fail($sformatf(
           "job %0d wrote slice byte %0d (%02h), past the %0d bytes of its slice",
           job.tag(),
           from + i,
           seen[i],
           from
           ));
      return;
    end
  endfunction

  // begin, count bypass requests of 16 bins and an optional shorter one, end of slice
  function automatic slp_job bypass_script(int unsigned count, int unsigned tail_bins = 0);
    slp_job script;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
    script.add_begin();
    for (int unsigned i = 0; i < count; i++) script.add_bypass(16, gen().below(1 << 16));
    if (tail_bins != 0) script.add_bypass(tail_bins, gen().below(1 << tail_bins));
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // an encoder job with a capacity far above its slice
  function automatic slp_tb_job roomy_enc_job(slp_job script);
    slp_tb_job job;
    byte unsigned bytes[$];
    tb_top.u_env.tag_script(script);
    tb_top.u_env.bytes_of(script, bytes);
    script.slice_capacity = bytes.size() + 4096;
    job = tb_top.u_env.make_job(script);
    check(job.model_result.err == ErrNone, $sformatf(
          "test construction: the model codes job %0d with %s",
          job.tag(),
          err_name(
              job.model_result.err
          )
          ));
    return job;
  endfunction

  // a clean encoder job placed at offset, checked beat by beat, by the scoreboard and
  // past its slice
  task automatic clean_enc_job(slp_tb_job job, int unsigned offset);
    out_window window;
    place_enc(job, offset);
    window = slice_window(job, 1);
    watch(window);
    tb_top.u_env.submit(job);
    tb_top.u_env.finish_all(400_000);
    if (!job.done) fail($sformatf("job %0d did not complete", job.tag()));
    else check_slice_tail(job, job.model_result.bytes.size());
    check(window.beats != 0, $sformatf("%s: no W beat seen", window.name));
    unwatch(window);
  endtask

  // The 522-byte slice of 260 bypass requests and an end of slice, streamed, memory
  // latency 2, every channel prompt: its 10-byte last beat is pushed while the second
  // 16-beat burst is being sent. The bins decide when the coder's bytes come out, so
  // eight value sets are coded, each as the first job after a reset.
  task automatic slice_beat_race();
    slp_job script;
    slp_tb_job job;
    bit ok;

    require(1, ok);
    if (!ok) return;
    syn_cfg = '{0, 1, 100};
    for (int rep = 0; rep < 8; rep++) begin
      mem_fixed_latency(2);
      if (rep == 0) tb_top.u_env.start();
      else fresh_engine();
      for (int attempt = 0; attempt < 20; attempt++) begin
        script = bypass_script(260);
        job = roomy_enc_job(script);
        if (job.model_result.bytes.size() == 522) break;
      end
      check(job.model_result.bytes.size() == 522, $sformatf(
            "test construction: the model codes %0d bytes, not 522", job.model_result.bytes.size()));
      clean_enc_job(job, 0);
    end
  endtask

  // response timing of the sweeps: prompt, late and gapped B, a slow parser, W and AW
  // backpressure
  function automatic void timing(int unsigned latency, int unsigned kind);
    mem_fixed_latency(latency);
    syn_cfg = '{0, 1, 100};
    case (kind % 4)
      1: begin
        mem_cfg.wr_lat_max = 4 * latency + 8;
        mem_cfg.b_gap_pct  = 30;
      end
      2: syn_cfg.rsp_ready_pct = 50;
      3: begin
        mem_cfg.w_ready_pct  = 80;
        mem_cfg.aw_ready_pct = 80;
      end
      default: ;
    endcase
  endfunction

  // The slice length runs over every residue modulo a 16-beat burst: 2 bytes per
  // request, latencies 1 and 3 on even request counts and 2 and 4 on odd ones, with
  // an 8-bin tail request on latencies 3 and 4. Each job starts at a 4 KB boundary.
  // Then jobs at random beat and byte offsets with random lengths.
  task automatic slice_beat_sweep();
    slp_tb_job job;
    int unsigned count;
    int unsigned tail;
    bit ok;

    require(1, ok);
    if (!ok) return;
    tb_top.u_env.start();
    for (int unsigned latency = 1; latency <= 4; latency++) begin
      for (int unsigned i = 0; i < 64; i++) begin
        timing(latency, i);
        count = 100 + 2 * i + (latency + 1) % 2;
        tail  = (latency >= 3) ? 8 : 0;
        job   = roomy_enc_job(bypass_script(count, tail));
        clean_enc_job(job, 0);
      end
      note($sformatf("sweep at latency %0d done, %0d errors", latency, errors));
    end
    for (int unsigned i = 0; i < 32; i++) begin
      timing(gen().range(1, 4), i);
      job = roomy_enc_job(bypass_script(gen().range(20, 300), gen().range(0, 15)));
      clean_enc_job(job, BeatBytes * gen().range(0, 255) + gen().range(0, 15));
    end
    throughput_jobs(16);
  endtask

  // the throughput workload, H.265 16x16 and 32x32 blocks at 100 cycles of memory
  // latency, queued back to back
  task automatic throughput_jobs(int unsigned count);
    slp_tb_job jobs[$];
    out_window watched[$];
    mem_fixed_latency(100);
    syn_cfg = '{0, 1, 100};
    for (int unsigned i = 0; i < count; i++) begin
      jobs.push_back(roomy_enc_job(gen().hevc_throughput_job(gen().range(6, 20))));
      place_enc(jobs[i], (i % 2) ? 0 : BeatBytes * gen().range(0, 255) + gen().range(0, 15));
      watched.push_back(slice_window(jobs[i], 1));
      watch(watched[i]);
      tb_top.u_env.submit(jobs[i]);
    end
    tb_top.u_env.finish_all(2_000_000);
    foreach (jobs[i]) begin
      if (!jobs[i].done) fail($sformatf("job %0d did not complete", jobs[i].tag()));
      else check_slice_tail(jobs[i], jobs[i].model_result.bytes.size());
      unwatch(watched[i]);
    end
  endtask

  // A job that the host or the watchdog ends: every byte that it writes below the
  // count it reports as produced is the model's, and its responses run exact until
  // the first aborted one. Bytes held in the engine at the end may be dropped, so
  // the count is not required to be in memory.
  function automatic void check_ended(slp_tb_job job, out_window window, slp_err_e code);
    string where;
    where = $sformatf("job %0d", job.tag());
    if (!job.done) begin
      fail($sformatf("%s did not complete", where));
      return;
    end
    note($sformatf(
         "%s ended %s: %s", where, aborted_in_burst ? "with a slice burst half sent" : "between bursts",
         cmpl_image(
             job.got
         )
         ));
    if (job.got.code == ErrNone) begin
      // the end came after the job had ended by itself
      job.check_mode = JobExact;
      tb_top.u_env.check_job(job);
      check(window.first_bad < 0, $sformatf(
            "%s: slice byte %0d sent wrong in a job that completed", where, window.first_bad));
      check_slice_tail(job, job.model_result.bytes.size());
      return;
    end
    if (job.got.code != code) begin
      fail($sformatf("%s: %s, expected code %s", where, cmpl_image(job.got), err_name(code)));
      return;
    end
    check(job.got.flags[4:0] == 5'b00001, $sformatf("%s: flags %05b", where, job.got.flags[4:0]));
    check(job.got.stream_bytes <= job.model_result.bytes.size(), $sformatf(
          "%s: %0d bytes produced, the whole slice has %0d",
          where,
          job.got.stream_bytes,
          job.model_result.bytes.size()
          ));
    check(window.first_bad < 0 || window.first_bad >= job.got.stream_bytes, $sformatf(
          "%s: slice byte %0d sent wrong, below the %0d bytes produced",
          where,
          window.first_bad,
          job.got.stream_bytes
          ));
    if (aborted_in_burst) ends_in_burst++;
  endfunction

  // a job played with prefix checks: exact until aborted, then aborted
  function automatic void queue_prefix(slp_tb_job job, int unsigned first, int unsigned last);
    slp_syn_item_t item;
    for (int unsigned i = first; i <= last && i < job.script.items.size(); i++) begin
      item.req = job.script.items[i].req;
      item.rsp = job.model_result.rsp[i];
      item.job_tag = job.tag();
      item.index = i;
      item.mode = RspPrefix;
      tb_top.u_syn.push(item);
    end
  endfunction

  // wait for the start of an output burst, at most limit cycles
  task automatic until_burst(input int unsigned limit, output bit hit);
    hit = 0;
    for (int unsigned waited = 0; waited < limit; waited++) begin
      @(posedge tb_top.clk_i);
      if (output_burst_open && w_index == 1) begin
        hit = 1;
        return;
      end
    end
  endtask

  // CTRL.ABORT lands a few cycles into a slice burst of a streamed bypass job, at a
  // swept delay, with the W channel prompt or throttled. Then the watchdog ends H.265
  // 16x16 and 32x32 jobs at swept budgets. A clean job must code exactly after each.
  task automatic slice_burst_abort();
    slp_tb_job job;
    out_window window;
    int unsigned budget;
    int unsigned ended;
    bit hit;
    bit ok;

    require(1, ok);
    if (!ok) return;
    tb_top.u_env.start();
    ended = 0;
    for (int unsigned rep = 0; rep < 32; rep++) begin
      timing(1 + (rep / 4) % 4, 0);
      if (rep >= 16) mem_cfg.w_ready_pct = 40;
      job = roomy_enc_job(bypass_script(gen().range(300, 560), gen().range(0, 15)));
      job.check_mode = JobLenient;
      job.play = 0;
      place_enc(job, (rep % 4 >= 2) ? BeatBytes * gen().range(0, 255) + gen().range(0, 15) : 0);
      window = slice_window(job, 0);
      watch(window);
      tb_top.u_env.submit(job);
      queue_prefix(job, 0, job.script.items.size() - 1);

      // the abort is written a swept number of cycles after the first W beat of the
      // first or second burst
      aborted_in_burst = 0;
      repeat (1 + rep % 2) until_burst(20000, hit);
      tb_top.u_env.cycles(rep % 16);
      tb_top.u_env.set_ctrl(32'(1) << CtrlAbort);
      if (!hit) note($sformatf("abort %0d: no slice burst seen before it", rep));
      tb_top.u_env.finish_all();
      check_ended(job, window, ErrHostAbort);
      if (job.got.code != ErrNone) ended++;
      unwatch(window);

      job = roomy_enc_job((rep % 2) ? bypass_script(gen().range(20, 300)) : gen().random_job());
      clean_enc_job(job, (rep % 4) * BeatBytes);
    end
    check(ended >= 24, $sformatf("only %0d of 32 host aborts ended their job", ended));

    ended = 0;
    for (int unsigned rep = 0; rep < 16; rep++) begin
      timing(1 + rep % 4, 0);
      if (rep % 2 == 1) mem_cfg.w_ready_pct = 40;
      if (rep % 4 == 3) mem_fixed_latency(100);
      budget = gen().range(100, 1500);
      tb_top.u_env.reg_write(RegWdogBase, budget);
      tb_top.u_env.reg_write(RegWdogPerByte, 0);
      tb_top.u_env.reg_write(RegWdogPerBlock, 0);
      job = roomy_enc_job(gen().hevc_throughput_job(8));
      job.check_mode = JobLenient;
      job.play = 0;
      place_enc(job, (rep % 2) ? 0 : BeatBytes * gen().range(0, 255) + gen().range(0, 15));
      window = slice_window(job, 0);
      watch(window);
      aborted_in_burst = 0;
      tb_top.u_env.submit(job);
      queue_prefix(job, 0, job.script.items.size() - 1);
      tb_top.u_env.finish_all();
      check_ended(job, window, ErrWatchdog);
      if (job.got.code != ErrNone) ended++;
      unwatch(window);

      tb_top.u_env.reg_write(RegWdogBase, WdogBaseReset);
      tb_top.u_env.reg_write(RegWdogPerByte, WdogPerByteReset);
      tb_top.u_env.reg_write(RegWdogPerBlock, WdogPerBlockReset);
      job = roomy_enc_job(gen().hevc_throughput_job(gen().range(1, 4)));
      clean_enc_job(job, (rep % 4) * BeatBytes);
    end
    check(ended >= 10, $sformatf("only %0d of 16 watchdog budgets ended their job", ended));
    check(ends_in_burst >= 8, $sformatf(
          "only %0d jobs ended while a slice burst was being sent", ends_in_burst));
  endtask

  function automatic bit taken(int unsigned list[$], int unsigned value);
    foreach (list[i]) if (list[i] == value) return 1;
    return 0;
  endfunction

  // an H.265 block with exactly count listed sub-blocks
  function automatic slp_block block_of(int unsigned log2_size, int unsigned count,
                                        int unsigned tag);
    slp_block blk;
    int unsigned width;
    int unsigned picked[$];
    int unsigned sb;
    int value;
    blk   = slp_block::hevc(log2_size, 0, 0, 0, tag);
    width = 1 << (log2_size - 2);
    while (picked.size() < count) begin
      sb = gen().below(width * width);
      if (taken(picked, sb)) continue;
      picked.push_back(sb);
      for (int unsigned k = 0; k < 16; k++) begin
        if (k != 0 && !gen().chance(30)) continue;
        value = int'(gen().range(1, 20));
        blk.set((sb % width) * 4 + k % 4, (sb / width) * 4 + k / 4, gen().chance(50) ? -value : value);
      end
    end
    return blk;
  endfunction

  // the smallest H.265 block size that lists count sub-blocks
  function automatic int unsigned size_for(int unsigned count);
    if (count <= 1) return gen().range(2, 3);
    if (count <= 4) return 3;
    if (count <= 16) return 4;
    return 5;
  endfunction

  // An H.265 job whose records are exactly beats long (at least 6): blocks of 1 + 2s
  // beats, with a cbf bin before each and a snapshot among them when asked.
  function automatic slp_job record_script(int unsigned beats, bit snapshot);
    slp_job script;
    int unsigned left;
    int unsigned count;
    int unsigned tag;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 34));
    script.add_begin();
    left = beats;
    tag  = 0;
    while (left != 0) begin
      if (left % 2 == 1 && left <= 65) count = (left - 1) / 2;
      else if (left <= 68) count = 1;
      else count = gen().range(1, 16);
      script.add_regular(HevcCbfLuma + gen().below(2), 1);
      script.add_residual(block_of(size_for(count), count, tag++));
      left -= 1 + SbBeats * count;
      if (snapshot && tag == 1) begin
        script.save_wpp = 1;
        script.add_snapshot(SnapWpp);
      end
    end
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // The record stream runs over every length from 18 to 49 beats at each latency, so
  // its last beat meets every position in a 16-beat burst, under the four response
  // timings; every fourth job also writes a saved set. Each job is checked beat by
  // beat and exactly by the scoreboard.
  task automatic record_beat_sweep();
    slp_tb_job job;
    out_window window;
    bit ok;

    require(0, ok);
    if (!ok) return;
    tb_top.u_env.start();
    for (int unsigned latency = 1; latency <= 4; latency++) begin
      for (int unsigned i = 0; i < 32; i++) begin
        timing(latency, i + latency);
        job = tb_top.u_env.make_job(record_script(18 + i, i % 4 == 3));
        check(job.model_result.err == ErrNone && job.model_result.records.size() == 18 + i,
              $sformatf(
              "test construction: job %0d has %0d record beats (%s), not %0d",
              job.tag(),
              job.model_result.records.size(),
              err_name(
                  job.model_result.err
              ),
              18 + i
              ));
        tb_top.u_env.place(job);
        window = record_window(job, job.model_result.records, 0);
        watch(window);
        tb_top.u_env.submit(job);
        tb_top.u_env.finish_all(400_000);
        check(window.beats == job.model_result.records.size(), $sformatf(
              "%s: %0d beats sent, expected %0d",
              window.name,
              window.beats,
              job.model_result.records.size()
              ));
        unwatch(window);
      end
      note($sformatf("sweep at latency %0d done, %0d errors", latency, errors));
    end
  endtask

  // Every response is checked for its exact status, and for its value, cbf and
  // sub-block count unless aborted, since an aborted request returns no result. In
  // lockstep the parser holds every request until the response to the one before.
  task automatic play(slp_tb_job job, bit lockstep);
    tb_top.u_env.play_checked(job, job.model_result.rsp, lockstep);
  endtask

  // a count of the completion record between the model's at the last block answered
  // RspOk and its count for the whole failing block (or, with requests streamed, for
  // the whole job without a capacity), because the engine may find the overflow
  // before the block's last bin and may have begun the next request
  // Checks of a decoder job whose records overflow, from the model: the response of
  // every request (played exact), the code and flags, the block count, word 3 and the
  // records of every block answered RspOk, and the other counts within bounds.
  function automatic void check_overflow(slp_tb_job job, bit lockstep);
    slp_job cut;
    slp_job whole;
    slp_result prior;
    slp_result upper;
    slp_result exp;
    string where;

    where = $sformatf("job %0d (capacity %0d, %s)", job.tag(), job.record_len,
                      lockstep ? "lockstep" : "streamed");
    exp = job.model_result;
    if (!job.done) begin
      fail($sformatf("%s did not complete", where));
      return;
    end
    if (job.got.code != exp.err || job.got.flags[4:0] != exp.cmpl(job.tag()).flags[4:0]) begin
      fail($sformatf("%s: %s, expected code %s flags %05b", where, cmpl_image(job.got), err_name(
           exp.err), exp.cmpl(job.tag()).flags[4:0]));
      return;
    end

    // the model at the request that failed, and its bound above
    cut = job.script.first_items(exp.err_item);
    cut.record_capacity = 0;
    prior = tb_top.u_env.scratch.decode(cut, job.slice_bytes);
    if (lockstep) begin
      upper = exp;
    end else begin
      whole = job.script.copy();
      whole.record_capacity = 0;
      upper = tb_top.u_env.scratch.decode(whole, job.slice_bytes);
    end

    tb_top.u_env.check_count(where, "blocks", job.got.blocks, exp.block_count);
    tb_top.u_env.check_within(where, "regular bins", job.got.regular_bins,
                              prior.regular_bins, upper.regular_bins);
    tb_top.u_env.check_within(where, "bypass bins", job.got.bypass_bins, prior.bypass_bins,
                              upper.bypass_bins);
    tb_top.u_env.check_within(where, "terminate bins", job.got.term_bins, prior.term_bins,
                              upper.term_bins);
    tb_top.u_env.check_within(where, "stream bytes", job.got.stream_bytes,
                              prior.stream_bytes, upper.stream_bytes);
    tb_top.u_env.check_within(where, "error position", job.got.err_pos, prior.stream_bytes,
                              upper.stream_bytes);

    // word 3 counts the answered blocks, or also a header slot and the sub-block beats
    // of the open block, within the capacity
    tb_top.u_env.check_failed_records(where, job, exp.records, job.record_len);
  endfunction

  // one decoder job at a record capacity, played in lockstep or streamed
  task automatic overflow_job(slp_job script, int unsigned capacity, bit lockstep,
                              output slp_tb_job job);
    out_window window;
    slp_job copy;
    copy = script.copy();
    copy.tag = 0;
    copy.record_capacity = capacity;
    tb_top.u_env.tag_script(copy);
    job = tb_top.u_env.dec_job(copy);
    job.play = 0;
    if (job.model_result.err == ErrNone) job.check_mode = JobExact;
    tb_top.u_env.place(job);
    window = record_window(job, job.model_result.records, job.model_result.err != ErrNone);
    watch(window);
    tb_top.u_env.submit(job);
    play(job, lockstep);
    tb_top.u_env.finish_all(400_000);
    note($sformatf(
         "job %0d capacity %0d %s: model %s after request %0d with %0d record bytes, seen %s",
         job.tag(),
         capacity,
         lockstep ? "lockstep" : "streamed",
         err_name(
             job.model_result.err
         ),
         job.model_result.err_item,
         job.model_result.record_bytes,
         cmpl_image(
             job.got
         )
         ));
    if (job.model_result.err != ErrNone) check_overflow(job, lockstep);
    else if (!job.done) fail($sformatf("job %0d did not complete", job.tag()));
    unwatch(window);
  endtask

  // fault case: an 8x8 block of 48 record bytes, a 16x16 block of 144, a regular bin
  // and an end of slice, at capacities 176 and 160
  function automatic slp_job fit_script();
    slp_job script;
    slp_block blk;
    script = new(StdHevc, 0, 26);
    script.add_begin();
    blk = slp_block::hevc(3, 0, 0, 0, 0);
    blk.set(gen().range(0, 7), gen().range(0, 7), 3);
    script.add_residual(blk);
    script.add_residual(block_of(4, 4, 1));
    script.add_regular(HevcSplitCu, 1);
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // The walk of the last sub-block decides how late its beats come, so eight value
  // sets are played at each capacity, with the clean job at 192 bytes after each.
  task automatic record_overflow_fit();
    slp_job script;
    slp_tb_job job;
    slp_tb_job clean;
    int unsigned capacities[2] = '{176, 160};
    bit ok;

    require(0, ok);
    if (!ok) return;
    tb_top.u_env.start();
    mem_fixed_latency(4);
    syn_cfg = '{0, 1, 100};
    for (int rep = 0; rep < 8; rep++) begin
      foreach (capacities[c]) begin
        script = fit_script();
        overflow_job(script, capacities[c], 1, job);
        check(job.model_result.err == ErrRecordOverflow &&
                  job.model_result.rsp[2].status == RspAborted, $sformatf(
              "test construction: the model gives %s at capacity %0d",
              err_name(
                  job.model_result.err
              ),
              capacities[c]
              ));
        overflow_job(script, 192, 1, clean);
        check(clean.model_result.err == ErrNone && clean.model_result.records.size() == 12,
              $sformatf(
              "test construction: %0d record beats, expected 12", clean.model_result.records.size()));
      end
    end
  endtask

  // H.265: a one-sub-block block, the target block, a regular bin and a 4x4 block
  function automatic slp_job hevc_fit_script(int unsigned log2_size, int unsigned count);
    slp_job script;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 34));
    script.add_begin();
    script.add_regular(HevcCbfLuma, 1);
    script.add_residual(block_of(gen().range(2, 3), 1, 0));
    script.add_regular(HevcCbfLuma, 1);
    script.add_residual(block_of(log2_size, count, 1));
    script.add_regular(HevcSplitCu, gen().chance(50));
    script.add_regular(HevcCbfLuma, 1);
    script.add_residual(block_of(2, 1, 2));
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // H.264: eight 4x4 luma blocks of one intra macroblock, the third one empty
  function automatic slp_job avc_fit_script();
    slp_job script;
    slp_unit_t unit;
    slp_block blk;
    script = new(StdAvc, gen().range(0, 3), gen().range(20, 34));
    script.add_begin();
    unit = '0;
    unit.intra = 1;
    unit.cbp = 6'h03;
    script.add_unit(unit);
    for (int unsigned b = 0; b < 8; b++) begin
      blk = slp_block::avc(2, b, 0, b);
      if (b != 2) blk.coef[avc_scan(0, gen().below(16))] = gen().chance(50) ? -2 : 1;
      script.add_residual(blk);
    end
    script.add_terminate(TermEndOfSlice, 1);
    return script;
  endfunction

  // H.265 target blocks of 4x4 to 32x32 and every H.264 block: each capacity from the
  // target's header slot to one beat past its fit point, in lockstep and streamed
  task automatic record_overflow_sweep();
    slp_job scripts[$];
    slp_tb_job job;
    slp_tb_job clean;
    int unsigned sizes[5] = '{2, 3, 4, 5, 5};
    int unsigned counts[5] = '{1, 3, 7, 12, 3};
    int unsigned fit;
    int unsigned start;
    int unsigned overflows;
    bit ok;

    require(0, ok);
    if (!ok) return;
    tb_top.u_env.start();
    foreach (sizes[k]) scripts.push_back(hevc_fit_script(sizes[k], counts[k]));
    scripts.push_back(avc_fit_script());
    scripts.push_back(avc_fit_script());
    overflows = 0;
    foreach (scripts[k]) begin
      mem_fixed_latency(1 + k % 4);
      syn_cfg = '{0, 1, 100};
      overflow_job(scripts[k], 0, 0, clean);
      // the target block: the second residual of the H.265 jobs, each H.264 block
      if (scripts[k].standard == StdHevc) begin
        fit = BeatBytes * (3 + 1 + SbBeats * counts[k]);
        start = BeatBytes * 3;
      end else begin
        fit = BeatBytes * clean.model_result.records.size();
        start = BeatBytes;
      end
      for (int unsigned capacity = start; capacity <= fit + BeatBytes; capacity += BeatBytes) begin
        for (int mode = 0; mode < 2; mode++) begin
          overflow_job(scripts[k], capacity, mode == 0, job);
          if (job.model_result.err == ErrRecordOverflow) overflows++;
        end
      end
    end
    note($sformatf("%0d jobs overflowed their record capacity", overflows));
    check(overflows >= 40, $sformatf("only %0d jobs overflowed", overflows));
  endtask

endmodule
