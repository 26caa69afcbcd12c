// H.265 residual_coding of version 1, without transform skip
class slp_hevc_walk;

  static function int unsigned last_base(int unsigned prefix);
    return (1 << ((prefix >> 1) - 1)) * (2 + (prefix & 1));
  endfunction

  static function int unsigned last_prefix_of(int unsigned value);
    int unsigned prefix;
    if (value < 4) return value;
    prefix = 4;
    while (value >= last_base(prefix) + (1 << ((prefix >> 1) - 1))) prefix++;
    return prefix;
  endfunction

  // last_sig_coeff prefix (TR) and suffix (FL) of one coordinate
  function int unsigned last_prefix(slp_coder coder, int unsigned log2_size, int unsigned c_idx,
                                    int unsigned base_ctx, int unsigned value);
    int unsigned c_max;
    int unsigned prefix;
    int unsigned coded;

    c_max  = (log2_size << 1) - 1;
    coded  = last_prefix_of(value);
    prefix = 0;
    while (prefix < c_max) begin
      if (!coder.regular(base_ctx + hevc_last_ctx(log2_size, c_idx, prefix), prefix < coded)) break;
      prefix++;
    end
    return prefix;
  endfunction

  function int unsigned last_suffix(slp_coder coder, int unsigned prefix, int unsigned value);
    if (prefix <= 3) return prefix;
    return last_base(prefix) + coder.bypass_bits((prefix >> 1) - 1, value - last_base(prefix));
  endfunction

  // coeff_abs_level_remaining: TR prefix with cMax 4 << rice, then EGk with k = rice + 1
  function int unsigned remaining(slp_coder coder, int unsigned rice, int unsigned value);
    int unsigned ones;
    int unsigned k;
    int unsigned rest;

    if (coder.encode) begin
      if ((value >> rice) < 4) begin
        for (int unsigned i = 0; i < (value >> rice); i++) void'(coder.bypass(1));
        void'(coder.bypass(0));
        void'(coder.bypass_bits(rice, value));
      end else begin
        for (int unsigned i = 0; i < 4; i++) void'(coder.bypass(1));
        rest = value - (4 << rice);
        k = rice + 1;
        while (rest >= (1 << k)) begin
          void'(coder.bypass(1));
          rest -= 1 << k;
          k++;
        end
        void'(coder.bypass(0));
        void'(coder.bypass_bits(k, rest));
      end
      return value;
    end

    ones = 0;
    while (coder.bypass(
        0
    )) begin
      ones++;
      if (ones > HevcRemPrefixMax) begin
        coder.fail(ErrEgkPrefix);
        return 0;
      end
    end
    if (ones < 4) return (ones << rice) + coder.bypass_bits(rice, 0);
    k = rice + 1 + (ones - 4);
    return (4 << rice) + (((1 << (ones - 4)) - 1) << (rice + 1)) + coder.bypass_bits(k, 0);
  endfunction

  // Codes one block. In the encoder blk holds the levels, in the decoder they are
  // written into blk.
  function void residual(slp_coder coder, slp_block blk, bit sign_hiding);
    int unsigned log2_size;
    int unsigned side;
    int unsigned c_idx;
    int unsigned scan_idx;
    int unsigned sb_side;
    int unsigned sb_scan[$];
    int unsigned in_scan[$];
    int last_sb;
    int last_p;
    int unsigned last_x;
    int unsigned last_y;
    int unsigned coded_x;
    int unsigned coded_y;
    int unsigned prefix_x;
    int unsigned prefix_y;
    bit csbf[64];
    int unsigned c1;
    int unsigned sb_pos;
    int unsigned xs;
    int unsigned ys;
    int unsigned right;
    int unsigned below;
    bit infer_dc;
    bit sig[16];
    bit gt1[16];
    bit gt2[16];
    bit sign[16];
    int unsigned abs_in[16];
    int unsigned pos[16];
    bit any;
    int unsigned ctx_set;
    int unsigned num_gt1;
    int last_gt1;
    int first_sig;
    int last_sig;
    bit hidden;
    int unsigned num_sig;
    int unsigned sum_abs;
    int unsigned rice;
    int unsigned base;
    int unsigned rem;
    int unsigned abs_value;
    int level;
    bit out_of_range;

    log2_size = blk.log2_size;
    side = 1 << log2_size;
    c_idx = blk.c_idx;
    scan_idx = blk.scan_idx;
    sb_side = side / 4;
    hevc_scan(log2_size - 2, scan_idx, sb_scan);
    hevc_scan(2, scan_idx, in_scan);

    // last significant position in the encoder
    last_sb = -1;
    last_p  = -1;
    last_x  = 0;
    last_y  = 0;
    if (coder.encode) begin
      for (int s = sb_scan.size() - 1; s >= 0 && last_sb < 0; s--) begin
        for (int p = 15; p >= 0; p--) begin
          xs = (sb_scan[s] % sb_side) * 4 + in_scan[p] % 4;
          ys = (sb_scan[s] / sb_side) * 4 + in_scan[p] / 4;
          if (blk.get(xs, ys) != 0) begin
            last_sb = s;
            last_p  = p;
            last_x  = xs;
            last_y  = ys;
            break;
          end
        end
      end
      if (last_sb < 0) begin
        coder.fail(ErrRecordEmpty);
        return;
      end
    end else begin
      blk.clear();
    end

    // last_sig_coeff prefixes and suffixes, swapped for the vertical scan
    coded_x  = (scan_idx == 2) ? last_y : last_x;
    coded_y  = (scan_idx == 2) ? last_x : last_y;
    prefix_x = last_prefix(coder, log2_size, c_idx, HevcLastX, coded_x);
    prefix_y = last_prefix(coder, log2_size, c_idx, HevcLastY, coded_y);
    coded_x  = last_suffix(coder, prefix_x, coded_x);
    coded_y  = last_suffix(coder, prefix_y, coded_y);
    if (coder.failed) return;
    last_x = (scan_idx == 2) ? coded_y : coded_x;
    last_y = (scan_idx == 2) ? coded_x : coded_y;
    if (!coder.encode) begin
      if (last_x >= side || last_y >= side) begin
        coder.fail(ErrLastPos);
        return;
      end
      for (int s = sb_scan.size() - 1; s >= 0 && last_sb < 0; s--) begin
        for (int p = 15; p >= 0; p--) begin
          if ((sb_scan[s] % sb_side) * 4 + in_scan[p] % 4 == last_x
                && (sb_scan[s] / sb_side) * 4 + in_scan[p] / 4 == last_y) begin
            last_sb = s;
            last_p  = p;
            break;
          end
        end
      end
    end

    foreach (csbf[i]) csbf[i] = 0;
    c1 = 1;
    for (int i = last_sb; i >= 0 && !coder.failed; i--) begin
      sb_pos = sb_scan[i];
      xs = sb_pos % sb_side;
      ys = sb_pos / sb_side;
      right = (xs + 1 < sb_side) ? 32'(csbf[sb_pos+1]) : 0;
      below = (ys + 1 < sb_side) ? 32'(csbf[sb_pos+sb_side]) : 0;
      for (int unsigned p = 0; p < 16; p++) begin
        pos[p] = (ys * 4 + in_scan[p] / 4) * side + xs * 4 + in_scan[p] % 4;
        abs_in[p] = (blk.coef[pos[p]] < 0) ? -blk.coef[pos[p]] : blk.coef[pos[p]];
        sig[p] = 0;
        gt1[p] = 0;
        gt2[p] = 0;
        sign[p] = 0;
      end

      // coded_sub_block_flag
      infer_dc = 0;
      if (i < last_sb && i > 0) begin
        csbf[sb_pos] = coder.regular(HevcCsbf + ((right + below > 0) ? 1 : 0) + (c_idx > 0 ? 2 : 0),
                                     blk.sub_coded(xs, ys));
        infer_dc = 1;
      end else begin
        csbf[sb_pos] = 1;
      end

      // sig_coeff_flag
      if (i == last_sb) sig[last_p] = 1;
      for (int p = (i == last_sb) ? last_p - 1 : 15; p >= 0; p--) begin
        if (csbf[sb_pos] && (p > 0 || !infer_dc)) begin
          sig[p] = coder.regular(
              HevcSig + hevc_sig_ctx(
                  log2_size, c_idx, scan_idx, pos[p] % side, pos[p] / side, right + 2 * below
              ),
              abs_in[p] != 0
          );
          if (sig[p]) infer_dc = 0;
        end else if (csbf[sb_pos] && p == 0) begin
          sig[p] = 1;
        end
      end

      // greater1 flags
      any = 0;
      foreach (sig[p]) any |= sig[p];
      if (!any) continue;
      ctx_set = (i == 0 || c_idx > 0) ? 0 : 2;
      if (c1 == 0) ctx_set++;
      c1 = 1;
      num_gt1 = 0;
      last_gt1 = -1;
      first_sig = 16;
      last_sig = -1;
      for (int p = 15; p >= 0; p--) begin
        if (!sig[p]) continue;
        if (num_gt1 < 8) begin
          gt1[p] = coder.regular(HevcGt1 + ctx_set * 4 + c1 + (c_idx > 0 ? 16 : 0), abs_in[p] > 1);
          num_gt1++;
          if (gt1[p]) begin
            c1 = 0;
            if (last_gt1 < 0) last_gt1 = p;
          end else if (c1 > 0 && c1 < 3) begin
            c1++;
          end
        end
        if (last_sig < 0) last_sig = p;
        first_sig = p;
      end
      hidden = sign_hiding && !blk.tq_bypass && (last_sig - first_sig > 3);

      // greater2 flag and signs
      if (last_gt1 >= 0)
        gt2[last_gt1] = coder.regular(
            HevcGt2 + ctx_set + (c_idx > 0 ? 4 : 0), abs_in[last_gt1] > 2
        );
      for (int p = 15; p >= 0; p--)
      if (sig[p] && (!hidden || p != first_sig)) sign[p] = coder.bypass(blk.coef[pos[p]] < 0);

      // remaining levels
      num_sig = 0;
      sum_abs = 0;
      out_of_range = 0;
      rice = 0;
      for (int p = 15; p >= 0 && !coder.failed; p--) begin
        if (!sig[p]) continue;
        base = 1 + gt1[p] + gt2[p];
        rem  = 0;
        if (base == ((num_sig < 8) ? ((p == last_gt1) ? 3 : 2) : 1)) begin
          rem = remaining(coder, rice, abs_in[p] - base);
          if (base + rem > 3 * (1 << rice) && rice < 4) rice++;
        end
        abs_value = base + rem;
        level = sign[p] ? -int'(abs_value) : int'(abs_value);
        if (hidden) begin
          sum_abs += abs_value;
          if (p == first_sig && sum_abs % 2 == 1) level = -level;
        end
        num_sig++;
        if (coder.failed) break;
        if (coder.encode) begin
          if (level != blk.coef[pos[p]]) coder.fail(ErrSignParity);
        end else if (abs_value > 32768 || level < LevelMin || level > LevelMax) begin
          out_of_range = 1;
        end else begin
          blk.coef[pos[p]] = level;
        end
      end

      // the range fails at the sub-block's last bin, once the hidden sign is known
      if (out_of_range && !coder.failed) coder.fail(ErrLevelRange);
    end
  endfunction
endclass
