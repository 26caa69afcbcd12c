// coded_block_flag state of one macroblock
typedef struct {
  bit valid;
  slp_unit_t unit;
  bit [15:0] luma;
  bit luma_dc;
  bit [1:0] chroma_dc;
  bit [1:0][3:0] chroma_ac;
} slp_avc_mb_t;

// H.264 residual_block_cabac for block categories 0 to 4 (4:2:0, 4x4 transforms)
class slp_avc_walk;
  slp_avc_mb_t cur;
  slp_avc_mb_t left;
  slp_avc_mb_t line [NbrCols];

  function new();
    start_job();
  endfunction

  function void start_job();
    cur  = '{default: 0};
    left = '{default: 0};
    foreach (line[i]) line[i] = '{default: 0};
  endfunction

  // a unit request closes the previous macroblock, which becomes the left one
  function void unit(slp_unit_t value);
    if (cur.valid) begin
      line[cur.unit.mb_x] = cur;
      left = cur;
    end
    cur = '{default: 0};
    cur.valid = 1;
    cur.unit = value;
  endfunction

  // luma4x4BlkIdx to 4x4 column and row inside the macroblock
  static function int unsigned luma_x(int unsigned blk);
    return ((blk / 4) % 2) * 2 + (blk % 4) % 2;
  endfunction

  static function int unsigned luma_y(int unsigned blk);
    return ((blk / 4) / 2) * 2 + (blk % 4) / 2;
  endfunction

  static function int unsigned luma_blk(int unsigned x, int unsigned y);
    return ((y / 2) * 2 + x / 2) * 4 + (y % 2) * 2 + x % 2;
  endfunction

  // condTermFlagN of 9.3.3.1.1.9; side 0 is the left neighbor (A), side 1 above (B)
  function bit cond_term(int unsigned cat, int unsigned blk_idx, int unsigned c_idx, bit side);
    slp_avc_mb_t mb;
    bit available;
    bit trans_avail;
    bit flag;
    int unsigned x;
    int unsigned y;
    int unsigned blk;
    int unsigned b8;
    int unsigned cbp_luma;
    int unsigned cbp_chroma;
    int unsigned plane;

    plane = (c_idx == 2) ? 1 : 0;
    available = 1;
    mb = cur;
    blk = blk_idx;
    x = 0;
    y = 0;

    // neighboring block and its macroblock
    case (cat)
      1, 2: begin
        x = luma_x(blk_idx);
        y = luma_y(blk_idx);
        if (side == 0) begin
          if (x == 0) begin
            available = cur.unit.left_avail;
            mb = left;
            x = 3;
          end else x--;
        end else begin
          if (y == 0) begin
            available = cur.unit.above_avail;
            mb = line[cur.unit.mb_x];
            y = 3;
          end else y--;
        end
        blk = luma_blk(x, y);
      end
      4: begin
        x = blk_idx % 2;
        y = blk_idx / 2;
        if (side == 0) begin
          if (x == 0) begin
            available = cur.unit.left_avail;
            mb = left;
            x = 1;
          end else x--;
        end else begin
          if (y == 0) begin
            available = cur.unit.above_avail;
            mb = line[cur.unit.mb_x];
            y = 1;
          end else y--;
        end
        blk = y * 2 + x;
      end
      default: begin
        available = (side == 0) ? cur.unit.left_avail : cur.unit.above_avail;
        mb = (side == 0) ? left : line[cur.unit.mb_x];
      end
    endcase

    if (!available) return cur.unit.intra;
    if (mb.unit.ipcm) return 1;

    cbp_luma = 32'(mb.unit.cbp[3:0]);
    cbp_chroma = 32'(mb.unit.cbp[5:4]);
    b8 = (y / 2) * 2 + x / 2;
    case (cat)
      0: begin
        trans_avail = mb.unit.intra16x16;
        flag = mb.luma_dc;
      end
      1, 2: begin
        trans_avail = !mb.unit.skip && cbp_luma[b8];
        flag = mb.luma[blk];
      end
      3: begin
        trans_avail = !mb.unit.skip && cbp_chroma != 0;
        flag = mb.chroma_dc[plane];
      end
      default: begin
        trans_avail = !mb.unit.skip && cbp_chroma == 2;
        flag = mb.chroma_ac[plane][blk];
      end
    endcase
    return trans_avail ? flag : 0;
  endfunction

  function int unsigned cbf_inc(int unsigned cat, int unsigned blk_idx, int unsigned c_idx);
    return cond_term(cat, blk_idx, c_idx, 0) + 2 * cond_term(cat, blk_idx, c_idx, 1);
  endfunction

  function void store_cbf(int unsigned cat, int unsigned blk_idx, int unsigned c_idx, bit cbf);
    int unsigned plane;
    plane = (c_idx == 2) ? 1 : 0;
    case (cat)
      0: cur.luma_dc = cbf;
      1, 2: cur.luma[blk_idx%16] = cbf;
      3: cur.chroma_dc[plane] = cbf;
      default: cur.chroma_ac[plane][blk_idx%4] = cbf;
    endcase
  endfunction

  // Codes one block. In the encoder blk holds the levels, in the decoder they are
  // written into blk. Returns the coded_block_flag.
  function bit residual(slp_coder coder, slp_block blk, bit field);
    int unsigned max_coeff;
    int list[16];
    bit sig[16];
    bit cbf;
    int last_idx;
    int num_coeff;
    int unsigned eq1;
    int unsigned gt1;
    int unsigned abs_minus1;
    int unsigned value;
    int unsigned ones;
    int unsigned k;
    bit bin;
    bit sign;
    int level;

    max_coeff = avc_max_coeff(blk.cat);
    last_idx  = -1;
    for (int unsigned i = 0; i < 16; i++) begin
      list[i] = (i < max_coeff) ? blk.coef[avc_slot(blk.cat, field, i)] : 0;
      sig[i]  = 0;
      if (list[i] != 0) last_idx = i;
    end

    // coded_block_flag
    cbf = coder.regular(avc_cbf_ctx(blk.cat, cbf_inc(blk.cat, blk.blk_idx, blk.c_idx)),
                        last_idx >= 0);
    store_cbf(blk.cat, blk.blk_idx, blk.c_idx, cbf);
    if (!coder.encode) blk.clear();
    if (!cbf || coder.failed) return cbf;

    // significance map
    num_coeff = max_coeff;
    for (int i = 0; i < num_coeff - 1; i++) begin
      sig[i] = coder.regular(avc_sig_ctx(blk.cat, field, 0, i), list[i] != 0);
      if (sig[i]) begin
        if (coder.regular(avc_sig_ctx(blk.cat, field, 1, i), i == last_idx)) begin
          num_coeff = i + 1;
          break;
        end
      end
    end
    sig[num_coeff-1] = 1;

    // levels in reverse scan order
    eq1 = 0;
    gt1 = 0;
    for (int i = num_coeff - 1; i >= 0; i--) begin
      if (!sig[i] || coder.failed) continue;
      abs_minus1 = (list[i] < 0) ? -list[i] - 1 : list[i] - 1;

      // prefix, TU with cMax 14
      value = 0;
      for (int unsigned b = 0; b < 14; b++) begin
        bin = coder.regular(avc_abs_ctx(blk.cat, b, eq1, gt1), abs_minus1 > b);
        if (!bin) break;
        value++;
      end

      // suffix, EG0 in bypass
      if (value == 14) begin
        if (coder.encode) begin
          k = 0;
          abs_minus1 -= 14;
          while (abs_minus1 >= (1 << k)) begin
            void'(coder.bypass(1));
            abs_minus1 -= 1 << k;
            k++;
          end
          void'(coder.bypass(0));
          void'(coder.bypass_bits(k, abs_minus1));
          value = (list[i] < 0) ? -list[i] - 1 : list[i] - 1;
        end else begin
          ones = 0;
          while (coder.bypass(
              0
          )) begin
            ones++;
            if (ones > AvcEg0PrefixMax) begin
              coder.fail(ErrEgkPrefix);
              break;
            end
            value += 1 << (ones - 1);
          end
          value += coder.bypass_bits(ones, 0);
        end
      end

      sign = coder.bypass(list[i] < 0);
      if (coder.failed) break;
      level = sign ? -(int'(value) + 1) : int'(value) + 1;
      if (level < LevelMin || level > LevelMax) begin
        coder.fail(ErrLevelRange);
        break;
      end
      if (value == 0) eq1++;
      else gt1++;
      if (!coder.encode) blk.coef[avc_slot(blk.cat, field, i)] = level;
    end
    return cbf;
  endfunction
endclass
