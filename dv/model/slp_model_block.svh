// One transform block as the record stream carries it. Coefficients are in raster
// order of the block (y * side + x). An H.264 block is one 4x4 block: AC blocks
// leave slot 0 empty and a chroma DC block uses slots 0 to 3.
class slp_block;
  slp_std_e standard;
  int unsigned cat;
  int unsigned blk_idx;
  int unsigned c_idx;
  int unsigned log2_size;
  int unsigned scan_idx;
  bit tq_bypass;
  int unsigned blk_tag;
  int coef[];

  function new(slp_std_e kind = StdHevc, int unsigned size_log2 = 2);
    standard = kind;
    log2_size = (kind == StdAvc) ? 2 : size_log2;
    coef = new[1 << (2 * log2_size)];
    foreach (coef[i]) coef[i] = 0;
  endfunction

  static function slp_block avc(int unsigned category, int unsigned index = 0,
                                int unsigned component = 0, int unsigned tag = 0);
    slp_block blk;
    blk = new(StdAvc, 2);
    blk.cat = category;
    blk.blk_idx = index;
    blk.c_idx = (category >= 3 && component == 0) ? 1 : component;
    blk.blk_tag = tag;
    return blk;
  endfunction

  static function slp_block hevc(int unsigned size_log2, int unsigned component = 0,
                                 int unsigned scan = 0, bit bypass = 0, int unsigned tag = 0);
    slp_block blk;
    blk = new(StdHevc, size_log2);
    blk.c_idx = component;
    blk.scan_idx = scan;
    blk.tq_bypass = bypass;
    blk.blk_tag = tag;
    return blk;
  endfunction

  function int unsigned side();
    return 1 << log2_size;
  endfunction

  function int get(int unsigned x, int unsigned y);
    return coef[y*side()+x];
  endfunction

  function void set(int unsigned x, int unsigned y, int value);
    coef[y*side()+x] = value;
  endfunction

  function void clear();
    foreach (coef[i]) coef[i] = 0;
  endfunction

  function slp_block copy();
    slp_block blk;
    blk = new(standard, log2_size);
    blk.cat = cat;
    blk.blk_idx = blk_idx;
    blk.c_idx = c_idx;
    blk.scan_idx = scan_idx;
    blk.tq_bypass = tq_bypass;
    blk.blk_tag = blk_tag;
    foreach (coef[i]) blk.coef[i] = coef[i];
    return blk;
  endfunction

  function bit same_fields(slp_block other);
    if (other == null || other.standard != standard) return 0;
    if (standard == StdAvc)
      return other.cat == cat && other.blk_idx == blk_idx && other.c_idx == c_idx
            && other.blk_tag == blk_tag;
    return other.log2_size == log2_size && other.c_idx == c_idx
          && other.scan_idx == scan_idx && other.tq_bypass == tq_bypass
          && other.blk_tag == blk_tag;
  endfunction

  function bit same(slp_block other);
    if (!same_fields(other) || other.coef.size() != coef.size()) return 0;
    foreach (coef[i]) if (other.coef[i] != coef[i]) return 0;
    return 1;
  endfunction

  function int unsigned nonzero_count();
    int unsigned count;
    count = 0;
    foreach (coef[i]) if (coef[i] != 0) count++;
    return count;
  endfunction

  // sub-block (x, y) holds a nonzero coefficient
  function bit sub_coded(int unsigned xs, int unsigned ys);
    for (int unsigned y = 0; y < 4; y++)
    for (int unsigned x = 0; x < 4; x++) if (get(xs * 4 + x, ys * 4 + y) != 0) return 1;
    return 0;
  endfunction

  // bit ys * width + xs is set for every sub-block with a nonzero coefficient
  function logic [63:0] bitmap();
    logic [63:0] map;
    int unsigned width;

    map = '0;
    if (standard == StdAvc) return (nonzero_count() != 0) ? 64'd1 : 64'd0;
    width = side() / 4;
    for (int unsigned ys = 0; ys < width; ys++)
    for (int unsigned xs = 0; xs < width; xs++) map[ys*width+xs] = sub_coded(xs, ys);
    return map;
  endfunction

  // sub-blocks in record order: decoding order, the reverse of the sub-block scan
  function void record_order(output int unsigned sb_raster[$]);
    int unsigned scan[$];
    logic [63:0] map;

    sb_raster.delete();
    map = bitmap();
    if (standard == StdAvc) begin
      if (map[0]) sb_raster.push_back(0);
      return;
    end
    hevc_scan(log2_size - 2, scan_idx, scan);
    for (int i = scan.size() - 1; i >= 0; i--) if (map[scan[i]]) sb_raster.push_back(scan[i]);
  endfunction

  function slp_resid_t resid();
    slp_resid_t req;
    req = '0;
    req.cat = 3'(cat);
    req.blk_idx = 4'(blk_idx);
    req.c_idx = 2'(c_idx);
    req.log2_size = Log2SizeW'(log2_size);
    req.scan_idx = 2'(scan_idx);
    req.tq_bypass = tq_bypass;
    req.blk_tag = BlkTagW'(blk_tag);
    return req;
  endfunction

  static function slp_block from_resid(slp_std_e kind, slp_resid_t req);
    if (kind == StdAvc)
      return avc(int'(req.cat), int'(req.blk_idx), int'(req.c_idx), int'(req.blk_tag));
    return hevc(
        int'(req.log2_size), int'(req.c_idx), int'(req.scan_idx), req.tq_bypass, int'(req.blk_tag)
    );
  endfunction

  function slp_rec_hdr_t header();
    slp_rec_hdr_t hdr;
    int unsigned  order[$];

    record_order(order);
    hdr = '0;
    hdr.magic = RecordMagic;
    hdr.standard = (standard == StdHevc);
    hdr.cbf = (order.size() != 0) || (standard == StdHevc);
    hdr.tq_bypass = tq_bypass;
    hdr.size_or_cat = 3'((standard == StdAvc) ? cat : log2_size);
    hdr.blk_idx = 4'(blk_idx);
    hdr.c_idx = 2'(c_idx);
    hdr.scan_idx = 2'(scan_idx);
    hdr.sb_count = SbCountW'(order.size());
    hdr.blk_tag = BlkTagW'(blk_tag);
    hdr.bitmap = bitmap();
    return hdr;
  endfunction

  // header beat, then two beats per listed sub-block, coefficient k in bits [16k +: 16]
  function void records(ref slp_beat_t beats[$]);
    int unsigned order [$];
    int unsigned width;
    int unsigned xs;
    int unsigned ys;
    slp_beat_t   beat;

    beats.push_back(slp_beat_t'(header()));
    record_order(order);
    width = side() / 4;
    foreach (order[i]) begin
      xs = order[i] % width;
      ys = order[i] / width;
      for (int unsigned half = 0; half < SbBeats; half++) begin
        beat = '0;
        for (int unsigned k = 0; k < 8; k++)
        beat[16*k+:16] = 16'(get(xs * 4 + (half * 8 + k) % 4, ys * 4 + (half * 8 + k) / 4));
        beats.push_back(beat);
      end
    end
  endfunction

  function string image();
    string text;
    text = (standard == StdAvc) ? $sformatf(
        "avc cat %0d blk %0d c %0d tag %0d", cat, blk_idx, c_idx, blk_tag
    ) : $sformatf(
        "hevc %0dx%0d c %0d scan %0d tqb %0d tag %0d",
        side(),
        side(),
        c_idx,
        scan_idx,
        tq_bypass,
        blk_tag
    );
    for (int unsigned y = 0; y < side(); y++) begin
      text = {text, "\n "};
      for (int unsigned x = 0; x < side(); x++) text = {text, $sformatf(" %0d", get(x, y))};
    end
    return text;
  endfunction
endclass
