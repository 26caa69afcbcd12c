module slp_test_repair_range;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  localparam int unsigned MemLatency = 3;
  localparam int unsigned RandomJobs = 32;

  // slow record writes of the random test
  localparam int unsigned SlowWriteMin = 60;
  localparam int unsigned SlowWriteMax = 120;
  localparam int unsigned WreadyMin = 30;
  localparam int unsigned WreadyMax = 70;
  localparam int unsigned WreadyPeriod = 200;

  // Levels just past the 16-bit range. Their remaining level is at most 32769, which
  // every Rice parameter codes with a legal prefix.
  localparam int unsigned RangeMin = 32769;
  localparam int unsigned RangeMax = 32770;

  // escape codes longer than the standards allow, in H.265 at any Rice parameter
  localparam int unsigned EscapeLong = 2_000_000;
  localparam int unsigned AvcEscapeLong = 70_000;

  localparam byte unsigned SetFill = 8'hA5;

  // One failing decoder job and its outcome. An H.265 level out of range is judged on
  // the last bin of its sub-block, so the data may run out in the bins between the
  // level and that bin, and the job then ends with ErrSliceUnderrun.
  class range_case;
    string name;
    slp_tb_job job;
    slp_err_e code;
    int unsigned err_pos;
    int unsigned open_bytes;
    bit late_underrun;
    longint unsigned quiet_set;
  endclass

  // where the fault of a script lies and what the model makes of the whole slice
  class fault_info;
    int unsigned block;
    int unsigned item;
    int unsigned at;
    slp_err_e model_err;
    int unsigned fail_bit;
    int unsigned tail_bins;
    int unsigned open_bytes;
  endclass

  range_case cases[$];
  int unsigned job_count;
  int unsigned late_seen;
  int unsigned range_seen;
  int unsigned prefix_seen;
  slp_rng wready_rng;
  bit vary_wready;

  task automatic run(input string name, output bit found);
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 0;
    found = 1;
    case (name)
      "range_order_cut": range_order_cut();
      "range_order_random": range_order_random();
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

  // requests back to back and responses taken at once
  task automatic stream_start();
    cases.delete();
    late_seen = 0;
    range_seen = 0;
    prefix_seen = 0;
    mem_fixed_latency(MemLatency);
    syn_cfg = '{gap_pct: 0, gap_max: 0, rsp_ready_pct: 100};
    tb_top.u_env.start();
  endtask

  task automatic slow_writes(bit on);
    if (on) begin
      mem_cfg.wr_lat_min = SlowWriteMin;
      mem_cfg.wr_lat_max = SlowWriteMax;
      vary_wready = 1;
      fork
        while (vary_wready) begin
          mem_cfg.w_ready_pct = wready_rng.range(WreadyMin, WreadyMax);
          tb_top.u_env.cycles(WreadyPeriod);
        end
      join_none
    end else begin
      vary_wready = 0;
      mem_fixed_latency(MemLatency);
    end
  endtask

  // block geometry
  function automatic int unsigned sub_block_of(slp_block blk, int unsigned at);
    int unsigned sb_scan[$];
    int unsigned sb_side;
    int unsigned sb_pos;
    sb_side = blk.side() / 4;
    sb_pos = ((at / blk.side()) / 4) * sb_side + (at % blk.side()) / 4;
    hevc_scan(blk.log2_size - 2, blk.scan_idx, sb_scan);
    foreach (sb_scan[s]) if (sb_scan[s] == sb_pos) return s;
    return 0;
  endfunction

  // raster positions of a sub-block, scan position 15 first
  function automatic void sub_block_positions(slp_block blk, int unsigned sb,
                                              output int unsigned where[$]);
    int unsigned sb_scan[$];
    int unsigned in_scan[$];
    int unsigned sb_side;
    where.delete();
    sb_side = blk.side() / 4;
    hevc_scan(blk.log2_size - 2, blk.scan_idx, sb_scan);
    hevc_scan(2, blk.scan_idx, in_scan);
    for (int p = 15; p >= 0; p--)
    where.push_back(((sb_scan[sb] / sb_side) * 4 + in_scan[p] / 4) * blk.side() +
                    (sb_scan[sb] % sb_side) * 4 + in_scan[p] % 4);
  endfunction

  function automatic bit sub_block_coded(slp_block blk, int unsigned sb);
    int unsigned where[$];
    sub_block_positions(blk, sb, where);
    foreach (where[i]) if (blk.coef[where[i]] != 0) return 1;
    return 0;
  endfunction

  // listed sub-blocks in decoding order, from the last one down to sub-block sb
  function automatic int unsigned listed_through(slp_block blk, int unsigned sb);
    int unsigned count;
    count = 0;
    for (int s = (1 << (2 * (blk.log2_size - 2))) - 1; s >= int'(sb); s--)
    if (sub_block_coded(blk, s)) count++;
    return count;
  endfunction

  // The remaining levels of a sub-block follow its signs, so every bin after the
  // remaining level at raster position at, up to the end of its sub-block, is a bypass
  // bin of a later remaining level. Returns their count, and the Rice parameter and
  // value of the remaining level at the position.
  function automatic int unsigned tail_bins(slp_block blk, int unsigned at,
                                            output int unsigned rice_at,
                                            output int unsigned rem_at);
    int unsigned where[$];
    int unsigned mags[$];
    int unsigned spots[$];
    int first_gt1;
    int unsigned base;
    int unsigned limit;
    int unsigned rice;
    int unsigned after;
    bit seen;

    sub_block_positions(blk, sub_block_of(blk, at), where);
    foreach (where[i]) begin
      if (blk.coef[where[i]] == 0) continue;
      mags.push_back((blk.coef[where[i]] < 0) ? -blk.coef[where[i]] : blk.coef[where[i]]);
      spots.push_back(where[i]);
    end
    first_gt1 = -1;
    for (int k = 0; k < mags.size() && k < 8; k++)
    if (mags[k] > 1) begin
      first_gt1 = k;
      break;
    end

    rice = 0;
    after = 0;
    seen = 0;
    rice_at = 0;
    rem_at = 0;
    foreach (mags[k]) begin
      if (k < 8) begin
        base  = 1 + ((mags[k] > 1) ? 1 : 0) + ((k == first_gt1 && mags[k] > 2) ? 1 : 0);
        limit = (k == first_gt1) ? 3 : 2;
      end else begin
        base  = 1;
        limit = 1;
      end
      if (base != limit) continue;
      if (seen) after += hevc_remaining_bins(mags[k] - base, rice).len();
      if (spots[k] == at) begin
        seen = 1;
        rice_at = rice;
        rem_at = mags[k] - base;
      end
      if (mags[k] > 3 * (1 << rice) && rice < 4) rice++;
    end
    return after;
  endfunction

  // the smallest remaining level coded with as many bins as value
  function automatic int unsigned same_length_floor(int unsigned value, int unsigned rice);
    int unsigned rest;
    int unsigned floor;
    int unsigned k;
    if ((value >> rice) < 4) return (value >> rice) << rice;
    rest = value - (4 << rice);
    floor = 4 << rice;
    k = rice + 1;
    while (rest >= (1 << k)) begin
      rest -= 1 << k;
      floor += 1 << k;
      k++;
    end
    return floor;
  endfunction

  // escaped bytes that hold the first bits rbsp bits of a slice
  function automatic int unsigned bytes_for(slp_job script, byte unsigned bytes[$],
                                            int unsigned bits);
    byte unsigned rbsp[$];
    int unsigned nal_index[$];
    ep_remove(bytes, script.zero_prefix, rbsp, nal_index);
    return slp_model::consumed(bits, nal_index, bytes.size());
  endfunction

  function automatic int unsigned rbsp_bits(slp_job script, byte unsigned bytes[$]);
    byte unsigned rbsp[$];
    int unsigned nal_index[$];
    ep_remove(bytes, script.zero_prefix, rbsp, nal_index);
    return 8 * rbsp.size();
  endfunction

  // The model's error in the whole slice must be the fault at raster position at of
  // the given block. The bins from the failing step to the end of the level's
  // sub-block (H.265) or block (H.264, whose level is the last one decoded) follow.
  function automatic fault_info analyse(slp_job script, byte unsigned bytes[$],
                                        int unsigned block, int unsigned at);
    fault_info info;
    slp_result res;
    slp_block blk;
    int unsigned rice;
    int unsigned rem;
    int unsigned abs_value;

    res = tb_top.u_env.scratch.decode(script, bytes);
    if (res.err != ErrLevelRange && res.err != ErrEgkPrefix) return null;
    if (res.err_block != int'(block)) return null;
    info = new();
    info.block = block;
    info.item = script.residual_item(block);
    info.at = at;
    info.model_err = res.err;
    info.fail_bit = res.err_bit;
    blk = script.items[info.item].blk;
    if (script.standard == StdHevc) begin
      info.tail_bins = tail_bins(blk, at, rice, rem);
      if (res.err == ErrEgkPrefix)
        info.tail_bins += hevc_remaining_bins(rem, rice).len() - (HevcRemPrefixMax + 1);

      // the model fails a level out of range at the last bin of its sub-block, and the
      // cuts are placed from the bin that completes the level
      if (res.err == ErrLevelRange) info.fail_bit = res.err_bit - info.tail_bins;
      info.open_bytes = BeatBytes * (1 + SbBeats * listed_through(blk, sub_block_of(blk, at)));
    end else begin
      abs_value = (blk.coef[at] < 0) ? -blk.coef[at] : blk.coef[at];
      info.tail_bins = 0;
      if (res.err == ErrEgkPrefix)
        info.tail_bins = eg_bins(abs_value - 15, 0).len() - (AvcEg0PrefixMax + 1) + 1;
      info.open_bytes = BeatBytes * (1 + SbBeats);
    end
    return info;
  endfunction

  // The job on the first length bytes of the slice; the model's outcome must match the cut.
  function automatic range_case make_case(string name, slp_job script, byte unsigned bytes[$],
                                          fault_info info, int unsigned length);
    range_case c;
    slp_result res;
    byte unsigned cut[$];
    int unsigned end_bit;
    int unsigned total;
    slp_err_e exp_err;
    int unsigned exp_bit;

    cut = bytes[0:length-1];
    c = new();
    c.job = tb_top.u_env.dec_job_bytes(script, cut);
    res = c.job.model_result;
    c.name = $sformatf("%s job %0d", name, c.job.tag());

    // An H.265 level out of range fails at the end of its sub-block, so a cut inside the
    // sub-block's remaining bins is an underrun (interface specification, word 1).
    exp_err = info.model_err;
    exp_bit = info.fail_bit;
    if (script.standard == StdHevc && info.model_err == ErrLevelRange) begin
      end_bit = info.fail_bit + info.tail_bins;
      total = rbsp_bits(script, cut);
      if (end_bit > total) begin
        exp_err = ErrSliceUnderrun;
        exp_bit = total;
        c.late_underrun = 1;
      end else begin
        exp_bit = end_bit;
      end
    end
    check(res.err == exp_err && (c.late_underrun || res.err_bit == exp_bit) &&
              res.block_count == info.block + 1, $sformatf(
          "test construction: %s decodes to %s at bit %0d in block count %0d once cut to %0d bytes, not %s at bit %0d in count %0d",
          c.name,
          err_name(
              res.err
          ),
          res.err_bit,
          res.block_count,
          length,
          err_name(
              exp_err
          ),
          exp_bit,
          info.block + 1
          ));

    c.code = res.err;
    c.err_pos = res.err_pos;
    c.open_bytes = info.open_bytes;
    if (c.late_underrun) begin
      check(c.err_pos == bytes_for(script, cut, exp_bit), $sformatf(
            "test construction: %s underruns at byte %0d in the model, not at the slice end %0d",
            c.name, c.err_pos, bytes_for(script, cut, exp_bit)));
      late_seen++;
    end else if (script.standard == StdHevc && res.err == ErrLevelRange) begin
      range_seen++;
    end else if (res.err == ErrEgkPrefix) begin
      prefix_seen++;
    end else begin
      range_seen++;
    end
    c.job.check_mode = JobCode;
    c.job.expect_code = c.code;
    c.job.play = 0;
    if (c.late_underrun && $test$plusargs("DUMP")) describe(c);
    return c;
  endfunction

  // the failing job with every response checked, then a clean job
  task automatic submit_case(range_case c);
    if (c.quiet_set != 0) tb_top.u_mem.fill(c.quiet_set, SnapBytes, SetFill);
    tb_top.u_env.submit(c.job);
    tb_top.u_env.play_checked(c.job, c.job.model_result.rsp);
    cases.push_back(c);
    tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
  endtask

  // the job's requests and slice, for the log
  function automatic void describe(range_case c);
    slp_job script;
    slp_block blk;
    string text;
    script = c.job.script;
    note($sformatf(
         "  %s: %s init type %0d QP %0d sign hiding %0d zero prefix %0d, slice %0d bytes at %h, records at %h, expected %s at byte %0d",
         c.name, script.standard.name(), script.init_type, script.slice_qp, script.sign_hiding,
         script.zero_prefix, c.job.slice_len, c.job.slice_addr, c.job.record_addr,
         err_name(c.code), c.err_pos));
    foreach (script.items[i]) begin
      blk = script.items[i].blk;
      text = $sformatf("  request %0d: %s, response %s", i,
                       tb_top.u_syn.req_image(script.items[i].req),
                       c.job.model_result.rsp[i].status.name());
      if (blk != null && blk.standard == StdHevc)
        text = {text, $sformatf(" (%0dx%0d scan %0d c_idx %0d, %0d coefficients, %0d sub-blocks)",
                                blk.side(), blk.side(), blk.scan_idx, blk.c_idx,
                                blk.nonzero_count(), slp_model::popcount(blk.bitmap()))};
      else if (blk != null)
        text = {text, $sformatf(" (category %0d block %0d, %0d coefficients)", blk.cat,
                                blk.blk_idx, blk.nonzero_count())};
      note(text);
    end
    if ($test$plusargs("DUMP")) begin
      foreach (script.items[i]) begin
        if (script.items[i].blk != null) note({"  block:\n", script.items[i].blk.image()});
        else if (script.items[i].req.op inside {SynRegular, SynBypass, SynTerminate})
          note($sformatf("  request %0d value %h", i, script.items[i].req.value));
      end
      text = "  slice:";
      foreach (c.job.slice_bytes[i]) text = {text, $sformatf(" %02h", c.job.slice_bytes[i])};
      note(text);
    end
  endfunction

  // Records of the blocks answered RspOk are exact. Beats of the failing block may
  // follow them up to word 3, which then counts its header slot, and nothing is
  // written past word 3.
  function automatic void check_case(range_case c);
    slp_tb_job job;
    slp_result res;
    slp_cmpl_t got;
    slp_cmpl_t exp;
    byte unsigned set_bytes[$];
    string where;
    int unsigned errors_before;

    job   = c.job;
    res   = job.model_result;
    where = c.name;
    if (!job.done) begin
      fail($sformatf("%s: no completion record", where));
      return;
    end
    got = job.got;
    exp = res.cmpl(job.tag());
    exp.code = c.code;
    errors_before = errors;
    if (got.code != exp.code || got.flags[4:0] != exp.flags[4:0])
      fail($sformatf("%s: %s, expected code %s flags %05b", where, cmpl_image(got), err_name(
                     exp.code), exp.flags[4:0]));
    tb_top.u_env.check_count(where, "error position", got.err_pos, c.err_pos);
    tb_top.u_env.check_count(where, "blocks", got.blocks, res.block_count);
    tb_top.u_env.check_failed_records(where, job, res.records, res.record_bytes + c.open_bytes);

    tb_top.u_env.host.check_sets(job, exp);
    if (c.quiet_set != 0) begin
      tb_top.u_mem.read_bytes(c.quiet_set, SnapBytes, set_bytes);
      foreach (set_bytes[i])
      if (set_bytes[i] != SetFill) begin
        fail($sformatf("%s: snapshot after the failing block written at %h", where, c.quiet_set));
        break;
      end
    end
    if (errors != errors_before) describe(c);
  endfunction

  task automatic finish();
    tb_top.u_env.finish_all();
    foreach (cases[i]) check_case(cases[i]);
    note($sformatf(
         "checked: %0d failing jobs, %0d ending in a level or prefix error, %0d in a prefix error, %0d cut inside the level's sub-block",
         cases.size(),
         range_seen + prefix_seen,
         prefix_seen,
         late_seen
         ));
  endtask

  // script builders
  function automatic slp_job hevc_start(bit sign_hiding);
    slp_job script;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
    script.sign_hiding = sign_hiding;
    script.zero_prefix = gen().range(0, 2);
    script.add_begin();
    gen().syntax_bins(script, HevcSaoMerge, HevcTransformSkip + 1);
    return script;
  endfunction

  function automatic slp_block any_hevc_block(int unsigned log2_size, bit sign_hiding,
                                              int unsigned qp, int unsigned blk_tag);
    int unsigned scan_idx;
    scan_idx = (log2_size <= 3) ? gen().below(3) : 0;
    return gen().hevc_block(log2_size, 0, scan_idx, 0, sign_hiding, qp, blk_tag);
  endfunction

  // one of two names, without the padding that some simulators give a conditional string
  function automatic string choice(bit first, string if_set, string if_clear);
    if (first) return if_set;
    return if_clear;
  endfunction

  // raster position of scan position p of sub-block sb
  function automatic int unsigned spot(slp_block blk, int unsigned sb, int unsigned p);
    return hevc_coef_pos(blk.log2_size, blk.scan_idx, sb, p);
  endfunction

  // A listed sub-block of the block that another listed sub-block follows in decoding
  // order, or -1 when there is none.
  function automatic int middle_sub_block(slp_block blk);
    int unsigned candidates[$];
    int unsigned count;
    count = 0;
    for (int s = (1 << (2 * (blk.log2_size - 2))) - 1; s >= 0; s--) begin
      if (!sub_block_coded(blk, s)) continue;
      if (count > 0) candidates.push_back(s);
      count++;
    end
    if (candidates.size() < 2) return -1;
    void'(candidates.pop_back());
    return int'(candidates[gen().below(candidates.size())]);
  endfunction

  // The twin of a faulty H.265 block, with the faulty level replaced by an in-range
  // level whose remaining level takes as many bins. The bins of both slices agree in
  // kind and context, so the decoder consumes the same bits up to every bin.
  function automatic slp_job in_range_twin(slp_job script, fault_info info);
    slp_job twin;
    slp_block blk;
    int unsigned rice;
    int unsigned rem;
    int unsigned magnitude;
    twin = script.copy();
    blk = twin.items[info.item].blk;
    void'(tail_bins(blk, info.at, rice, rem));
    magnitude = ((blk.coef[info.at] < 0) ? -blk.coef[info.at] : blk.coef[info.at]) - rem +
        same_length_floor(rem, rice);
    blk.coef[info.at] = (blk.coef[info.at] < 0) ? -int'(magnitude) : int'(magnitude);
    if (twin.sign_hiding) hevc_apply_sign_hiding(blk);
    return twin;
  endfunction

  // The twin, cut like the faulty slice, must fail past the faulty block, so the
  // bins after the block run out of data.
  function automatic void expect_twin_fails_later(string name, slp_job script, fault_info info,
                                                  int unsigned length);
    slp_job twin;
    byte unsigned bytes[$];
    slp_result res;
    twin = in_range_twin(script, info);
    raw_encode(twin, bytes);
    check(bytes.size() >= length, $sformatf("test construction: %s twin is shorter", name));
    if (bytes.size() < length) return;
    bytes = bytes[0:length-1];
    res = tb_top.u_env.scratch.decode(twin, bytes);
    check(res.err == ErrSliceUnderrun && res.err_item > int'(info.item), $sformatf(
          "test construction: %s, the in-range twin cut to %0d bytes gives %s at request %0d, not an underrun after request %0d",
          name,
          length,
          err_name(
              res.err
          ),
          res.err_item,
          info.item
          ));
  endfunction

  // the cut: bytes up to the failing step's end, plus extra
  function automatic int unsigned cut_after(slp_job script, byte unsigned bytes[$],
                                            fault_info info, int unsigned extra);
    int unsigned length;
    length = bytes_for(script, bytes, info.fail_bit + info.tail_bins) + extra;
    return (length > bytes.size()) ? bytes.size() : length;
  endfunction

  typedef enum int {
    AfterSecondBlock,
    AfterRegular,
    AfterSnapshot
  } follow_e;

  // An H.265 job whose block number lead holds a level out of range in its last listed
  // sub-block, after lead clean blocks; the slice ends right after that block.
  task automatic last_sub_block_case(int unsigned lead, follow_e follow, bit lowest,
                                     int unsigned extra);
    slp_job script;
    slp_block blk;
    byte unsigned bytes[$];
    fault_info info;
    range_case c;
    int unsigned at;
    string name;

    for (int tries = 0; tries < 20; tries++) begin
      script = hevc_start(gen().chance(50));
      for (int unsigned b = 0; b < lead; b++) begin
        script.add_regular(HevcCbfLuma, 1);
        script.add_residual(any_hevc_block(gen().range(2, 5), script.sign_hiding, 22, b));
      end
      blk = any_hevc_block(gen().range(2, 5), script.sign_hiding, gen().range(16, 30), lead);
      at  = spot(blk, 0, lowest ? 0 : gen().below(16));
      blk.coef[at] = gen().either_sign(gen().range(RangeMin, RangeMax));
      if (script.sign_hiding) hevc_apply_sign_hiding(blk);
      script.add_regular(HevcCbfLuma, 1);
      script.add_residual(blk);
      case (follow)
        AfterSecondBlock: begin
          script.add_residual(any_hevc_block(gen().range(2, 5), script.sign_hiding, 22, lead + 1));
          script.add_regular(HevcSplitCu, gen().chance(50));
        end
        AfterRegular: script.add_regular(HevcSplitCu + gen().below(3), gen().chance(50));
        default: begin
          script.save_wpp = 1;
          script.add_snapshot(SnapWpp);
          script.add_regular(HevcSplitCu, gen().chance(50));
        end
      endcase

      // bins that the decoder's lookahead does not already hold
      repeat (2) script.add_bypass(16, gen().below(1 << 16));
      script.add_terminate(TermEndOfSlice, 1);
      tb_top.u_env.tag_script(script);
      raw_encode(script, bytes);
      info = analyse(script, bytes, lead, at);
      if (info == null || info.model_err != ErrLevelRange) continue;
      name = $sformatf("%s after %0d clean, level %0d at %s position", follow.name(), lead,
                       blk.coef[at], choice(lowest, "the lowest", "a random"));
      expect_twin_fails_later(name, script, info, cut_after(script, bytes, info, extra));
      c = make_case(name, script, bytes, info, cut_after(script, bytes, info, extra));
      if (follow == AfterSnapshot) c.quiet_set = script.wpp_addr;
      submit_case(c);
      return;
    end
    fail($sformatf("test construction: no %s case with a level out of range in 20 tries",
                   follow.name()));
  endtask

  // A level out of range in a middle sub-block, and the next listed sub-block cut off
  // or holding a prefix longer than the standard allows.
  task automatic middle_sub_block_case(bit long_prefix);
    slp_job script;
    slp_job twin;
    slp_block blk;
    byte unsigned bytes[$];
    byte unsigned twin_bytes[$];
    fault_info info;
    range_case c;
    slp_result res;
    int sb;
    int unsigned next_sb;
    int unsigned at;
    int unsigned second;
    string name;

    for (int tries = 0; tries < 40; tries++) begin
      script = hevc_start(gen().chance(50));
      blk = any_hevc_block(gen().range(4, 5), script.sign_hiding, gen().range(4, 14), 0);
      sb = middle_sub_block(blk);
      if (sb < 0) continue;
      at = spot(blk, sb, gen().below(16));
      blk.coef[at] = gen().either_sign(gen().range(RangeMin, RangeMax));

      // the next listed sub-block in decoding order
      next_sb = sb - 1;
      while (next_sb > 0 && !sub_block_coded(blk, next_sb)) next_sb--;
      second = 0;
      if (long_prefix) begin
        // its first level in decoding order, read with cRiceParam 0
        second = spot(blk, next_sb, 15);
        blk.coef[second] = gen().either_sign(EscapeLong);
      end
      if (script.sign_hiding) hevc_apply_sign_hiding(blk);
      script.add_regular(HevcCbfLuma, 1);
      script.add_residual(blk);
      script.add_residual(any_hevc_block(2, script.sign_hiding, 22, 1));
      script.add_terminate(TermEndOfSlice, 1);
      tb_top.u_env.tag_script(script);
      raw_encode(script, bytes);
      info = analyse(script, bytes, 0, at);
      if (info == null || info.model_err != ErrLevelRange) continue;

      name = $sformatf("level %0d in sub-block %0d of a %0dx%0d block, next sub-block %s",
                       blk.coef[at], sb, blk.side(), blk.side(),
                       choice(long_prefix, "with a long prefix", "cut off"));
      if (long_prefix) begin
        // without the level out of range, the slice fails in the next sub-block
        twin = in_range_twin(script, info);
        raw_encode(twin, twin_bytes);
        res = tb_top.u_env.scratch.decode(twin, twin_bytes);
        check(res.err == ErrEgkPrefix && res.err_block == 0 && res.err_bit > info.fail_bit,
              $sformatf("test construction: %s, the in-range twin gives %s at bit %0d",
                        name, err_name(res.err), res.err_bit));
        c = make_case(name, script, bytes, info, bytes.size());
      end else begin
        c = make_case(name, script, bytes, info, cut_after(script, bytes, info, 0));
      end
      submit_case(c);
      return;
    end
    fail("test construction: no block with a middle sub-block in 40 tries");
  endtask

  // A level out of range that is not the last remaining level of its sub-block, with
  // the slice cut right after it: the data runs out before the sub-block ends.
  task automatic inside_sub_block_case();
    slp_job script;
    slp_block blk;
    byte unsigned bytes[$];
    fault_info info;
    range_case c;
    int unsigned where[$];
    int unsigned at;
    int unsigned length;
    string name;

    for (int tries = 0; tries < 40; tries++) begin
      script = hevc_start(gen().chance(50));
      blk = slp_block::hevc(2, 0, gen().below(3), 0, 0);

      // levels of 4 to 40 everywhere, the faulty one early in decoding order
      sub_block_positions(blk, 0, where);
      foreach (where[i]) blk.coef[where[i]] = gen().either_sign(gen().range(4, 40));
      at = where[gen().range(0, 9)];
      blk.coef[at] = gen().either_sign(gen().range(RangeMin, RangeMax));
      if (script.sign_hiding) hevc_apply_sign_hiding(blk);
      script.add_regular(HevcCbfLuma, 1);
      script.add_residual(blk);
      script.add_residual(any_hevc_block(gen().range(2, 4), script.sign_hiding, 22, 1));
      script.add_terminate(TermEndOfSlice, 1);
      tb_top.u_env.tag_script(script);
      raw_encode(script, bytes);
      info = analyse(script, bytes, 0, at);
      if (info == null || info.model_err != ErrLevelRange) continue;
      length = bytes_for(script, bytes, info.fail_bit);
      if (length >= bytes_for(script, bytes, info.fail_bit + info.tail_bins)) continue;
      name = $sformatf("level %0d with %0d bins of its sub-block after it, cut to %0d bytes",
                       blk.coef[at], info.tail_bins, length);
      c = make_case(name, script, bytes, info, length);
      check(c.late_underrun, $sformatf("test construction: %s is not cut inside the sub-block",
                                       name));
      submit_case(c);
      return;
    end
    fail("test construction: no sub-block cut after its level in 40 tries");
  endtask

  // A prefix longer than the standard allows in the last level of a block, then more
  // blocks. The slice ends right after the failing bin, or right after the block.
  task automatic prefix_case(slp_std_e standard, bit at_block_end, int unsigned extra);
    slp_job script;
    slp_block blk;
    slp_unit_t unit;
    byte unsigned bytes[$];
    fault_info info;
    range_case c;
    int unsigned block;
    int unsigned at;
    int unsigned length;
    string name;

    for (int tries = 0; tries < 20; tries++) begin
      if (standard == StdHevc) begin
        script = hevc_start(gen().chance(50));
        block = gen().below(2);
        for (int unsigned b = 0; b < 3; b++) begin
          blk = any_hevc_block(gen().range(2, 4), script.sign_hiding, 22, b);
          if (b == block) begin
            at = spot(blk, 0, 0);
            blk.coef[at] = gen().either_sign(EscapeLong);
            if (script.sign_hiding) hevc_apply_sign_hiding(blk);
          end
          script.add_residual(blk);
        end
      end else begin
        script = new(StdAvc, gen().range(0, 3), gen().range(20, 40));
        script.zero_prefix = gen().range(0, 2);
        script.add_begin();
        unit = '0;
        unit.mb_x = 9'(gen().below(8));
        unit.intra = 1;
        unit.cbp = 6'b000011;
        script.add_unit(unit);
        gen().syntax_bins(script, 0, 84);
        block = gen().below(6);
        for (int unsigned b = 0; b < 8; b++) begin
          blk = gen().avc_block(2, b, 0, b, 0);
          if (b == block) begin
            // scan position 0, the last level decoded
            at = avc_slot(2, 0, 0);
            blk.coef[at] = gen().either_sign(AvcEscapeLong);
          end
          script.add_residual(blk);
        end
      end
      script.add_terminate(TermEndOfSlice, 1);
      tb_top.u_env.tag_script(script);
      raw_encode(script, bytes);
      info = analyse(script, bytes, block, at);
      if (info == null || info.model_err != ErrEgkPrefix) continue;
      length = at_block_end ? cut_after(script, bytes, info, extra) :
          bytes_for(script, bytes, info.fail_bit) + extra;
      if (length > bytes.size()) length = bytes.size();
      name = $sformatf("%s prefix past the limit in block %0d, cut %0d bytes after the %s",
                       standard.name(), block, extra, choice(at_block_end, "block", "failing bin"));
      c = make_case(name, script, bytes, info, length);
      submit_case(c);
      return;
    end
    fail($sformatf("test construction: no %s prefix case in 20 tries", standard.name()));
  endtask

  // An H.264 level out of range, judged at its sign bin, with the slice cut right after
  // that bin. It is the last level of its block, or any level, with later levels of the
  // block to come.
  task automatic avc_level_case(int unsigned extra, bit last);
    slp_job script;
    slp_block blk;
    slp_unit_t unit;
    byte unsigned bytes[$];
    fault_info info;
    range_case c;
    int unsigned block;
    int unsigned at;
    int level;

    for (int tries = 0; tries < 20; tries++) begin
      script = new(StdAvc, gen().range(0, 3), gen().range(20, 40));
      script.zero_prefix = gen().range(0, 2);
      script.add_begin();
      unit = '0;
      unit.intra = 1;
      unit.cbp = 6'b000011;
      script.add_unit(unit);
      block = gen().below(6);
      for (int unsigned b = 0; b < 8; b++) begin
        blk = gen().avc_block(2, b, 0, b, 0);
        if (b == block) begin
          at = avc_slot(2, 0, last ? 0 : gen().below(16));
          level = gen().chance(30) ? 32768 : gen().either_sign(gen().range(32769, 32781));
          blk.coef[at] = level;
        end
        script.add_residual(blk);
      end
      script.add_terminate(TermEndOfSlice, 1);
      tb_top.u_env.tag_script(script);
      raw_encode(script, bytes);
      info = analyse(script, bytes, block, at);
      if (info == null || info.model_err != ErrLevelRange) continue;
      c = make_case($sformatf("H.264 level %0d at raster %0d of block %0d, cut %0d bytes after it",
                              level, at, block, extra), script, bytes, info,
                    cut_after(script, bytes, info, extra));
      submit_case(c);
      return;
    end
    fail("test construction: no H.264 level range case in 20 tries");
  endtask

  // Directed cases of the ordering of a level or prefix error against the errors of
  // the bins after it, at 3 cycles of memory latency with requests streamed.
  task automatic range_order_cut();
    bit ok;
    require_decoder(ok);
    if (!ok) return;
    stream_start();
    for (int rep = 0; rep < 4; rep++) begin
      last_sub_block_case(0, AfterSecondBlock, rep % 2 == 0, rep / 2);
      last_sub_block_case(1, AfterSecondBlock, rep % 2 == 1, 0);
      last_sub_block_case(rep % 2, AfterRegular, rep < 2, 0);
      last_sub_block_case(rep % 2, AfterSnapshot, rep >= 2, 0);
      middle_sub_block_case(0);
      middle_sub_block_case(1);
      inside_sub_block_case();
      prefix_case(StdHevc, rep % 2, rep / 2);
      prefix_case(StdAvc, rep % 2, rep / 2);
      avc_level_case(rep / 2, 1);
      avc_level_case(0, 0);
      if (tb_top.u_env.submitted - tb_top.u_env.completed > 12) tb_top.u_env.finish_all();
    end
    finish();
  endtask

  // A random H.265 job with a level out of range, or a prefix too long, at a random
  // place of a random block, cut shortly after it. Null when the model finds another
  // outcome.
  function automatic range_case random_case(int unsigned index);
    slp_job script;
    slp_block blk;
    byte unsigned bytes[$];
    fault_info info;
    int unsigned blocks;
    int unsigned block;
    int unsigned at;
    int unsigned first;
    int unsigned last;
    int unsigned length;
    int level;

    script = gen().hevc_job();
    blocks = script.block_count();
    if (blocks == 0) return null;
    block = gen().below(blocks);
    blk = script.items[script.residual_item(block)].blk;
    at = gen().below(blk.coef.size());
    case (gen().below(10))
      0, 1: level = 32768;
      8: level = gen().either_sign(gen().range(RangeMax + 1, 40_000));
      9: level = gen().either_sign(gen().range(40_000, 300_000));
      default: level = gen().either_sign(gen().range(RangeMin, RangeMax));
    endcase
    blk.coef[at] = level;
    if (script.sign_hiding) hevc_apply_sign_hiding(blk);
    tb_top.u_env.tag_script(script);
    raw_encode(script, bytes);
    info = analyse(script, bytes, block, at);
    if (info == null) return null;

    // from the byte of the failing bin to a few bytes past its sub-block
    first = bytes_for(script, bytes, info.fail_bit);
    last = bytes_for(script, bytes, info.fail_bit + info.tail_bins);
    if (last > first && gen().chance(50)) length = gen().range(first, last - 1);
    else if (gen().chance(55)) length = last;
    else length = gen().range(last + 1, last + 4);
    if (length > bytes.size()) length = bytes.size();
    return make_case($sformatf("random %0d, level %0d in block %0d", index, level, block), script,
                     bytes, info, length);
  endfunction

  // Random H.265 jobs streamed back to back, with prompt and then with slow record
  // writes, each followed by a clean job.
  task automatic range_order_random();
    int unsigned count;
    range_case c;
    bit ok;

    require_decoder(ok);
    if (!ok) return;
    wready_rng = new(test_seed ^ 64'h5A5A);
    stream_start();
    count = (job_count != 0) ? job_count : RandomJobs;
    for (int unsigned j = 0; j < count; j++) begin
      if (j == count / 2) begin
        tb_top.u_env.finish_all();
        slow_writes(1);
      end
      c = null;
      for (int tries = 0; tries < 40 && c == null; tries++) c = random_case(j);
      if (c == null) begin
        fail($sformatf("test construction: no random job %0d with a level fault in 40 tries", j));
        continue;
      end
      submit_case(c);
      if (tb_top.u_env.submitted - tb_top.u_env.completed > 12) tb_top.u_env.finish_all();
    end
    finish();
    slow_writes(0);
    check(range_seen != 0 && late_seen != 0, $sformatf(
          "cover: %0d jobs ending in a level range error, %0d cut inside the level's sub-block",
          range_seen,
          late_seen
          ));
  endtask

endmodule
