// Sign of the first significant coefficient of every sub-block whose sign is hidden,
// set from the parity of the sub-block's absolute sum, as an encoder must.
function automatic void hevc_apply_sign_hiding(slp_block blk);
  int unsigned sb_scan[$];
  int unsigned in_scan[$];
  int unsigned sb_side;
  int unsigned pos;
  int first_pos;
  int first_p;
  int last_p;
  int unsigned sum;
  int value;

  if (blk.standard != StdHevc || blk.tq_bypass) return;
  sb_side = blk.side() / 4;
  hevc_scan(blk.log2_size - 2, blk.scan_idx, sb_scan);
  hevc_scan(2, blk.scan_idx, in_scan);
  foreach (sb_scan[s]) begin
    first_p = -1;
    last_p = -1;
    first_pos = 0;
    sum = 0;
    for (int p = 0; p < 16; p++) begin
      pos = ((sb_scan[s] / sb_side) * 4 + in_scan[p] / 4) * blk.side()
            + (sb_scan[s] % sb_side) * 4 + in_scan[p] % 4;
      value = blk.coef[pos];
      if (value == 0) continue;
      if (first_p < 0) begin
        first_p   = p;
        first_pos = pos;
      end
      last_p = p;
      sum += (value < 0) ? -value : value;
    end
    if (first_p >= 0 && last_p - first_p > 3) begin
      value = (blk.coef[first_pos] < 0) ? -blk.coef[first_pos] : blk.coef[first_pos];

      // +32768 is out of range, and 32767 flips the parity to negative
      if (value == 32768 && sum % 2 == 0) blk.coef[first_pos] = -32767;
      else blk.coef[first_pos] = (sum % 2 == 1) ? -value : value;
    end
  end
endfunction

