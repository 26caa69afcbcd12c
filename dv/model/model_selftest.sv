module model_selftest;
  import slp_pkg::*;
  import slp_model_pkg::*;

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;
  int unsigned jobs;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // a lone inter macroblock at the picture's left edge with every luma 8x8 coded
  function automatic slp_unit_t lone_unit();
    slp_unit_t unit;
    unit = '0;
    unit.cbp = 6'd15;
    return unit;
  endfunction

  // bins of a trace from a trace as a string
  function automatic string trace_bins(slp_bin_t trace[$], int first, int count);
    string text;
    text = "";
    for (int i = first; i < first + count && i < trace.size(); i++)
    text = {text, trace[i].value ? "1" : "0"};
    return text;
  endfunction

  // thesis tables against the model's binarizers and context selection
  task automatic thesis_checks();
    int unsigned value[$];
    string code[$];
    string sign[$];
    int level[$];
    int coef[16];
    int sig_ctx[16];
    int last_ctx[16];
    int unsigned ctx[$];
    bit mps[$];
    int unsigned p_state[$];
    slp_job job;
    slp_block blk;
    slp_model model;
    slp_result res;
    int unsigned sig_bins;
    int unsigned pos;
    string sigmap;
    string levels;
    logic [StateW-1:0] state;

    thesis_eg0_rows(value, code);
    foreach (value[i])
      check(eg_bins(value[i], 0) == code[i], $sformatf("thesis EG0 row %0d", value[i]));
    thesis_ueg0_rows(value, code);
    foreach (value[i])
      check(avc_ueg0_bins(value[i]) == code[i], $sformatf("thesis UEG0 row %0d", value[i]));

    thesis_example_levels(level, code, sign);
    levels = "";
    foreach (level[i]) begin
      check(avc_ueg0_bins((level[i] < 0 ? -level[i] : level[i]) - 1) == code[i], $sformatf(
            "thesis level row %0d", i));
      check((level[i] < 0) == (sign[i] == "1"), $sformatf("thesis sign row %0d", i));
      levels = {levels, code[i], sign[i]};
    end
    check(levels == thesis_example_level_bins(), "thesis level string");

    // the worked block through the H.264 walk as category 2, frame scan
    thesis_example_block(coef);
    blk = slp_block::avc(2, 0);
    foreach (coef[i]) blk.coef[i] = coef[i];
    job = new(StdAvc, 0, ThesisInitQp, 7);
    job.add_begin();
    job.add_unit(lone_unit());
    job.add_residual(blk);
    job.add_terminate(TermMustEnd, 1);
    model = new();
    model.keep_trace = 1;
    res = model.encode(job);
    check(res.ok(), "thesis example encodes");
    check(res.bin_trace[0].value == 1 && 32'(res.bin_trace[0].ctx) == AvcCbfOffset + 8,
          "thesis example coded_block_flag");
    sigmap   = thesis_example_sigmap();
    sig_bins = sigmap.len();
    check(trace_bins(res.bin_trace, 1, sig_bins) == sigmap, "thesis significance map bins");
    check(trace_bins(res.bin_trace, 1 + sig_bins, levels.len()) == levels, "thesis level bins");
    check(res.bin_trace.size() == 1 + sig_bins + levels.len() + 1, "thesis example bin count");

    // table B.11: walk the trace and map each flag to its raster position
    thesis_example_ctx(sig_ctx, last_ctx);
    pos = 0;
    for (int i = 1; i < 1 + int'(sig_bins); i++) begin
      check(32'(res.bin_trace[i].ctx) == sig_ctx[avc_scan(0, pos)], $sformatf(
            "thesis sig ctx at scan %0d", pos));
      if (res.bin_trace[i].value) begin
        i++;
        check(32'(res.bin_trace[i].ctx) == last_ctx[avc_scan(0, pos)], $sformatf(
              "thesis last ctx at scan %0d", pos));
      end
      pos++;
    end
    for (int i = 1 + int'(sig_bins); i < 1 + int'(sig_bins) + levels.len(); i++)
      if (res.bin_trace[i].kind == BinRegular)
        check(res.bin_trace[i].ctx >= 247 && res.bin_trace[i].ctx <= 256,
              "thesis level contexts in 247..256");

    // chroma DC and AC take the standard's offsets, not the thesis's table B.8 ranges
    check(avc_sig_ctx(3, 0, 1, 0) == 210 && avc_sig_ctx(3, 0, 1, 2) == 212, "chroma DC last");
    check(avc_sig_ctx(4, 0, 1, 0) == 213 && avc_sig_ctx(4, 0, 1, 13) == 226, "chroma AC last");

    // table B.12 against the image at an I slice, QP 30
    thesis_example_init(ctx, mps, p_state);
    foreach (ctx[i]) begin
      state = init_state(StdAvc, 0, ThesisInitQp, ctx[i]);
      check(state == {mps[i], 6'(p_state[i])}, $sformatf("thesis init state ctx %0d", ctx[i]));
    end

    // decode the example back
    res = model.decode(job, res.bytes);
    check(res.ok() && res.blocks.size() == 1 && res.blocks[0].same(blk), "thesis example decodes");
  endtask

  task automatic table_checks();
    byte unsigned image[];
    int unsigned  base;
    int unsigned  used;

    used = 0;
    table_image(image);
    check(image.size() == 1024 + 512 * 512, "image size");
    check(image[0] == 128 && image[3] == 240 && image[63*4] == 2, "rangeTabLPS in header");
    check(
        image[MpsTransOffset+61] == 62 && image[MpsTransOffset+62] == 62
          && image[MpsTransOffset+63] == 63,
        "transIdxMPS ends");
    check(
        image[LpsTransOffset+0] == 0 && image[LpsTransOffset+62] == 38
          && image[LpsTransOffset+63] == 63,
        "transIdxLPS ends");
    base = init_block_offset(StdHevc, 2, 37);
    check(base == 1024 + 512 * (256 + 128 + 37), "block index");
    foreach (image[i])
      if (i >= 1024 + 512 * 256 + 155 && (i - 1024) % 512 >= 155) used += 32'(image[i]);
    check(used == 0, "H.265 entries past the packed map are 0");

    // every used context has a state below 63
    for (int s = 0; s < 2; s++)
      for (int unsigned t = 0; t < 4; t++)
        for (int unsigned q = 0; q <= QpMax; q += 17)
          for (int unsigned c = 0; c < NumCtx; c++) begin
            base = init_block_offset(slp_std_e'(s), t, q);
            if (image[base+c] != 0 && !(s == 0 && c == 276))
              check(image[base+c][5:0] <= 62, "initial pStateIdx below 63");
          end

    // spot values worked by hand from the standards' formulas
    check(init_state(StdHevc, 0, 22, HevcSig) == {1'b1, 6'd19}, "H.265 sig 0 at QP 22");
    check(init_state(StdHevc, 0, 26, HevcSaoMerge) == {1'b0, 6'd7}, "H.265 sao merge at QP 26");
    check(init_state(StdAvc, 0, 26, 0) == {1'b0, 6'd46}, "H.264 ctx 0 at QP 26");
    check(init_state(StdAvc, 1, 26, 11) == {1'b1, 6'd6}, "H.264 ctx 11 idc 0 at QP 26");
    check(init_state(StdAvc, 2, 40, 179) == {1'b0, 6'd62}, "H.264 ctx 179 idc 1 (m 0, n 0)");
  endtask

  task automatic ep_checks();
    byte unsigned raw[$];
    byte unsigned nal[$];
    byte unsigned back[$];
    int unsigned index[$];
    slp_gen gen;
    int unsigned zeros;
    bit legal;

    raw = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h01, 8'h00, 8'h00, 8'h04};
    ep_insert(raw, 0, nal);
    back = '{8'h00, 8'h00, 8'h03, 8'h00, 8'h00, 8'h03, 8'h01, 8'h00, 8'h00, 8'h04};
    check(same_bytes(nal, back), "ep insert pattern");
    raw = '{8'h02, 8'h05};
    ep_insert(raw, 2, nal);
    back = '{8'h03, 8'h02, 8'h05};
    check(same_bytes(nal, back), "ep insert after two zero prefix bytes");
    ep_insert(raw, 1, nal);
    check(same_bytes(nal, raw), "ep insert after one zero prefix byte");

    gen = new(seed ^ 32'h55);
    for (int n = 0; n < 200; n++) begin
      raw.delete();
      for (int i = 0; i < 40; i++) raw.push_back(gen.chance(60) ? 8'h00 : 8'(gen.below(5)));
      zeros = gen.range(0, 2);
      ep_insert(raw, zeros, nal);
      ep_remove(nal, zeros, back, index);
      check(same_bytes(back, raw), "ep round trip");
      legal = 1;
      for (int i = 0; i + 2 < nal.size(); i++)
      if (nal[i] == 0 && nal[i+1] == 0 && nal[i+2] <= 3 && nal[i+2] != 3) legal = 0;
      check(legal, "no start code emulation after insertion");
      foreach (back[i]) check(nal[index[i]] == back[i], "ep index map");
    end
  endtask

  function automatic bit same_bytes(byte unsigned a[$], byte unsigned b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function automatic bit same_beats(slp_beat_t a[$], slp_beat_t b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function automatic bit same_banks(slp_bank_t a[$], slp_bank_t b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  // encode a job, decode the bytes with the same script, compare everything
  task automatic round_trip(slp_model enc_model, slp_model dec_model, slp_job job, string name);
    slp_result enc;
    slp_result dec;
    int unsigned item;
    bit same;

    enc = enc_model.encode(job);
    check(enc.ok(), $sformatf("%s encodes (%s)", name, enc.err.name()));
    dec = dec_model.decode(job, enc.bytes);
    check(dec.ok(), $sformatf("%s decodes (%s at item %0d)", name, dec.err.name(), dec.err_item));
    if (!enc.ok() || !dec.ok()) return;

    check(dec.blocks.size() == job.block_count() && enc.blocks.size() == job.block_count(),
          $sformatf("%s block count", name));
    item = 0;
    same = 1;
    foreach (job.items[i]) begin
      if (job.items[i].req.op != SynResidual) continue;
      if (!dec.blocks[item].same(job.items[i].blk)) begin
        same = 0;
        $display("%s block %0d\nexpected %s\ndecoded %s", name, item, job.items[i].blk.image(),
                 dec.blocks[item].image());
      end
      item++;
    end
    check(same, $sformatf("%s coefficients", name));
    check(enc.rsp.size() == dec.rsp.size(), $sformatf("%s response count", name));
    same = 1;
    foreach (enc.rsp[i]) if (enc.rsp[i] != dec.rsp[i]) same = 0;
    check(same, $sformatf("%s responses", name));
    same = 1;
    foreach (job.items[i]) begin
      case (job.items[i].req.op)
        SynRegular, SynTerminate: if (dec.rsp[i].value[0] != job.items[i].req.value[0]) same = 0;
        SynBypass, SynRaw:
        if (dec.rsp[i].value != (job.items[i].req.value & ((1 << job.items[i].req.count) - 1)))
          same = 0;
        default: ;
      endcase
    end
    check(same, $sformatf("%s decoded syntax values", name));
    check(same_banks(enc.ctx_after_block, dec.ctx_after_block), $sformatf(
          "%s states after blocks", name));
    check(enc.ctx_final == dec.ctx_final, $sformatf("%s final states", name));
    check(
        enc.regular_bins == dec.regular_bins && enc.bypass_bins == dec.bypass_bins
          && enc.term_bins == dec.term_bins,
        $sformatf("%s bin counts", name));
    check(enc.stream_bytes == dec.stream_bytes && enc.stream_bytes == enc.bytes.size(), $sformatf(
          "%s byte counts", name));
    check(same_beats(enc.records, dec.records), $sformatf("%s records", name));
  endtask

  task automatic random_round_trips();
    slp_gen gen;
    slp_model enc_model;
    slp_model dec_model;
    slp_job job;
    int unsigned regular;
    int unsigned bypass;
    int unsigned sub_blocks;
    slp_result res;

    gen = new(seed);
    enc_model = new();
    dec_model = new();
    for (int unsigned n = 0; n < jobs; n++) begin
      job = gen.random_job(n);
      round_trip(enc_model, dec_model, job, $sformatf("job %0d", n));
    end

    // throughput workload, with the bins per coded sub-block reported
    regular = 0;
    bypass = 0;
    sub_blocks = 0;
    for (int unsigned n = 0; n < 4; n++) begin
      job = gen.hevc_throughput_job(12, n);
      round_trip(enc_model, dec_model, job, $sformatf("throughput job %0d", n));
      res = enc_model.encode(job);
      regular += res.regular_bins;
      bypass += res.bypass_bins;
      foreach (res.blocks[b]) sub_blocks += slp_model::popcount(res.blocks[b].bitmap());
    end
    $display("QP 22 workload: %0d regular and %0d bypass bins per coded sub-block (x10)",
             10 * regular / sub_blocks, 10 * bypass / sub_blocks);
    check(regular > 12 * sub_blocks && regular < 30 * sub_blocks, "QP 22 regular bin density");
  endtask

  task automatic corner_checks();
    slp_gen gen;
    slp_model model;
    slp_job job;
    slp_result res;
    slp_result near;
    int unsigned scan[$];

    gen   = new(seed + 1);
    model = new();

    // last coefficient at the final scan position, every scan
    for (int unsigned s = 0; s < 3; s++) begin
      job = new(StdHevc, 0, 22, 1);
      job.add_begin();
      job.add_residual(gen.corner_last_final(5, 0, s));
      job.add_terminate(TermMustEnd, 1);
      round_trip(model, model, job, $sformatf("last at final position, scan %0d", s));
    end

    // longest escape codes
    for (int s = 0; s < 2; s++) begin
      job = new(slp_std_e'(s), 0, 30, 2);
      job.sign_hiding = (s == 1);
      job.add_begin();
      if (s == 0) job.add_unit(lone_unit());
      job.add_residual(gen.corner_longest_escape(slp_std_e'(s)));
      job.add_terminate(TermMustEnd, 1);
      round_trip(model, model, job, $sformatf("longest escape, standard %0d", s));
    end
    check(hevc_remaining_bins(32767, 0).len() == 17 + 1 + 14, "H.265 longest remaining code");
    check(hevc_remaining_bins(32767, 0).substr(0, 17) == "111111111111111110",
          "H.265 longest prefix is 17 ones");
    check(avc_ueg0_bins(32767) == {"11111111111111", "11111111111111", "0", "11111111110010"},
          "H.264 longest UEG0 code");

    // sign hiding with first and last positions 3 and 4 apart
    for (int unsigned d = 3; d <= 4; d++) begin
      job = new(StdHevc, 1, 22, 3);
      job.sign_hiding = 1;
      job.add_begin();
      job.add_residual(gen.corner_sign_hiding(d));
      job.add_terminate(TermMustEnd, 1);
      round_trip(model, model, job, $sformatf("sign hiding distance %0d", d));
      res = model.encode(job);
      job.sign_hiding = 0;
      near = model.encode(job);
      check(near.bypass_bins == res.bypass_bins + (d == 4 ? 1 : 0), $sformatf(
            "sign hidden only at distance %0d > 3", d));
    end

    // a sign parity violation is an encoder input error
    job = new(StdHevc, 1, 22, 4);
    job.sign_hiding = 1;
    job.add_begin();
    job.add_residual(gen.corner_sign_hiding(6));
    job.add_terminate(TermMustEnd, 1);
    hevc_scan(2, 0, scan);
    foreach (scan[p])
      if (job.items[1].blk.coef[scan[p]] != 0) begin
        job.items[1].blk.coef[scan[p]] = -job.items[1].blk.coef[scan[p]];
        break;
      end
    res = model.encode(job);
    check(res.err == ErrSignParity, "sign parity violation flagged");
  endtask

  // hand-made bins that the decoder's walk reads as an illegal block
  task automatic limit_checks();
    slp_model model;
    slp_job hand;
    slp_job script;
    slp_result enc;
    slp_result dec;

    model = new();

    // H.265: 18 prefix ones in coeff_abs_level_remaining
    for (int unsigned ones = 17; ones <= 18; ones++) begin
      hand = new(StdHevc, 0, 22, 5);
      hand.add_begin();
      hand.add_regular(HevcLastX, 0);
      hand.add_regular(HevcLastY, 0);
      hand.add_regular(HevcGt1 + 1, 1);
      hand.add_regular(HevcGt2, 1);
      hand.add_bypass(1, 1);
      hand.add_bypass(16, 32'hFFFF);
      hand.add_bypass(ones - 16, (1 << (ones - 16)) - 1);
      hand.add_bypass(15, 0);
      hand.add_terminate(TermMustEnd, 1);
      enc = model.encode(hand);
      script = new(StdHevc, 0, 22, 5);
      script.add_begin();
      script.add_residual(slp_block::hevc(2));
      script.add_terminate(TermMustEnd, 1);
      dec = model.decode(script, enc.bytes);
      if (ones == 17)
        check(dec.ok() && dec.blocks[0].coef[0] == -(3 + 4 + 2 * 8191), "17 prefix ones decode");
      else check(dec.err == ErrEgkPrefix, $sformatf("18 prefix ones flagged (%s)", dec.err.name()));
    end

    // H.264: 15 EG0 prefix ones, then a 14-ones prefix with an out-of-range suffix
    for (int unsigned variant = 0; variant < 2; variant++) begin
      hand = new(StdAvc, 0, 22, 6);
      hand.add_begin();
      hand.add_regular(AvcCbfOffset + 8, 1);
      hand.add_regular(AvcSigFrameOffset + 29, 1);
      hand.add_regular(AvcLastFrameOffset + 29, 1);
      hand.add_regular(AvcAbsOffset + 20 + 1, 1);
      for (int b = 1; b < 14; b++) hand.add_regular(AvcAbsOffset + 20 + 5, 1);
      if (variant == 0) begin
        hand.add_bypass(15, 32'h7FFF);
        hand.add_bypass(16, 0);
      end else begin
        hand.add_bypass(14, 32'h3FFF);
        hand.add_bypass(1, 0);
        hand.add_bypass(14, 32'h3FFF);
        hand.add_bypass(1, 0);
      end
      hand.add_terminate(TermMustEnd, 1);
      enc = model.encode(hand);
      script = new(StdAvc, 0, 22, 6);
      script.add_begin();
      script.add_unit(lone_unit());
      script.add_residual(slp_block::avc(2, 0));
      script.add_terminate(TermMustEnd, 1);
      dec = model.decode(script, enc.bytes);
      check(dec.err == ((variant == 0) ? ErrEgkPrefix : ErrLevelRange), $sformatf(
            "H.264 limit variant %0d (%s)", variant, dec.err.name()));
    end
  endtask

  // decoder invariants and error containment on damaged data
  task automatic error_checks();
    slp_gen gen;
    slp_model model;
    slp_job job;
    slp_job next_job;
    slp_result enc;
    slp_result dec;
    byte unsigned bytes[$];
    int unsigned flagged;
    int unsigned trials;
    bit in_range;
    slp_item extra;

    gen = new(seed + 2);
    model = new();
    job = gen.hevc_job(9);
    enc = model.encode(job);

    // offset of 510 or more at initialization
    bytes = enc.bytes;
    bytes[0] = 8'hFF;
    bytes[1] = 8'hFF;
    dec = model.decode(job, bytes);
    check(dec.err == ErrArithRange && dec.err_pos == 2 && dec.stream_bytes == 2,
          "initial offset 511 flagged after two bytes");

    // data running out, trailing bytes, zero words allowed
    bytes = enc.bytes;
    void'(bytes.pop_back());
    dec = model.decode(job, bytes);
    check(dec.err == ErrSliceUnderrun || dec.err == ErrTermValue || dec.err == ErrTrailing,
          $sformatf("short slice flagged (%s)", dec.err.name()));
    bytes = enc.bytes;
    bytes.push_back(8'h80);
    dec = model.decode(job, bytes);
    check(dec.err == ErrTrailing, "trailing byte flagged");
    bytes = enc.bytes;
    repeat (4) bytes.push_back(8'h00);
    bytes.push_back(8'h03);
    repeat (2) bytes.push_back(8'h00);
    dec = model.decode(job, bytes);
    check(dec.ok(), "cabac_zero_words accepted");
    bytes.delete();
    dec = model.decode(job, bytes);
    check(dec.err == ErrDesc && dec.not_run, "empty slice refused");
    bytes = enc.bytes;
    bytes = bytes[0:1];
    dec   = model.decode(job, bytes);
    check(dec.err == ErrSliceUnderrun && dec.err_pos == 2, "two-byte slice runs out");

    // an end_of_slice_flag of 1 ends the job, a must-end terminate of 0 is an error
    job = new(StdAvc, 0, 26, 10);
    job.add_begin();
    job.add_regular(60, 1);
    job.add_terminate(TermMustEnd, 1);
    job.add_regular(60, 1);
    enc = model.encode(job);
    job.items[2].req.term = TermEndOfSlice;
    dec = model.decode(job, enc.bytes);
    check(dec.ok() && dec.rsp[2].status == RspEnded && dec.rsp[3].status == RspAborted,
          "end_of_slice_flag of 1 ends the job");
    job = new(StdAvc, 0, 26, 10);
    job.add_begin();
    job.add_regular(60, 1);
    job.add_terminate(TermEndOfSlice, 0);
    job.add_terminate(TermMustEnd, 1);
    enc = model.encode(job);
    job.items[2].req.term = TermMustEnd;
    dec = model.decode(job, enc.bytes);
    check(dec.err == ErrTermValue && dec.rsp[3].status == RspAborted,
          "final terminate of 0 flagged, later requests aborted");

    // random single-byte corruption
    flagged = 0;
    trials = 0;
    in_range = 1;
    gen.must_end_percent = 100;
    for (int unsigned n = 0; n < 60; n++) begin
      job = gen.random_job(n);
      enc = model.encode(job);
      if (enc.bytes.size() < 2) continue;
      bytes = enc.bytes;
      bytes[gen.below(bytes.size())] ^= 8'(gen.range(1, 255));
      dec = model.decode(job, bytes);
      trials++;
      if (!dec.ok()) flagged++;
      foreach (dec.blocks[b])
      foreach (dec.blocks[b].coef[i])
      if (dec.blocks[b].coef[i] < LevelMin || dec.blocks[b].coef[i] > LevelMax) in_range = 0;
      check(dec.rsp.size() == job.items.size(), "every request answered after corruption");

      // the next job is unaffected
      next_job = gen.random_job(n + 1000);
      enc = model.encode(next_job);
      dec = model.decode(next_job, enc.bytes);
      check(dec.ok(), "job after a corrupted one decodes");
    end
    check(in_range, "corrupted slices write only in-range coefficients");
    $display("corruption: %0d of %0d flagged", flagged, trials);
    check(flagged * 100 >= trials * 80, "most corruptions flagged");

    // a begin with another tag is refused until a matching one arrives
    job = new(StdHevc, 0, 26, 11);
    job.add_begin();
    job.add_regular(HevcSplitCu, 1);
    job.add_terminate(TermMustEnd, 1);
    enc = model.encode(job);
    extra = new(job.blank(SynBegin));
    extra.req.tag = 12;
    job.items.push_front(extra);
    extra = new(job.blank(SynRegular));
    job.items.push_front(extra);
    dec = model.decode(job, enc.bytes);
    check(
        dec.ok() && dec.rsp[0].status == RspAborted && dec.rsp[1].status == RspAborted
          && dec.rsp[2].status == RspOk && dec.rsp[3].value == 1
          && dec.rsp[4].status == RspEnded,
        "begin tag mismatch");
    job = new(StdAvc, 0, 26, 13);
    job.add_begin();
    job.add_unit(lone_unit());
    job.add_residual(slp_block::avc(4, 5, 1));
    dec = model.decode(job, enc.bytes);
    check(dec.err == ErrRequest && dec.rsp[2].status == RspAborted, "bad residual request");
    job = new(StdHevc, 0, 26, 11);
    job.add_begin();
    job.add_abort(ErrParserAbort);
    job.add_regular(0, 0);
    dec = model.decode(job, enc.bytes);
    check(dec.err == ErrParserAbort && dec.rsp[2].status == RspAborted, "parser abort");
  endtask

  task automatic snapshot_checks();
    slp_gen gen;
    slp_model enc_model;
    slp_model dec_model;
    slp_job first;
    slp_job second;
    slp_item snapshot;
    slp_result enc;
    slp_result dec;

    gen = new(seed + 3);
    enc_model = new();
    dec_model = new();
    first = gen.hevc_job(20);
    snapshot = new(first.blank(SynSnapshot));
    first.items.insert(first.items.size() - 1, snapshot);
    round_trip(enc_model, dec_model, first, "snapshot source");
    second = gen.hevc_job(21);
    second.init_saved = 1;
    foreach (second.items[i])
      if (second.items[i].req.op == SynSnapshot) second.items[i].req.op = SynUnit;
    round_trip(enc_model, dec_model, second, "snapshot user");
    enc = enc_model.encode(second);
    check(enc.err == ErrSnapshotInvalid && enc.not_run, "second snapshot use refused");
    enc.bytes.push_back(8'h80);
    dec = dec_model.decode(second, enc.bytes);
    check(dec.err == ErrSnapshotInvalid && dec.not_run, "decoder refuses a missing snapshot");
  endtask


  // an H.265 job with a snapshot just before its final terminate
  function automatic slp_job snapshot_source(slp_gen gen, int unsigned tag);
    slp_job job;
    slp_item item;
    job = gen.hevc_job(tag);
    item = new(job.blank(SynSnapshot));
    job.items.insert(job.items.size() - 1, item);
    return job;
  endfunction

  function automatic slp_job snapshot_user(slp_gen gen, int unsigned tag);
    slp_job job;
    job = gen.hevc_job(tag);
    job.init_saved = 1;
    foreach (job.items[i]) if (job.items[i].req.op == SynSnapshot) job.items[i].req.op = SynUnit;
    return job;
  endfunction

  // which jobs leave a snapshot, and which job it serves
  task automatic snapshot_sequence_checks();
    slp_gen gen;
    slp_model enc_model;
    slp_model dec_model;
    slp_job source;
    slp_job between;
    slp_job user;
    slp_result enc;
    slp_result dec;
    slp_result used_enc;
    slp_result used_dec;
    byte unsigned bytes[$];
    slp_item item;

    gen = new(seed + 7);
    enc_model = new();
    dec_model = new();

    // a job refused by its descriptor check in between counts as following
    source = snapshot_source(gen, 70);
    enc = enc_model.encode(source);
    dec = dec_model.decode(source, enc.bytes);
    check(enc.ok() && dec.ok() && enc.snapshot_valid && dec.snapshot_valid, "snapshot source runs");
    between = gen.hevc_job(71);
    between.init_type = 3;
    check(enc_model.encode(between).err == ErrDesc
          && dec_model.decode(between, enc.bytes).err == ErrDesc, "descriptor failure in between");
    user = snapshot_user(gen, 72);
    used_enc = enc_model.encode(user);
    used_dec = dec_model.decode(user, used_enc.bytes);
    check(used_enc.ok() && used_dec.ok() && used_enc.ctx_init == enc.snapshot
          && used_dec.ctx_init == dec.snapshot && used_enc.ctx_init == used_dec.ctx_init,
          "snapshot crosses a NotRun job");

    // a retired snapshot job in between leaves the snapshot where it was
    source = snapshot_source(gen, 73);
    enc = enc_model.encode(source);
    between = snapshot_user(gen, 74);
    void'(enc_model.retire(between, 1));
    between = snapshot_user(gen, 75);
    between.items[0].req.tag = 16'd0;
    between.cut_code = ErrHostAbort;
    check(enc_model.encode(between).not_run, "snapshot job aborted before its begin");
    used_enc = enc_model.encode(snapshot_user(gen, 76));
    check(used_enc.ok() && used_enc.ctx_init == enc.snapshot, "snapshot crosses retired snapshot jobs");

    // a table-image job that was prepared before it was retired overwrote the snapshot
    source = snapshot_source(gen, 77);
    enc = enc_model.encode(source);
    void'(enc_model.retire(gen.hevc_job(78), 1, ErrTablesInvalid));
    used_enc = enc_model.encode(snapshot_user(gen, 79));
    check(used_enc.err == ErrSnapshotInvalid && used_enc.not_run, "prepared table job overwrites");
    source = snapshot_source(gen, 80);
    enc = enc_model.encode(source);
    void'(enc_model.retire(gen.hevc_job(81), 1, ErrAxiRead, 0));
    used_enc = enc_model.encode(snapshot_user(gen, 82));
    check(used_enc.ok(), "a table job lost with its descriptor read leaves the snapshot");

    // the last of several snapshot requests counts
    source = snapshot_source(gen, 83);
    item = new(source.blank(SynSnapshot));
    source.items.insert(2, item);
    enc = enc_model.encode(source);
    used_enc = enc_model.encode(snapshot_user(gen, 84));
    check(used_enc.ok() && used_enc.ctx_init == enc.ctx_final, "last snapshot request counts");

    // a run that ends with an error leaves none, also after the terminate
    source = snapshot_source(gen, 85);
    enc = enc_model.encode(source);
    bytes = enc.bytes;
    bytes.push_back(8'h01);
    dec = dec_model.decode(source, bytes);
    check(dec.err == ErrTrailing && !dec.snapshot_valid, "trailing error drops the snapshot");
    user = snapshot_user(gen, 86);
    used_enc = enc_model.encode(user);
    check(used_enc.ok() && dec_model.decode(user, used_enc.bytes).err == ErrSnapshotInvalid,
          "snapshot user after a trailing error");

    source = snapshot_source(gen, 87);
    item = new(source.blank(SynAbort));
    source.items.insert(source.items.size() - 1, item);
    enc = enc_model.encode(source);
    check(enc.err == ErrParserAbort && !enc.snapshot_valid, "parser abort after a snapshot");
    check(enc_model.encode(snapshot_user(gen, 88)).err == ErrSnapshotInvalid,
          "snapshot user after an aborted job");

    // jobs that never end on the syntax port leave none either
    for (int c = 0; c < 3; c++) begin
      source = snapshot_source(gen, 89 + c);
      void'(source.items.pop_back());
      source.cut_code = (c == 0) ? ErrNone : (c == 1) ? ErrRequest : ErrHostAbort;
      enc = enc_model.encode(source);
      check(!enc.snapshot_valid && enc_model.encode(snapshot_user(gen, 92 + c)).err
            == ErrSnapshotInvalid, $sformatf("stopped snapshot source, cut %0d", c));
    end

    // an overflow does not end the run with an error, so its snapshot stays
    source = snapshot_source(gen, 95);
    source.slice_capacity = 1;
    enc = enc_model.encode(source);
    check(enc.err == ErrStreamOverflow && enc.snapshot_valid, "overflowed job keeps its snapshot");
    used_enc = enc_model.encode(snapshot_user(gen, 96));
    check(used_enc.ok() && used_enc.ctx_init == enc.snapshot, "snapshot after an overflow");
  endtask

  // the stop bit must be the last bit the decoder reads, and zero words count after removal
  task automatic trailing_checks();
    slp_gen gen;
    slp_model model;
    slp_job job;
    slp_result enc;
    slp_result dec;
    byte unsigned rbsp[$];
    byte unsigned bytes[$];
    int unsigned index[$];
    int unsigned stop_byte;
    int unsigned last;
    int unsigned stop_errors;
    bit details;

    gen = new(seed + 4);
    gen.must_end_percent = 100;
    model = new();
    stop_errors = 0;
    details = 1;
    for (int unsigned n = 0; n < 40; n++) begin
      job = gen.random_job(n);
      enc = model.encode(job);
      if (!enc.ok()) continue;

      // clear the last 1 bit of the slice data
      ep_remove(enc.bytes, job.zero_prefix, rbsp, index);
      stop_byte = rbsp.size() - 1;
      rbsp[stop_byte] = rbsp[stop_byte] & (rbsp[stop_byte] - 8'd1);
      ep_insert(rbsp, job.zero_prefix, bytes);
      ep_remove(bytes, job.zero_prefix, rbsp, index);
      dec = model.decode(job, bytes);
      check(!dec.ok(), $sformatf("stop bit 0 flagged, job %0d", n));
      if (dec.err != ErrTrailing) continue;
      stop_errors++;
      last = job.items.size() - 1;
      if (dec.err_item != int'(last) || dec.rsp[last].status != RspAborted
          || dec.rsp[last].value[0] != 1 || dec.err_pos != index[stop_byte] + 1)
        details = 0;
    end
    $display("stop bit cleared: %0d of 40 jobs end in ErrTrailing", stop_errors);
    check(stop_errors >= 5, "a terminate of 1 over a stop bit of 0 is ErrTrailing");
    check(details, "stop bit error answers the terminate aborted and points at its byte");

    // zero words are judged after emulation-prevention removal
    job = gen.hevc_job(40);
    enc = model.encode(job);
    bytes = enc.bytes;
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h03);
    bytes.push_back(8'h01);
    dec = model.decode(job, bytes);
    check(dec.err == ErrTrailing && dec.err_pos == bytes.size(), "0x01 after an escape is trailing");
    void'(bytes.pop_back());
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h03);
    dec = model.decode(job, bytes);
    check(dec.ok() && dec.stream_bytes == bytes.size(), "escaped zero words accepted");
  endtask

  // requests with fields out of range, a begin inside a job, and scripts that stop early
  task automatic request_checks();
    slp_model model;
    slp_job base;
    slp_job job;
    slp_result enc;
    slp_result dec;
    slp_syn_req_t bad[$];
    slp_syn_req_t req;
    slp_item item;
    string name;
    bit later_aborted;

    model = new();
    base = new(StdHevc, 0, 26, 30);
    base.add_begin();
    base.add_regular(HevcSplitCu, 1);
    base.add_bypass(4, 5);
    base.add_regular(HevcSplitCu + 1, 0);
    base.add_terminate(TermMustEnd, 1);
    enc = model.encode(base);
    check(enc.ok(), "request base job encodes");

    req = base.blank(SynBypass);
    req.count = 5'd0;
    bad.push_back(req);
    req.count = 5'd17;
    bad.push_back(req);
    req.count = 5'd31;
    bad.push_back(req);
    req = base.blank(SynRaw);
    req.count = 5'd17;
    bad.push_back(req);
    req = base.blank(SynTerminate);
    req.term = slp_term_e'(2'd3);
    req.value = 16'd1;
    bad.push_back(req);
    req = base.blank(slp_syn_op_e'(4'd9));
    bad.push_back(req);
    req = base.blank(slp_syn_op_e'(4'd15));
    bad.push_back(req);
    req = base.blank(SynBegin);
    bad.push_back(req);
    req.tag = 16'd31;
    bad.push_back(req);

    foreach (bad[b]) begin
      name = $sformatf("bad request %0d (op %0d count %0d)", b, bad[b].op, bad[b].count);

      // inside the job: ErrRequest at the request, everything after it aborted
      job = base.copy();
      item = new(bad[b]);
      job.items.insert(2, item);
      for (int d = 0; d < 2; d++) begin
        dec = (d == 0) ? model.decode(job, enc.bytes) : model.encode(job);
        later_aborted = 1;
        for (int i = 2; i < dec.rsp.size(); i++) if (dec.rsp[i].status != RspAborted) later_aborted = 0;
        check(dec.err == ErrRequest && dec.err_item == 2 && dec.rsp[1].status == RspOk
              && dec.rsp[2].op == bad[b].op && dec.rsp.size() == job.items.size() && later_aborted,
              $sformatf("%s in a job, direction %0d (%s)", name, d, dec.err.name()));
      end

      // before the begin: aborted, and the job is not touched
      if (bad[b].op == SynBegin && 32'(bad[b].tag) == base.tag) continue;
      job = base.copy();
      item = new(bad[b]);
      job.items.push_front(item);
      dec = model.decode(job, enc.bytes);
      check(dec.ok() && dec.rsp[0].status == RspAborted && dec.rsp[1].status == RspOk,
            $sformatf("%s before the begin", name));
    end

    // the largest legal counts
    job = new(StdHevc, 0, 26, 32);
    job.add_begin();
    job.add_bypass(16, 32'hA5C3);
    job.add_terminate(TermPcm, 1);
    job.add_raw(16, 32'h8001, 1, 0);
    job.add_raw(0, 0, 0, 1);
    job.add_terminate(TermMustEnd, 1);
    round_trip(model, model, job, "bypass and raw counts of 16, raw count 0");

    // H.264 residual requests need a unit request first, H.265 ones do not
    job = new(StdAvc, 0, 26, 33);
    job.add_begin();
    job.add_residual(slp_block::avc(2, 0));
    job.add_unit(lone_unit());
    job.add_terminate(TermMustEnd, 1);
    dec = model.encode(job);
    check(dec.err == ErrRequest && dec.err_item == 1 && dec.block_count == 1 && dec.err_block == 0,
          "H.264 residual before the first unit request");
    job = new(StdHevc, 0, 26, 34);
    job.add_begin();
    job.add_residual(slp_block::hevc(2));
    job.items[1].blk.coef[0] = 3;
    job.add_terminate(TermMustEnd, 1);
    round_trip(model, model, job, "H.265 residual without unit requests");

    // a script that stops while the job runs
    job = base.copy();
    void'(job.items.pop_back());
    dec = model.decode(job, enc.bytes);
    check(dec.ok() && dec.unfinished, "a stopped script leaves the job waiting");
    job.cut_code = ErrRequest;
    dec = model.decode(job, enc.bytes);
    check(dec.err == ErrRequest && !dec.unfinished && !dec.not_run
          && dec.err_item == job.items.size() && dec.err_pos != 0,
          "the next job's begin ends a stopped job");
    job.cut_code = ErrHostAbort;
    dec = model.encode(job);
    check(dec.err == ErrHostAbort && !dec.not_run && dec.regular_bins == 2,
          "a host abort ends a running job");
  endtask

  // encoder terminates, unread records, overflow with a later error, saturated counts
  task automatic encoder_checks();
    slp_gen gen;
    slp_model model;
    slp_job job;
    slp_job capped;
    slp_result full;
    slp_result res;
    slp_result stop;
    // only the fields under test are read
    /* verilator lint_off UNUSEDSIGNAL */
    slp_cmpl_t cmpl;
    slp_job_stats_t stats;
    /* verilator lint_on UNUSEDSIGNAL */
    slp_beat_t beats[$];
    slp_beat_t extra[$];
    slp_item item;
    bit kinds_ok;
    bit same;
    int unsigned cut;

    gen = new(seed + 5);
    model = new();
    model.keep_trace = 1;

    // a must-end terminate of 0 codes nothing
    job = new(StdHevc, 0, 26, 50);
    job.add_begin();
    job.add_regular(HevcSplitCu, 1);
    job.add_terminate(TermMustEnd, 0);
    job.add_terminate(TermMustEnd, 1);
    res = model.encode(job);
    kinds_ok = 1;
    foreach (res.bin_trace[i]) if (res.bin_trace[i].kind == BinTerminate) kinds_ok = 0;
    check(res.err == ErrTermValue && res.err_item == 2 && res.term_bins == 0 && kinds_ok
          && res.rsp[2].status == RspAborted && res.rsp[3].status == RspAborted,
          "encoder must-end terminate of 0");

    // records past the last residual request are dropped without an error
    job = gen.hevc_job(51);
    full = model.encode(job);
    job.records(beats);
    gen.hevc_job(52).records(extra);
    foreach (extra[i]) beats.push_back(extra[i]);
    res = model.encode_records(job, beats);
    check(res.ok() && full.ok() && res.bytes == full.bytes && res.record_bytes == full.record_bytes,
          "unread records discarded");

    // overflow: the job runs on, and a later error takes the code
    model.keep_trace = 0;
    job = gen.hevc_throughput_job(6, 53);
    full = model.encode(job);
    capped = job.copy();
    capped.slice_capacity = full.stream_bytes / 3;
    res = model.encode(capped);
    cmpl = res.cmpl(capped.tag);
    same = (res.rsp.size() == full.rsp.size());
    foreach (res.rsp[i]) if (res.rsp[i] != full.rsp[i]) same = 0;
    check(res.err == ErrStreamOverflow && res.overflow && cmpl.stream_bytes == full.stream_bytes
          && cmpl.err_pos == capped.slice_capacity && res.bytes.size() == capped.slice_capacity
          && cmpl.flags[CmplFlagOverflow] && cmpl.flags[CmplFlagError], "plain overflow");
    check(same && res.regular_bins == full.regular_bins, "an overflowed job is not aborted");

    cut = 0;
    foreach (job.items[i]) if (job.items[i].req.op == SynResidual) cut = i + 1;
    item = new(job.blank(SynAbort));
    item.req.abort_code = ErrParserAbort;
    job.items.insert(cut, item);
    stop = model.encode(job);
    check(stop.err == ErrParserAbort && !stop.overflow && stop.stream_bytes == stop.err_pos
          && stop.err_pos > capped.slice_capacity, "abort without a capacity");
    capped = job.copy();
    capped.slice_capacity = full.stream_bytes / 3;
    res = model.encode(capped);
    cmpl = res.cmpl(capped.tag);
    check(res.err == ErrParserAbort && res.overflow && cmpl.code == ErrParserAbort
          && cmpl.flags[CmplFlagOverflow] && cmpl.flags[CmplFlagError]
          && cmpl.stream_bytes == stop.err_pos && cmpl.err_pos == stop.err_pos
          && res.bytes.size() == capped.slice_capacity, "overflow, then a parser abort");
    capped.slice_capacity = stop.err_pos;
    res = model.encode(capped);
    check(res.err == ErrParserAbort && !res.overflow && res.cmpl(capped.tag).stream_bytes == stop.err_pos,
          "a parser abort before the capacity is reached");

    // word 6 saturates
    job = new(StdHevc, 0, 26, 54);
    job.add_begin();
    for (int unsigned i = 0; i < 65540; i++) begin
      job.add_terminate(TermEndOfSlice, 0);
      job.add_residual(slp_block::hevc(2, 0, 0, 0, i % 65536));
      job.items[job.items.size()-1].blk.coef[i % 16] = (i % 2 == 0) ? 1 : -2;
    end
    job.add_terminate(TermMustEnd, 1);
    res = model.encode(job);
    cmpl = res.cmpl(job.tag);
    stats = res.stats();
    check(res.ok() && res.term_bins == 65541 && res.block_count == 65540, "long job counts");
    check(cmpl.term_bins == 16'hFFFF && cmpl.blocks == 16'hFFFF && stats.term_bins == 16'hFFFF
          && stats.blocks == 16'hFFFF, "terminate bins and blocks saturate at 65535");
    res.term_bins = 65535;
    res.block_count = 65534;
    cmpl = res.cmpl(job.tag);
    check(cmpl.term_bins == 16'hFFFF && cmpl.blocks == 16'hFFFE, "counts below the limit pass");
  endtask

  // jobs retired before they run: the host abort of a ready head job
  task automatic retire_checks();
    slp_gen gen;
    slp_model model;
    slp_job job;
    slp_result res;
    /* verilator lint_off UNUSEDSIGNAL */
    slp_cmpl_t cmpl;
    /* verilator lint_on UNUSEDSIGNAL */
    byte unsigned bytes[$];
    bit aborted;

    gen = new(seed + 6);
    model = new();
    job = gen.random_job(60);
    bytes = model.encode(job).bytes;
    res = model.retire(job, 0);
    cmpl = res.cmpl(job.tag);
    aborted = (res.rsp.size() == job.items.size());
    foreach (res.rsp[i]) if (res.rsp[i].status != RspAborted) aborted = 0;
    check(res.err == ErrHostAbort && res.not_run && cmpl.flags[CmplFlagNotRun]
          && cmpl.flags[CmplFlagError] && cmpl.code == ErrHostAbort && aborted,
          "host abort retires a ready head job");

    // the same through a script that never sends its begin
    job.items[0].req.tag = job.items[0].req.tag + 1;
    job.cut_code = ErrHostAbort;
    res = model.decode(job, bytes);
    check(res.err == ErrHostAbort && res.not_run && res.rsp[0].status == RspAborted,
          "host abort of a job whose begin never came");
    job.cut_code = ErrNone;
    res = model.encode(job);
    check(res.ok() && res.unfinished && !res.not_run, "a job without its begin waits");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 200;
    $display("model self-test, seed %0d, %0d jobs", seed, jobs);
    thesis_checks();
    table_checks();
    ep_checks();
    random_round_trips();
    corner_checks();
    limit_checks();
    error_checks();
    snapshot_checks();
    trailing_checks();
    request_checks();
    encoder_checks();
    retire_checks();
    snapshot_sequence_checks();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
