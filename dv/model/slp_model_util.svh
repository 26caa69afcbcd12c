// emulation prevention insertion, zero_prefix zero bytes assumed before rbsp[0]
function automatic void ep_insert(input byte unsigned rbsp[$], input int unsigned zero_prefix,
                                  output byte unsigned nal[$]);
  int unsigned zeros;

  nal.delete();
  zeros = zero_prefix;
  foreach (rbsp[i]) begin
    if (zeros >= 2 && rbsp[i] <= 8'h03) begin
      nal.push_back(8'h03);
      zeros = 0;
    end
    nal.push_back(rbsp[i]);
    zeros = (rbsp[i] == 0) ? zeros + 1 : 0;
  end
endfunction

// emulation prevention removal; nal_index[i] is the escaped offset of rbsp[i]
function automatic void ep_remove(input byte unsigned nal[$], input int unsigned zero_prefix,
                                  output byte unsigned rbsp[$], output int unsigned nal_index[$]);
  int unsigned zeros;

  rbsp.delete();
  nal_index.delete();
  zeros = zero_prefix;
  foreach (nal[i]) begin
    if (zeros >= 2 && nal[i] == 8'h03) begin
      zeros = 0;
      continue;
    end
    rbsp.push_back(nal[i]);
    nal_index.push_back(i);
    zeros = (nal[i] == 0) ? zeros + 1 : 0;
  end
endfunction

// H.264 4x4 scans: raster position (y * 4 + x) of scan index
function automatic int unsigned avc_scan(bit field, int unsigned idx);
  int unsigned frame_scan[16] = '{0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};
  int unsigned field_scan[16] = '{0, 4, 1, 8, 12, 5, 9, 13, 2, 6, 10, 14, 3, 7, 11, 15};
  return field ? field_scan[idx%16] : frame_scan[idx%16];
endfunction

// H.265 ScanOrder for a square of side 1 << log2_side: entry i is y * side + x
function automatic void hevc_scan(input int unsigned log2_side, input int unsigned scan_idx,
                                  output int unsigned pos[$]);
  int unsigned side;
  int x;
  int y;

  pos.delete();
  side = 1 << log2_side;
  case (scan_idx)
    1: begin
      for (int unsigned yy = 0; yy < side; yy++)
      for (int unsigned xx = 0; xx < side; xx++) pos.push_back(yy * side + xx);
    end
    2: begin
      for (int unsigned xx = 0; xx < side; xx++)
      for (int unsigned yy = 0; yy < side; yy++) pos.push_back(yy * side + xx);
    end
    default: begin
      x = 0;
      y = 0;
      while (pos.size() < side * side) begin
        while (y >= 0) begin
          if (x < int'(side) && y < int'(side)) pos.push_back(y * side + x);
          y--;
          x++;
        end
        y = x;
        x = 0;
      end
    end
  endcase
endfunction

// scan position inside a block: sub-block scan index sb, position p in the sub-block
function automatic int unsigned hevc_coef_pos(int unsigned log2_size, int unsigned scan_idx,
                                              int unsigned sb, int unsigned p);
  int unsigned sb_scan [$];
  int unsigned in_scan [$];
  int unsigned sb_side;
  int unsigned x;
  int unsigned y;

  sb_side = 1 << (log2_size - 2);
  hevc_scan(log2_size - 2, scan_idx, sb_scan);
  hevc_scan(2, scan_idx, in_scan);
  x = (sb_scan[sb] % sb_side) * 4 + in_scan[p] % 4;
  y = (sb_scan[sb] / sb_side) * 4 + in_scan[p] / 4;
  return y * (1 << log2_size) + x;
endfunction

// binarizations as strings of '0' and '1', first bin leftmost
function automatic string bins_of(int unsigned value, int unsigned count);
  string text;
  text = "";
  for (int i = int'(count) - 1; i >= 0; i--) text = {text, value[i] ? "1" : "0"};
  return text;
endfunction

function automatic string unary_bins(int unsigned value, int unsigned c_max);
  string text;
  text = "";
  for (int unsigned i = 0; i < value; i++) text = {text, "1"};
  if (value < c_max) text = {text, "0"};
  return text;
endfunction

function automatic string eg_bins(int unsigned value, int unsigned k);
  string text;
  text = "";
  while (value >= (1 << k)) begin
    text = {text, "1"};
    value -= 1 << k;
    k++;
  end
  return {text, "0", bins_of(value, k)};
endfunction

// coeff_abs_level_minus1 of H.264: TU prefix with cMax 14, EG0 suffix
function automatic string avc_ueg0_bins(int unsigned abs_minus1);
  if (abs_minus1 < 14) return unary_bins(abs_minus1, 14);
  return {unary_bins(14, 14), eg_bins(abs_minus1 - 14, 0)};
endfunction

// coeff_abs_level_remaining of H.265 with Rice parameter rice
function automatic string hevc_remaining_bins(int unsigned value, int unsigned rice);
  if ((value >> rice) < 4) return {unary_bins(value >> rice, 4), bins_of(value, rice)};
  return {unary_bins(4, 4), eg_bins(value - (4 << rice), rice + 1)};
endfunction

// H.264 context indices of the residual block syntax
function automatic int unsigned avc_cbf_ctx(int unsigned cat, int unsigned inc);
  int unsigned offset[5] = '{0, 4, 8, 12, 16};
  return AvcCbfOffset + offset[cat%5] + inc;
endfunction

function automatic int unsigned avc_sig_ctx(int unsigned cat, bit field, bit last,
                                            int unsigned list_idx);
  int unsigned offset[5] = '{0, 15, 29, 44, 47};
  int unsigned base;
  int unsigned inc;

  if (last) base = field ? AvcLastFieldOffset : AvcLastFrameOffset;
  else base = field ? AvcSigFieldOffset : AvcSigFrameOffset;
  inc = (cat == 3) ? ((list_idx < 2) ? list_idx : 2) : list_idx;
  return base + offset[cat%5] + inc;
endfunction

function automatic int unsigned avc_abs_ctx(int unsigned cat, int unsigned bin_idx,
                                            int unsigned eq1, int unsigned gt1);
  int unsigned offset[5] = '{0, 10, 20, 30, 39};
  int unsigned inc;
  int unsigned cap;

  if (bin_idx == 0) begin
    inc = (gt1 != 0) ? 0 : ((1 + eq1 < 4) ? 1 + eq1 : 4);
  end else begin
    cap = (cat == 3) ? 3 : 4;
    inc = 5 + ((gt1 < cap) ? gt1 : cap);
  end
  return AvcAbsOffset + offset[cat%5] + inc;
endfunction

function automatic int unsigned avc_max_coeff(int unsigned cat);
  case (cat)
    0, 2: return 16;
    3: return 4;
    default: return 15;
  endcase
endfunction

// raster slot of a coefficient list entry in the record's 4x4 block
function automatic int unsigned avc_slot(int unsigned cat, bit field, int unsigned list_idx);
  case (cat)
    3: return list_idx;
    1, 4: return avc_scan(field, list_idx + 1);
    default: return avc_scan(field, list_idx);
  endcase
endfunction

// H.265 last_sig_coeff prefix context, relative to HevcLastX or HevcLastY
function automatic int unsigned hevc_last_ctx(int unsigned log2_size, int unsigned c_idx,
                                              int unsigned bin_idx);
  int unsigned offset;
  int unsigned shift;

  if (c_idx == 0) begin
    offset = 3 * (log2_size - 2) + ((log2_size - 1) >> 2);
    shift  = (log2_size + 1) >> 2;
  end else begin
    offset = 15;
    shift  = log2_size - 2;
  end
  return offset + (bin_idx >> shift);
endfunction

// H.265 sig_coeff_flag context, relative to HevcSig; prev_csbf is right + 2 * below
function automatic int unsigned hevc_sig_ctx(int unsigned log2_size, int unsigned c_idx,
                                             int unsigned scan_idx, int unsigned x_c,
                                             int unsigned y_c, int unsigned prev_csbf);
  int unsigned ctx_map[16] = '{0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};
  int unsigned sig;
  int unsigned x_p;
  int unsigned y_p;

  if (log2_size == 2) begin
    sig = ctx_map[(y_c<<2)+x_c];
  end else if (x_c + y_c == 0) begin
    sig = 0;
  end else begin
    x_p = x_c & 3;
    y_p = y_c & 3;
    case (prev_csbf)
      0: sig = (x_p + y_p == 0) ? 2 : (x_p + y_p < 3) ? 1 : 0;
      1: sig = (y_p == 0) ? 2 : (y_p == 1) ? 1 : 0;
      2: sig = (x_p == 0) ? 2 : (x_p == 1) ? 1 : 0;
      default: sig = 2;
    endcase
    if (c_idx == 0) begin
      if ((x_c >> 2) + (y_c >> 2) > 0) sig += 3;
      if (log2_size == 3) sig += (scan_idx == 0) ? 9 : 15;
      else sig += 21;
    end else begin
      if (log2_size == 3) sig += 9;
      else sig += 12;
    end
  end
  return (c_idx == 0) ? sig : 27 + sig;
endfunction