// Seeded random generators. A splitmix64 sequence of the class's own is used, so a
// seed gives the same jobs in every simulator.
class slp_gen;
  longint unsigned state;
  bit conforming_scans;
  int unsigned max_mbs;
  int unsigned max_cus;
  int unsigned must_end_percent;

  function new(int unsigned seed);
    state = {32'h9E37_79B9, seed};
    conforming_scans = 1;
    max_mbs = 12;
    max_cus = 8;
    must_end_percent = 70;
  endfunction

  function int unsigned next();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[63:32];
  endfunction

  function int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : next() % limit;
  endfunction

  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + below(hi - lo + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // level magnitude at normalized frequency weight (0 lowest, 256 highest)
  function int unsigned magnitude(int unsigned weight);
    int unsigned value;
    int unsigned stop;
    value = 1;
    stop  = 10 + (weight * 70) / 256;
    while (!chance(stop) && value < 60) value++;
    if (weight < 64 && chance(3)) value += range(16, 600);
    return value;
  endfunction

  // Coefficients with QP 22 statistics: density and level fall with frequency.
  // A qp above 22 thins the block, one below it fills the block.
  function slp_block hevc_block(int unsigned log2_size, int unsigned c_idx = 0,
                                int unsigned scan_idx = 0, bit tq_bypass = 0, bit sign_hiding = 0,
                                int unsigned qp = 22, int unsigned blk_tag = 0);
    slp_block blk;
    int unsigned side;
    int unsigned weight;
    int unsigned percent;
    int scale;

    blk   = slp_block::hevc(log2_size, c_idx, scan_idx, tq_bypass, blk_tag);
    side  = blk.side();
    scale = 100 + (22 - int'(qp)) * 12;
    if (scale < 10) scale = 10;
    for (int unsigned y = 0; y < side; y++) begin
      for (int unsigned x = 0; x < side; x++) begin
        weight  = ((x + y) * 256) / (2 * side - 1);
        percent = ((256 - weight) * (256 - weight) * (256 - weight) / 65536) * 90 / 256 + 2;
        percent = (percent * scale) / 100;
        if (c_idx != 0) percent = percent / 2 + 1;
        if (chance(percent))
          blk.set(x, y, chance(50) ? -int'(magnitude(weight)) : int'(magnitude(weight)));
      end
    end
    if (blk.nonzero_count() == 0)
      blk.set(below(side / 2 + 1) % side, below(2), chance(50) ? 1 : -1);
    if (sign_hiding) hevc_apply_sign_hiding(blk);
    return blk;
  endfunction

  // an H.264 block of any category; about one in five is left empty
  function slp_block avc_block(int unsigned cat, int unsigned blk_idx = 0, int unsigned c_idx = 0,
                               int unsigned blk_tag = 0, bit field = 0);
    slp_block blk;
    int unsigned max_coeff;
    int unsigned density;

    blk = slp_block::avc(cat, blk_idx, c_idx, blk_tag);
    if (chance(20)) return blk;
    max_coeff = avc_max_coeff(cat);
    density   = range(10, 90);
    for (int unsigned i = 0; i < max_coeff; i++) begin
      if (chance(density * (max_coeff - i) / max_coeff + 4))
        blk.coef[avc_slot(
            cat, field, i
        )] = (chance(
            50
        ) ? -1 : 1) * int'(magnitude(
            (i * 256) / max_coeff
        ));
    end
    if (blk.nonzero_count() == 0)
      blk.coef[avc_slot(cat, field, below(max_coeff))] = chance(50) ? -1 : 1;
    return blk;
  endfunction

  function int either_sign(int unsigned magnitude);
    return chance(50) ? -int'(magnitude) : int'(magnitude);
  endfunction

  // a level of 1 to max_level, of either sign
  function int signed_level(int unsigned max_level);
    return either_sign(range(1, max_level));
  endfunction

  // Blocks with every coefficient nonzero. H.265: any scan of a 4x4 or 8x8 block, any
  // chroma index of a 4x4 to 16x16 block.
  function slp_block dense_hevc(int unsigned log2_size, int unsigned max_level,
                                int unsigned blk_tag = 0);
    slp_block blk;
    blk = slp_block::hevc(log2_size, (log2_size <= 4) ? below(3) : 0,
                          (log2_size <= 3) ? below(3) : 0, 0, blk_tag);
    foreach (blk.coef[i]) blk.coef[i] = signed_level(max_level);
    return blk;
  endfunction

  // H.264: luma block blk_idx of category cat, frame scan
  function slp_block dense_avc(int unsigned cat, int unsigned blk_idx, int unsigned blk_tag,
                               int unsigned max_level);
    slp_block blk;
    blk = slp_block::avc(cat, blk_idx, 0, blk_tag);
    for (int unsigned i = 0; i < avc_max_coeff(cat); i++)
    blk.coef[avc_slot(cat, 0, i)] = signed_level(max_level);
    return blk;
  endfunction

  function slp_std_e pick_standard();
    return chance(50) ? StdAvc : StdHevc;
  endfunction

  // a few bins of macroblock or CU syntax on the given context range
  function void syntax_bins(slp_job job, int unsigned ctx_lo, int unsigned ctx_hi);
    int unsigned count;
    int unsigned ctx;
    count = range(0, 5);
    for (int unsigned i = 0; i < count; i++) begin
      ctx = range(ctx_lo, ctx_hi);
      if (job.standard == StdAvc && !avc_ctx_used(job.init_type, ctx)) ctx = 60;
      job.add_regular(ctx, chance(50));
    end
    if (chance(30)) begin
      count = range(1, 16);
      job.add_bypass(count, below(1 << count));
    end
  endfunction

  // the job ends at an end_of_slice_flag of 1, or at a terminate that must end it
  function void end_job(slp_job job);
    job.add_terminate(chance(must_end_percent) ? TermMustEnd : TermEndOfSlice, 1, job.save_dep);
  endfunction

  // A snapshot of either kind, enabled in the descriptor at an address that the host picks.
  // The kind follows from the script's length rather than a draw, so that the scripts of a
  // seed keep their other values.
  function void snapshot(slp_job job);
    slp_snap_e kind;
    kind = (job.items.size() % 2 == 0) ? SnapWpp : SnapDep;
    if (kind == SnapWpp) job.save_wpp = 1;
    else job.save_dep = 1;
    job.add_snapshot(kind);
  endfunction

  // pcm_flag or I_PCM path: terminate 1, aligned raw bytes, re-initialization
  function void pcm(slp_job job, int unsigned bytes);
    job.add_terminate(TermPcm, 1);
    for (int unsigned i = 0; i < bytes; i += 2) begin
      if (i + 1 < bytes) job.add_raw(16, below(1 << 16), i == 0, i + 2 >= bytes);
      else job.add_raw(8, below(256), i == 0, 1);
    end
  endfunction

  function slp_job avc_job(int unsigned tag = 0);
    slp_job job;
    slp_unit_t unit;
    int unsigned width;
    int unsigned first;
    int unsigned count;
    int unsigned addr;
    int unsigned cbp_luma;
    int unsigned cbp_chroma;
    int unsigned widths[6] = '{1, 2, 3, 5, 11, 45};

    job = new(StdAvc, range(0, 3), range(0, QpMax), tag);
    job.field_pic = chance(30);
    job.zero_prefix = range(0, 2);
    job.add_begin();
    width = chance(50) ? widths[below(6)] : range(1, 120);
    first = below(3 * width);
    count = range(1, max_mbs);

    for (int unsigned j = 0; j < count; j++) begin
      addr = first + j;
      unit = '0;
      unit.mb_x = 9'(addr % width);
      unit.left_avail = (addr % width != 0) && (j != 0);
      unit.above_avail = (addr >= first + width);
      unit.intra = (job.init_type == 0) || chance(30);
      unit.skip = !unit.intra && chance(25);
      unit.ipcm = unit.intra && chance(4);
      unit.intra16x16 = unit.intra && !unit.ipcm && chance(35);
      cbp_luma = unit.intra16x16 ? (chance(50) ? 15 : 0) : below(16);
      cbp_chroma = below(3);
      unit.cbp = (unit.skip || unit.ipcm) ? 6'd0 : 6'(cbp_chroma * 16 + cbp_luma);

      if (j != 0) job.add_terminate(TermEndOfSlice, 0);
      job.add_unit(unit);
      syntax_bins(job, 0, 84);
      if (unit.ipcm) begin
        pcm(job, chance(50) ? 384 : range(1, 40));
      end else if (!unit.skip) begin
        if (unit.intra && chance(20)) job.add_terminate(TermPcm, 0);
        if (chance(15)) snapshot(job);
        if (unit.intra16x16) begin
          job.add_residual(avc_block(0, 0, 0, job.block_count(), job.field_pic));
          if (cbp_luma == 15)
            for (int unsigned b = 0; b < 16; b++)
            job.add_residual(avc_block(1, b, 0, job.block_count(), job.field_pic));
        end else begin
          for (int unsigned b = 0; b < 16; b++)
          if (cbp_luma[b/4]) job.add_residual(avc_block(2, b, 0, job.block_count(), job.field_pic));
        end
        if (cbp_chroma != 0)
          for (int unsigned c = 1; c <= 2; c++)
          job.add_residual(avc_block(3, 0, c, job.block_count(), job.field_pic));
        if (cbp_chroma == 2)
          for (int unsigned c = 1; c <= 2; c++)
          for (int unsigned b = 0; b < 4; b++)
          job.add_residual(avc_block(4, b, c, job.block_count(), job.field_pic));
      end
    end
    end_job(job);
    return job;
  endfunction

  function slp_job hevc_job(int unsigned tag = 0);
    slp_job job;
    int unsigned count;
    int unsigned log2_size;
    int unsigned scan_idx;
    int unsigned qp;
    bit tq_bypass;

    job = new(StdHevc, range(0, 2), range(0, QpMax), tag);
    job.sign_hiding = chance(60);
    job.zero_prefix = range(0, 2);
    job.add_begin();
    count = range(1, max_cus);
    qp = chance(50) ? 22 : range(10, 45);

    for (int unsigned j = 0; j < count; j++) begin
      if (j != 0) job.add_terminate(TermEndOfSlice, 0);
      syntax_bins(job, HevcSaoMerge, HevcTransformSkip + 1);
      if (chance(5)) begin
        pcm(job, range(1, 96));
        continue;
      end
      if (chance(10)) job.add_terminate(TermPcm, 0);
      if (chance(10)) snapshot(job);
      tq_bypass = chance(10);
      log2_size = range(2, 5);
      job.add_regular(HevcCbfLuma + below(2), 1);
      scan_idx = (log2_size <= 3 || !conforming_scans) ? below(3) : 0;
      job.add_residual(hevc_block(
                       log2_size, 0, scan_idx, tq_bypass, job.sign_hiding, qp, job.block_count()));
      for (int unsigned c = 1; c <= 2; c++) begin
        if (!chance(60)) continue;
        job.add_regular(HevcCbfChroma + below(5), 1);
        log2_size = range(2, 4);
        scan_idx  = (log2_size == 2 || !conforming_scans) ? below(3) : 0;
        job.add_residual(
            hevc_block(log2_size, c, scan_idx, tq_bypass, job.sign_hiding, qp, job.block_count()));
      end
    end
    end_job(job);
    return job;
  endfunction

  function slp_job random_job(int unsigned tag = 0);
    return chance(50) ? avc_job(tag) : hevc_job(tag);
  endfunction

  // throughput workload: H.265 16x16 and 32x32 luma blocks with QP 22 statistics
  function slp_job hevc_throughput_job(int unsigned blocks, int unsigned tag = 0,
                                       bit sign_hiding = 1);
    slp_job job;
    job = new(StdHevc, range(0, 2), 22, tag);
    job.sign_hiding = sign_hiding;
    job.add_begin();
    for (int unsigned b = 0; b < blocks; b++)
    job.add_residual(hevc_block(chance(50) ? 4 : 5, 0, 0, 0, sign_hiding, 22, b));
    job.add_terminate(TermMustEnd, 1);
    return job;
  endfunction

  // 32x32 (or any size) block whose last coefficient sits at the final scan position
  function slp_block corner_last_final(int unsigned log2_size = 5, int unsigned c_idx = 0,
                                       int unsigned scan_idx = 0, bit sign_hiding = 0);
    slp_block blk;
    blk = hevc_block(log2_size, c_idx, scan_idx, 0, 0, 22);
    blk.set(blk.side() - 1, blk.side() - 1, chance(50) ? 1 : -1);
    if (sign_hiding) hevc_apply_sign_hiding(blk);
    return blk;
  endfunction

  // The longest legal escape. H.265: nine coefficients in one 4x4 sub-block, so the
  // ninth (-32768, at DC) takes baseLevel 1 with cRiceParam 0 and needs 17 prefix
  // ones. H.264: -32768 needs 14 TU ones and 14 EG0 prefix ones.
  function slp_block corner_longest_escape(slp_std_e standard);
    slp_block blk;
    int unsigned scan[$];
    if (standard == StdAvc) begin
      blk = slp_block::avc(2, below(16));
      blk.coef[avc_scan(0, below(16))] = -32768;
      return blk;
    end
    blk = slp_block::hevc(2);
    hevc_scan(2, 0, scan);
    for (int unsigned p = 1; p < 9; p++) blk.coef[scan[p]] = (p == 8) ? 2 : 1;
    blk.coef[scan[0]] = -32768;
    return blk;
  endfunction

  // one sub-block whose first and last significant scan positions are distance apart
  function slp_block corner_sign_hiding(int unsigned distance, int unsigned log2_size = 2,
                                        int unsigned scan_idx = 0);
    slp_block blk;
    int unsigned first;
    blk   = slp_block::hevc(log2_size, 0, scan_idx);
    first = below(16 - distance);
    for (int unsigned p = first; p <= first + distance; p++)
    if (p == first || p == first + distance || chance(50))
      blk.coef[hevc_coef_pos(
          log2_size, scan_idx, 0, p
      )] = (chance(
          50
      ) ? -1 : 1) * int'(range(
          1, 5
      ));
    hevc_apply_sign_hiding(blk);
    return blk;
  endfunction
endclass
