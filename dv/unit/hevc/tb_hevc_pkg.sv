// Written from ITU-T H.265, 7.3.8.11 (residual_coding), 9.3.3 (binarizations)
// and 9.3.4.2 (ctxInc derivation).
package tb_hevc_pkg;

  import slp_pkg::*;

  typedef struct {
    bit regular;
    int ctx;
    bit value;
  } tb_bin_t;

  typedef struct {
    int log2_size;
    int c_idx;
    int scan_idx;
    bit tq_bypass;
    int blk_tag;
    int coef[];
  } tb_block_t;

  typedef logic [AxiDataW-1:0] tb_beat_t;

  // ScanOrder for a square of side 1 << log2_side, entry i is {x, y} as x + 16 * y
  function automatic void scan_order(input int log2_side, input int scan_idx, output int pos[$]);
    int side;
    int x;
    int y;
    pos.delete();
    side = 1 << log2_side;
    if (scan_idx == 1) begin
      for (y = 0; y < side; y++) for (x = 0; x < side; x++) pos.push_back(x + 16 * y);
    end else if (scan_idx == 2) begin
      for (x = 0; x < side; x++) for (y = 0; y < side; y++) pos.push_back(x + 16 * y);
    end else begin
      x = 0;
      y = 0;
      while (pos.size() < side * side) begin
        while (y >= 0) begin
          if (x < side && y < side) pos.push_back(x + 16 * y);
          y--;
          x++;
        end
        y = x;
        x = 0;
      end
    end
  endfunction

  function automatic void put_regular(ref tb_bin_t stream[$], input int ctx, input bit value);
    tb_bin_t b;
    b.regular = 1;
    b.ctx = ctx;
    b.value = value;
    stream.push_back(b);
  endfunction

  function automatic void put_bypass(ref tb_bin_t stream[$], input bit value);
    tb_bin_t b;
    b.regular = 0;
    b.ctx = 0;
    b.value = value;
    stream.push_back(b);
  endfunction

  // smallest value of each last_sig_coeff prefix
  function automatic int last_min(input int prefix);
    if (prefix <= 3) return prefix;
    return (1 << ((prefix >> 1) - 1)) * (2 + (prefix & 1));
  endfunction

  function automatic void put_last(ref tb_bin_t stream[$], input int log2_size, input int c_idx,
                                   input bit is_y, input int prefix);
    int offset;
    int shift;
    int cmax;
    cmax = (log2_size << 1) - 1;
    if (c_idx == 0) begin
      offset = 3 * (log2_size - 2) + ((log2_size - 1) >> 2);
      shift  = (log2_size + 1) >> 2;
    end else begin
      offset = 15;
      shift  = log2_size - 2;
    end
    for (int b = 0; b < cmax; b++) begin
      if (b > prefix) break;
      put_regular(stream, (is_y ? HevcLastY : HevcLastX) + offset + (b >> shift), b < prefix);
    end
  endfunction

  function automatic void put_fl(ref tb_bin_t stream[$], input int value, input int len);
    for (int i = len - 1; i >= 0; i--) put_bypass(stream, (value >> i) & 1);
  endfunction

  // coeff_abs_level_remaining: TR prefix with cMax 4 << rice, then EG(rice + 1)
  function automatic void put_remaining(ref tb_bin_t stream[$], input int value, input int rice);
    int cmax;
    int prefix;
    int abs_v;
    int k;
    cmax   = 4 << rice;
    prefix = (value < cmax) ? value : cmax;
    if ((prefix >> rice) < 4) begin
      for (int i = 0; i < (prefix >> rice); i++) put_bypass(stream, 1);
      put_bypass(stream, 0);
      put_fl(stream, prefix - ((prefix >> rice) << rice), rice);
    end else begin
      for (int i = 0; i < 4; i++) put_bypass(stream, 1);
      abs_v = value - cmax;
      k = rice + 1;
      while (abs_v >= (1 << k)) begin
        put_bypass(stream, 1);
        abs_v -= 1 << k;
        k++;
      end
      put_bypass(stream, 0);
      put_fl(stream, abs_v, k);
    end
  endfunction

  function automatic int sig_ctx_inc(input int log2_size, input int c_idx, input int scan_idx,
                                     input int xc, input int yc, input int prev_csbf);
    int ctx_idx_map[16] = '{0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};
    int sig;
    int xp;
    int yp;
    xp = xc & 3;
    yp = yc & 3;
    if (log2_size == 2) begin
      sig = ctx_idx_map[(yc<<2)+xc];
    end else if (xc + yc == 0) begin
      sig = 0;
    end else begin
      if (prev_csbf == 0) sig = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
      else if (prev_csbf == 1) sig = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
      else if (prev_csbf == 2) sig = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
      else sig = 2;
      if (c_idx == 0) begin
        if ((xc >> 2) + (yc >> 2) > 0) sig += 3;
        if (log2_size == 3) sig += (scan_idx == 0) ? 9 : 15;
        else sig += 21;
      end else begin
        if (log2_size == 3) sig += 9;
        else sig += 12;
      end
    end
    return (c_idx == 0) ? sig : 27 + sig;
  endfunction

  // stream of one residual_coding() in coding order
  function automatic void code_block(input tb_block_t blk, input bit sign_hiding,
                                     ref tb_bin_t stream[$]);
    int side;
    int width;
    int sb_scan[$];
    int pos_scan[$];
    int last_i;
    int last_n;
    int last_x;
    int last_y;
    int code_x;
    int code_y;
    int px;
    int py;
    int cmax;
    int csbf[8][8];
    bit sig[16];
    int level[16];
    int xs;
    int ys;
    int xc;
    int yc;
    int start;
    bit infer_dc;
    int ctx_set;
    int greater1;
    bit g1_seen;
    int g1_saved;
    bit g1_last_flag;
    int last_g1ctx;
    int num_g1;
    int first_sig;
    int last_sig;
    int last_g1_pos;
    bit g1_flag[16];
    bit g2_flag;
    bit hidden;
    int num_sig;
    int rice;
    int base;
    int prev_csbf;
    bit first_in_sb;
    int sum_abs;

    side  = 1 << blk.log2_size;
    width = side / 4;
    scan_order(blk.log2_size - 2, blk.scan_idx, sb_scan);
    scan_order(2, blk.scan_idx, pos_scan);
    cmax   = (blk.log2_size << 1) - 1;

    // last significant position in scan order
    last_i = -1;
    last_n = -1;
    for (int i = width * width - 1; i >= 0 && last_i < 0; i--) begin
      for (int n = 15; n >= 0; n--) begin
        xc = (sb_scan[i] % 16) * 4 + pos_scan[n] % 16;
        yc = (sb_scan[i] / 16) * 4 + pos_scan[n] / 16;
        if (blk.coef[(yc)*(1<<blk.log2_size)+xc] != 0) begin
          last_i = i;
          last_n = n;
          last_x = xc;
          last_y = yc;
          break;
        end
      end
    end
    if (last_i < 0) $fatal(1, "code_block: empty block");

    code_x = (blk.scan_idx == 2) ? last_y : last_x;
    code_y = (blk.scan_idx == 2) ? last_x : last_y;
    px = 0;
    py = 0;
    for (int p = 0; p <= cmax; p++) begin
      if (last_min(p) <= code_x) px = p;
      if (last_min(p) <= code_y) py = p;
    end
    put_last(stream, blk.log2_size, blk.c_idx, 0, px);
    put_last(stream, blk.log2_size, blk.c_idx, 1, py);
    if (px > 3) put_fl(stream, code_x - last_min(px), (px >> 1) - 1);
    if (py > 3) put_fl(stream, code_y - last_min(py), (py >> 1) - 1);

    foreach (csbf[i, j]) csbf[i][j] = 0;
    g1_seen = 0;
    g1_saved = 0;
    g1_last_flag = 0;
    for (int i = last_i; i >= 0; i--) begin
      xs = sb_scan[i] % 16;
      ys = sb_scan[i] / 16;
      for (int n = 0; n < 16; n++) begin
        xc = xs * 4 + pos_scan[n] % 16;
        yc = ys * 4 + pos_scan[n] / 16;
        level[n] = blk.coef[(yc)*(1<<blk.log2_size)+xc];
        sig[n] = 0;
      end
      prev_csbf = 0;
      if (xs < width - 1) prev_csbf += csbf[xs+1][ys];
      if (ys < width - 1) prev_csbf += 2 * csbf[xs][ys+1];

      // coded_sub_block_flag
      infer_dc = 0;
      if (i < last_i && i > 0) begin
        csbf[xs][ys] = 0;
        for (int n = 0; n < 16; n++) if (level[n] != 0) csbf[xs][ys] = 1;
        put_regular(stream, HevcCsbf + ((prev_csbf != 0) ? 1 : 0) + ((blk.c_idx != 0) ? 2 : 0),
                    csbf[xs][ys]);
        infer_dc = 1;
      end else begin
        csbf[xs][ys] = 1;
      end

      // sig_coeff_flag
      start = 15;
      if (i == last_i) begin
        start = last_n - 1;
        sig[last_n] = 1;
      end
      for (int n = start; n >= 0; n--) begin
        xc = xs * 4 + pos_scan[n] % 16;
        yc = ys * 4 + pos_scan[n] / 16;
        if (csbf[xs][ys] && (n > 0 || !infer_dc)) begin
          sig[n] = (level[n] != 0);
          put_regular(stream, HevcSig + sig_ctx_inc(
                      blk.log2_size, blk.c_idx, blk.scan_idx, xc, yc, prev_csbf), sig[n]);
          if (sig[n]) infer_dc = 0;
        end else if (csbf[xs][ys] && n == 0 && infer_dc) begin
          sig[0] = 1;
        end
      end
      for (int n = 0; n < 16; n++) begin
        if (sig[n] != (level[n] != 0)) $fatal(1, "code_block: significance map mismatch");
      end

      // coeff_abs_level_greater1_flag, with ctxSet and greater1Ctx of 9.3.4.2.6
      first_sig = 16;
      last_sig = -1;
      num_g1 = 0;
      last_g1_pos = -1;
      first_in_sb = 1;
      ctx_set = 0;
      greater1 = 1;
      for (int n = 15; n >= 0; n--) begin
        g1_flag[n] = 0;
        if (!sig[n]) continue;
        if (num_g1 < 8) begin
          if (first_in_sb) begin
            ctx_set = (i == 0 || blk.c_idx > 0) ? 0 : 2;
            if (!g1_seen) begin
              last_g1ctx = 1;
            end else begin
              last_g1ctx = g1_saved;
              if (last_g1ctx > 0) last_g1ctx = g1_last_flag ? 0 : last_g1ctx + 1;
            end
            if (last_g1ctx == 0) ctx_set++;
            greater1 = 1;
            first_in_sb = 0;
          end else if (greater1 > 0) begin
            greater1 = g1_last_flag ? 0 : greater1 + 1;
          end
          g1_flag[n] = (level[n] > 1 || level[n] < -1);
          put_regular(
              stream,
              HevcGt1 + ctx_set * 4 + ((greater1 > 3) ? 3 : greater1) + ((blk.c_idx > 0) ? 16 : 0),
              g1_flag[n]);
          g1_seen = 1;
          g1_saved = greater1;
          g1_last_flag = g1_flag[n];
          num_g1++;
          if (g1_flag[n] && last_g1_pos < 0) last_g1_pos = n;
        end
        if (last_sig < 0) last_sig = n;
        first_sig = n;
      end
      if (last_sig < 0) continue;
      hidden  = sign_hiding && !blk.tq_bypass && (last_sig - first_sig > 3);

      // coeff_abs_level_greater2_flag
      g2_flag = 0;
      if (last_g1_pos >= 0) begin
        g2_flag = (level[last_g1_pos] > 2 || level[last_g1_pos] < -2);
        put_regular(stream, HevcGt2 + ctx_set + ((blk.c_idx > 0) ? 4 : 0), g2_flag);
      end

      // sign_flag
      for (int n = 15; n >= 0; n--) begin
        if (sig[n] && (!hidden || n != first_sig)) put_bypass(stream, level[n] < 0);
      end

      // coeff_abs_level_remaining
      num_sig = 0;
      rice = 0;
      sum_abs = 0;
      for (int n = 15; n >= 0; n--) begin
        if (!sig[n]) continue;
        base = 1 + g1_flag[n] + ((n == last_g1_pos) ? g2_flag : 0);
        if (base == ((num_sig < 8) ? ((n == last_g1_pos) ? 3 : 2) : 1)) begin
          put_remaining(stream, ((level[n] < 0) ? -level[n] : level[n]) - base, rice);
          if (((level[n] < 0) ? -level[n] : level[n]) > 3 * (1 << rice) && rice < 4) rice++;
        end else if (((level[n] < 0) ? -level[n] : level[n]) != base) begin
          $fatal(1, "code_block: level needs a remaining value that is not coded");
        end
        sum_abs += (level[n] < 0) ? -level[n] : level[n];
        num_sig++;
      end
      if (hidden && ((sum_abs & 1) != (level[first_sig] < 0))) begin
        $fatal(1, "code_block: hidden sign disagrees with parity");
      end
    end
  endfunction

  // record beats as the decoder writes them: sub-blocks in decoding order, then the header
  function automatic void decoder_beats(input tb_block_t blk, output tb_beat_t beats[$],
                                        output int sb_count);
    int width;
    int sb_scan[$];
    logic [63:0] bitmap;
    slp_rec_hdr_t hdr;
    tb_beat_t beat;
    bit any;
    int xs;
    int ys;
    int v;
    beats.delete();
    width = (1 << blk.log2_size) / 4;
    scan_order(blk.log2_size - 2, blk.scan_idx, sb_scan);
    bitmap   = '0;
    sb_count = 0;
    for (int i = width * width - 1; i >= 0; i--) begin
      xs  = sb_scan[i] % 16;
      ys  = sb_scan[i] / 16;
      any = 0;
      for (int k = 0; k < 16; k++) begin
        if (blk.coef[(ys*4+k/4)*(1<<blk.log2_size)+xs*4+k%4] != 0) any = 1;
      end
      if (!any) continue;
      bitmap[ys*width+xs] = 1'b1;
      sb_count++;
      for (int h = 0; h < 2; h++) begin
        beat = '0;
        for (int k = 0; k < 8; k++) begin
          v = blk.coef[(ys*4+(8*h+k)/4)*(1<<blk.log2_size)+xs*4+(8*h+k)%4];
          beat[16*k+:16] = 16'(v);
        end
        beats.push_back(beat);
      end
    end
    hdr = '0;
    hdr.magic = RecordMagic;
    hdr.standard = 1'b1;
    hdr.cbf = 1'b1;
    hdr.tq_bypass = blk.tq_bypass;
    hdr.size_or_cat = 3'(blk.log2_size);
    hdr.c_idx = 2'(blk.c_idx);
    hdr.scan_idx = 2'(blk.scan_idx);
    hdr.sb_count = SbCountW'(sb_count);
    hdr.blk_tag = BlkTagW'(blk.blk_tag);
    hdr.bitmap = bitmap;
    beats.push_back(tb_beat_t'(hdr));
  endfunction

  function automatic slp_resid_t resid_of(input tb_block_t blk);
    slp_resid_t r;
    r = '0;
    r.log2_size = 3'(blk.log2_size);
    r.c_idx = 2'(blk.c_idx);
    r.scan_idx = 2'(blk.scan_idx);
    r.tq_bypass = blk.tq_bypass;
    r.blk_tag = BlkTagW'(blk.blk_tag);
    return r;
  endfunction

  // hidden signs follow the parity of each sub-block's levels
  function automatic void fix_hidden_signs(ref tb_block_t blk, input bit sign_hiding);
    int width;
    int sb_scan [$];
    int pos_scan[$];
    int first;
    int last;
    int sum;
    int xs;
    int ys;
    int idx;
    if (!sign_hiding || blk.tq_bypass) return;
    width = (1 << blk.log2_size) / 4;
    scan_order(blk.log2_size - 2, blk.scan_idx, sb_scan);
    scan_order(2, blk.scan_idx, pos_scan);
    for (int i = 0; i < width * width; i++) begin
      xs = sb_scan[i] % 16;
      ys = sb_scan[i] / 16;
      first = -1;
      last = -1;
      sum = 0;
      for (int n = 0; n < 16; n++) begin
        idx = (ys * 4 + pos_scan[n] / 16) * (1 << blk.log2_size) + xs * 4 + pos_scan[n] % 16;
        if (blk.coef[idx] != 0) begin
          if (first < 0) first = n;
          last = n;
          sum += (blk.coef[idx] < 0) ? -blk.coef[idx] : blk.coef[idx];
        end
      end
      if (first >= 0 && last - first > 3) begin
        idx = (ys * 4 + pos_scan[first] / 16) * (1 << blk.log2_size) + xs * 4 +
            pos_scan[first] % 16;
        if (((blk.coef[idx] < 0) ? 1 : 0) != (sum & 1)) blk.coef[idx] = -blk.coef[idx];
      end
    end
  endfunction

  // a level with a QP 22 like spread: mostly 1 and 2, a geometric tail, rare escapes
  function automatic int draw_level(input int scale);
    int mag;
    int r;
    r = $urandom_range(99);
    if (r < 50) mag = 1;
    else if (r < 72) mag = 2;
    else if (r < 84) mag = 3;
    else if (r < 97) mag = 4 + $urandom_range(scale * 4);
    else mag = 4 + $urandom_range(scale * 60);
    return ($urandom_range(1) != 0) ? -mag : mag;
  endfunction

  // random block: density falls with distance from DC; mode 0 sparse, 1 mixed, 2 dense
  function automatic void random_block(ref tb_block_t blk, input int mode, input bit sign_hiding);
    int side;
    int density;
    int reach;
    side = 1 << blk.log2_size;
    blk.coef = new[side * side];
    foreach (blk.coef[i]) blk.coef[i] = 0;
    for (int y = 0; y < side; y++) begin
      for (int x = 0; x < side; x++) begin
        reach = (x + y) * 8 / side;
        case (mode)
          0: density = (reach < 2) ? 30 : 3;
          1: density = 75 - 8 * reach;
          default: density = 95 - 4 * reach;
        endcase
        if (density < 2) density = 2;
        if ($urandom_range(99) < density) blk.coef[y*side+x] = draw_level((x + y < 4) ? 8 : 2);
      end
    end
    if ($urandom_range(9) == 0) begin
      blk.coef[$urandom_range(side*side-1)] = draw_level(1);
    end
    if (blk.coef.sum() with (int'(item != 0)) == 0) blk.coef[$urandom_range(side*side-1)] = 1;
    fix_hidden_signs(blk, sign_hiding);
  endfunction

endpackage
