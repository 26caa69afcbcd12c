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
    same = enc.saved.size() == dec.saved.size() && enc.wpp_written == dec.wpp_written
        && enc.dep_written == dec.dep_written;
    foreach (enc.saved[i])
      if (same && (enc.saved[i].kind != dec.saved[i].kind || enc.saved[i].addr != dec.saved[i].addr
          || enc.saved[i].bank != dec.saved[i].bank)) same = 0;
    check(same, $sformatf("%s saved sets", name));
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
    extra = item_of(job.blank(SynBegin));
    extra.req.tag = 12;
    job.items.push_front(extra);
    extra = item_of(job.blank(SynRegular));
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

  function automatic slp_item item_of(slp_syn_req_t req);
    slp_item item;
    item = new(req);
    return item;
  endfunction

  // a generated job with its own snapshots and save flags taken out
  function automatic void plain(slp_job job);
    slp_item kept[$];
    foreach (job.items[i]) begin
      job.items[i].req.save_end = 0;
      if (job.items[i].req.op != SynSnapshot) kept.push_back(job.items[i]);
    end
    job.items = kept;
    job.save_wpp = 0;
    job.save_dep = 0;
  endfunction

  // an H.265 job with a snapshot of the given kind just before its final terminate
  function automatic slp_job saving_job(slp_gen gen, int unsigned tag, slp_snap_e kind,
                                        longint unsigned addr);
    slp_job job;
    slp_syn_req_t req;
    slp_item item;
    job = gen.hevc_job(tag);
    plain(job);
    if (kind == SnapWpp) begin
      job.save_wpp = 1;
      job.wpp_addr = addr;
    end else begin
      job.save_dep = 1;
      job.dep_addr = addr;
    end
    req = job.blank(SynSnapshot);
    req.snap = kind;
    item = new(req);
    job.items.insert(job.items.size() - 1, item);
    return job;
  endfunction

  // an H.265 job initialized from the set at addr, taking no snapshot
  function automatic slp_job restoring_job(slp_gen gen, int unsigned tag, longint unsigned addr);
    slp_job job;
    job = gen.hevc_job(tag);
    plain(job);
    job.init_saved = 1;
    job.init_addr = addr;
    return job;
  endfunction

  function automatic bit holds_set(slp_model model, bit encoder, longint unsigned addr,
                                   slp_bank_t bank);
    for (int unsigned c = 0; c < NumCtx; c++)
      if (model.set_byte(encoder, addr + c) != {1'b0, bank[c]}) return 0;
    return 1;
  endfunction

  // sets written to memory, restored from it, and the completion flags
  task automatic saved_set_checks();
    slp_gen gen;
    slp_model enc_model;
    slp_model dec_model;
    slp_job source;
    slp_job user;
    slp_result enc;
    slp_result dec;
    slp_result used;
    slp_cmpl_t cmpl;
    byte unsigned image[$];
    slp_bank_t bank;
    bit same;

    gen = new(seed + 3);
    enc_model = new();
    dec_model = new();

    // a wavefront set is the bank at the snapshot, and the next job starts from it
    source = saving_job(gen, 20, SnapWpp, 40'h10_0000);
    round_trip(enc_model, dec_model, source, "wavefront source");
    enc = enc_model.encode(source);
    dec = dec_model.decode(source, enc.bytes);
    cmpl = dec.cmpl(source.tag);
    check(enc.saved.size() == 1 && dec.saved.size() == 1 && enc.saved[0].kind == SnapWpp
          && enc.saved[0].addr == 40'h10_0000 && enc.saved[0].bank == enc.ctx_final
          && dec.saved[0].bank == dec.ctx_final, "wavefront set is the bank at the snapshot");
    check(cmpl.flags[CmplFlagWppSaved] && !cmpl.flags[CmplFlagDepSaved] && !cmpl.flags[CmplFlagError],
          "wavefront flag in the completion record");
    check(holds_set(enc_model, 1, 40'h10_0000, enc.ctx_final)
          && holds_set(dec_model, 0, 40'h10_0000, dec.ctx_final), "set bytes in memory");
    bank = enc.ctx_final;
    user = restoring_job(gen, 21, 40'h10_0000);
    round_trip(enc_model, dec_model, user, "wavefront user");
    enc = enc_model.encode(user);
    dec = dec_model.decode(user, enc.bytes);
    check(enc.ctx_init == bank && dec.ctx_init == enc.ctx_init
          && !enc.wpp_written && !enc.dep_written, "restoring job starts from the set");

    // a set restores as often as it is used, because nothing consumes it
    enc = enc_model.encode(restoring_job(gen, 22, 40'h10_0000));
    check(enc.ok() && enc.ctx_init == bank, "a set restores twice");

    // bit 7 is dropped on reading, and contexts that no bin uses pass through unchanged
    image.delete();
    for (int unsigned c = 0; c < NumCtx; c++) image.push_back(8'(gen.next()));
    enc_model.preload_set(40'h20_0000, image);
    dec_model.preload_set(40'h20_0000, image);
    user = restoring_job(gen, 23, 40'h20_0000);
    user.save_dep = 1;
    user.dep_addr = 40'h20_0200;
    void'(user.items.pop_back());
    user.add_terminate(TermEndOfSlice, 1, 1);
    enc = enc_model.encode(user);
    dec = dec_model.decode(user, enc.bytes);
    same = 1;
    for (int unsigned c = 0; c < NumCtx; c++) if (enc.ctx_init[c] != image[c][6:0]) same = 0;
    check(enc.ok() && dec.ok() && same && dec.ctx_init == enc.ctx_init, "bit 7 ignored on reading");
    same = 1;
    for (int unsigned c = HevcNumCtx; c < NumCtx; c++)
      if (dec.saved.size() != 1 || dec.saved[0].bank[c] != image[c][6:0]) same = 0;
    check(same && holds_set(dec_model, 0, 40'h20_0200, dec.ctx_final),
          "unused contexts are saved as restored");

    // save_end saves the dependent-slice set at the end; a terminate of 0 and the other
    // kinds do not
    check(dec.saved.size() == 1 && dec.saved[0].kind == SnapDep && dec.dep_written
          && !dec.wpp_written && dec.rsp[dec.rsp.size()-1].status == RspEnded,
          "save_end saves the dependent-slice set");
    source = gen.hevc_job(24);
    plain(source);
    source.save_dep = 1;
    source.dep_addr = 40'h20_0400;
    foreach (source.items[i]) if (source.items[i].req.op == SynTerminate) source.items[i].req.save_end = 1;
    source.items[source.items.size()-1].req.term = TermMustEnd;
    enc = enc_model.encode(source);
    check(enc.ok() && enc.saved.size() == 0 && !enc.dep_written,
          "save_end on a terminate of 0 or of TermMustEnd saves nothing");

    // save_end without the kind enabled is ErrSnapshotInvalid on the terminate
    source = saving_job(gen, 25, SnapWpp, 40'h20_0600);
    void'(source.items.pop_back());
    source.add_terminate(TermEndOfSlice, 1, 1);
    enc = enc_model.encode(source);
    dec = dec_model.decode(source, enc.bytes);
    check(enc.err == ErrSnapshotInvalid && dec.err == ErrSnapshotInvalid && !dec.not_run
          && dec.rsp[dec.rsp.size()-1].status == RspAborted && dec.wpp_written
          && dec.saved.size() == 1, "save_end without SAVE_DEP");

    // a trailing error after save_end keeps the set
    source = saving_job(gen, 26, SnapDep, 40'h20_0800);
    void'(source.items.pop_back());
    void'(source.items.pop_back());
    source.add_terminate(TermEndOfSlice, 1, 1);
    enc = enc_model.encode(source);
    image = enc.bytes;
    image.push_back(8'h01);
    dec = dec_model.decode(source, image);
    check(dec.err == ErrTrailing && dec.dep_written && holds_set(dec_model, 0, 40'h20_0800,
          dec.ctx_final), "trailing error after save_end keeps the set");

    // a snapshot of a kind the descriptor does not enable
    for (int k = 0; k < 2; k++) begin
      source = saving_job(gen, 27 + k, k ? SnapDep : SnapWpp, 40'h30_0000);
      source.save_wpp = k;
      source.save_dep = !k;
      source.wpp_addr = 40'h30_0000;
      source.dep_addr = 40'h30_0000;
      user = source.copy();
      user.save_wpp = 1;
      user.save_dep = 1;
      dec = dec_model.decode(source, enc_model.encode(user).bytes);
      enc = enc_model.encode(source);
      check(enc.err == ErrSnapshotInvalid && dec.err == ErrSnapshotInvalid && !dec.not_run
            && dec.err_item == int'(source.items.size()) - 2
            && dec.rsp[source.items.size()-2].status == RspAborted
            && dec.rsp[source.items.size()-1].status == RspAborted
            && dec.saved.size() == 0 && !dec.wpp_written && !dec.dep_written,
            $sformatf("snapshot of kind %0d not enabled (%s %s item %0d of %0d, %0d sets)", k,
                      enc.err.name(), dec.err.name(), dec.err_item, source.items.size(),
                      dec.saved.size()));
    end

    // an error after a snapshot still writes the set
    source = saving_job(gen, 29, SnapWpp, 40'h30_0200);
    source.items.insert(source.items.size() - 1, item_of(source.blank(SynAbort)));
    enc = enc_model.encode(source);
    check(enc.err == ErrParserAbort && enc.wpp_written && holds_set(enc_model, 1, 40'h30_0200,
          enc.ctx_final), "parser abort after a snapshot");

    // several snapshots: each is written, memory holds the last
    source = saving_job(gen, 30, SnapWpp, 40'h30_0400);
    source.items.insert(1, item_of(source.blank(SynSnapshot)));
    enc = enc_model.encode(source);
    check(enc.ok() && enc.saved.size() == 2 && enc.saved[1].bank == enc.ctx_final
          && holds_set(enc_model, 1, 40'h30_0400, enc.ctx_final), "the last snapshot stays");

    // both kinds at one point, to their own addresses
    source = saving_job(gen, 31, SnapWpp, 40'h30_0600);
    source.save_dep = 1;
    source.dep_addr = 40'h30_0800;
    source.items.insert(source.items.size() - 1, item_of(source.blank(SynSnapshot)));
    source.items[source.items.size()-2].req.snap = SnapDep;
    enc = enc_model.encode(source);
    cmpl = enc.cmpl(source.tag);
    check(enc.ok() && enc.saved.size() == 2 && cmpl.flags[CmplFlagWppSaved]
          && cmpl.flags[CmplFlagDepSaved] && holds_set(enc_model, 1, 40'h30_0600, enc.ctx_final)
          && holds_set(enc_model, 1, 40'h30_0800, enc.ctx_final), "both kinds at one point");

    // jobs that never run write nothing
    source = saving_job(gen, 32, SnapWpp, 40'h40_0000);
    enc = enc_model.encode(source);
    bank = enc.ctx_final;
    user = saving_job(gen, 33, SnapWpp, 40'h40_0000);
    user.init_type = 3;
    check(enc_model.encode(user).err == ErrDesc, "descriptor failure in between");
    void'(enc_model.retire(saving_job(gen, 34, SnapWpp, 40'h40_0000), 1, ErrAxiRead));
    user = saving_job(gen, 35, SnapWpp, 40'h40_0000);
    void'(user.items.pop_front());
    user.cut_code = ErrHostAbort;
    check(enc_model.encode(user).not_run, "saving job aborted before its begin");
    enc = enc_model.encode(restoring_job(gen, 36, 40'h40_0000));
    check(enc.ok() && enc.ctx_init == bank, "NotRun jobs between leave the set");

    // a job may overwrite the set it starts from
    user = restoring_job(gen, 37, 40'h40_0000);
    user.save_wpp = 1;
    user.wpp_addr = 40'h40_0000;
    user.items.insert(user.items.size() - 1, item_of(user.blank(SynSnapshot)));
    enc = enc_model.encode(user);
    check(enc.ok() && enc.ctx_init == bank && holds_set(enc_model, 1, 40'h40_0000, enc.ctx_final),
          "a job overwrites its own init set");

    // an H.264 dependent-slice chain
    source = gen.avc_job(38);
    plain(source);
    source.save_dep = 1;
    source.dep_addr = 40'h50_0000;
    void'(source.items.pop_back());
    source.add_terminate(TermEndOfSlice, 1, 1);
    round_trip(enc_model, dec_model, source, "H.264 dependent source");
    user = gen.avc_job(39);
    plain(user);
    user.init_saved = 1;
    user.init_addr = 40'h50_0000;
    round_trip(enc_model, dec_model, user, "H.264 dependent user");
    check(dec_model.decode(user, enc_model.encode(user).bytes).ctx_init
          == dec_model.read_set(0, 40'h50_0000), "H.264 restore");

    // descriptor checks of the new words
    for (int c = 0; c < 6; c++) begin
      user = restoring_job(gen, 40 + c, 40'h60_0000);
      user.init_saved = (c == 0 || c == 1);
      user.init_addr = 40'h60_0000 + ((c == 0) ? 40'h100 : (c == 1) ? 40'h0 : 40'h20);
      user.save_wpp = (c == 2);
      user.wpp_addr = 40'h60_0000 + 40'h1F0;
      user.save_dep = (c == 3);
      user.dep_addr = 40'h60_0000 + 40'h8;
      enc = enc_model.encode(user);
      check((enc.err == ErrDesc && enc.not_run) == (c == 0 || c == 2 || c == 3),
            $sformatf("saved-set descriptor check %0d", c));
    end

    // a write error on a set: ErrAxiWrite unless the job failed first, and no flag
    source = saving_job(gen, 46, SnapDep, 40'h60_0200);
    source.save_wpp = 1;
    source.wpp_addr = 40'h60_0400;
    source.items.insert(1, item_of(source.blank(SynSnapshot)));
    enc = enc_model.encode(source);
    enc.saved_write_error(SnapDep);
    cmpl = enc.cmpl(source.tag);
    check(cmpl.code == ErrAxiWrite && cmpl.flags[CmplFlagError] && cmpl.flags[CmplFlagWppSaved]
          && !cmpl.flags[CmplFlagDepSaved] && cmpl.regular_bins == enc.regular_bins,
          "write error on a set");
    source.items.insert(source.items.size() - 1, item_of(source.blank(SynAbort)));
    enc = enc_model.encode(source);
    enc.saved_write_error(SnapWpp);
    check(enc.err == ErrParserAbort && !enc.wpp_written && enc.dep_written,
          "write error after an earlier error");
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
    item = item_of(job.blank(SynAbort));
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
    saved_set_checks();
    trailing_checks();
    request_checks();
    encoder_checks();
    retire_checks();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
