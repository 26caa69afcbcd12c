module slp_hevc_enc_emit
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic halt_i,
    input slp_hevc_prep_t prep_i,
    input logic prep_valid_i,
    output logic prep_ready_o,
    output slp_enc_bin_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    output logic done_valid_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned RqDepth = 8;
  localparam int unsigned BufW = 96;
  localparam int unsigned SegLenW = 10;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic value;
    logic seg_end;
    logic blk_end;
  } rbin_t;

  typedef struct packed {
    logic [SegLenW-1:0] len;
    logic blk_end;
  } seg_t;

  // bin counts and neighbours of the walked item, registered when it is taken
  typedef struct packed {
    logic [5:0] b1;
    logic [5:0] b2;
    logic [5:0] b3;
    logic [5:0] b4;
    logic [5:0] b5;
    logic [5:0] total;
    logic [5:0] pos;
    logic [1:0] nbr;
    logic [1:0][1:0] nbr_empty;
  } walk_info_t;

  // a builder step: raw bits, or up to two remaining levels with their rice parameters
  typedef struct packed {
    logic is_rem;
    logic [15:0] raw;
    logic [4:0] raw_len;
    logic [15:0] value0;
    logic [2:0] rice0;
    logic two;
    logic [15:0] value1;
    logic [2:0] rice1;
    logic seg_end;
    logic blk_end;
  } piece_t;

  // the same step as bin strings, first bin in the most significant bit
  typedef struct packed {
    logic [31:0] bits0;
    logic [5:0] len0;
    logic [31:0] bits1;
    logic [5:0] len1;
    logic seg_end;
    logic blk_end;
  } strings_t;

  typedef enum logic [1:0] {
    BldIdle = 2'd0,
    BldSuffix = 2'd1,
    BldSign = 2'd2,
    BldRem = 2'd3
  } bld_e;

  // prepared item, taken once by the walker and once by the builder
  logic walk_took_q;
  logic bld_took_q;
  logic walk_take;
  logic bld_take;

  // regular walker
  logic walk_valid_q;
  slp_hevc_prep_t walk_q;
  walk_info_t walk_info_q;
  logic [5:0] ptr_q;
  logic g1_prev_q;
  logic [5:0] walk_total;
  logic [1:0] ctx_set;
  rbin_t [1:0] walk_bin;
  logic [1:0] walk_push;

  // regular bin queue
  rbin_t [RqDepth-1:0] rq_q;
  rbin_t [RqDepth-1:0] rq_d;
  logic [3:0] rq_count_q;
  logic [1:0] rq_pop;

  // bypass string builder
  bld_e bld_q;
  slp_hevc_prep_t bld_item_q;
  logic [15:0] mask_q;
  logic [2:0] rice_q;
  logic [15:0] mask_next;
  logic [2:0] rice_new;
  logic bld_issue;
  piece_t piece;
  logic piece_valid_q;
  piece_t piece_q;
  logic piece_take;
  logic strings_valid_q;
  strings_t strings_q;
  strings_t strings;
  logic strings_take;

  // string buffer and segments
  logic [SegLenW-1:0] seg_acc_q;
  logic [BufW-1:0] buf_q;
  logic [6:0] buf_count_q;
  logic [2:0] buf_pop;
  logic [BufW-1:0] add0;
  logic [BufW-1:0] add1;
  logic [5:0] add0_len;
  logic [5:0] add1_len;
  logic seg_push;
  seg_t seg_in;
  logic seg_ready;
  logic seg_valid;
  seg_t seg_head;
  logic [2:0] seg_count;

  // request merger
  logic byp_mode_q;
  logic [SegLenW-1:0] used_q;
  slp_enc_bin_t req;
  logic req_valid;
  logic req_blk_end;
  logic seg_pop;
  slp_enc_bin_t out_q;
  logic out_valid_q;
  logic out_blk_end_q;
  logic load;

  // take the prepared item once each
  assign walk_take = prep_valid_i && !walk_took_q && (!walk_valid_q || walk_total == '0) && !halt_i;
  assign bld_take = prep_valid_i && !bld_took_q && (bld_q == BldIdle) && !halt_i;
  assign prep_ready_o = (walk_took_q || walk_take) && (bld_took_q || bld_take);

  // bin counts and neighbours of an item
  /* verilator lint_off UNUSEDSIGNAL */
  // each function reads the fields of the prepared item that its syntax needs
  function automatic walk_info_t walk_info(input slp_hevc_prep_t it);
    walk_info_t info;
    logic [1:0] wl;
    logic [3:0] cmax;
    logic [3:0] nx;
    logic [3:0] ny;
    logic [4:0] ns;
    logic [3:0] ng;
    info = '0;
    wl   = 2'(it.log2_size - 3'd2);
    cmax = {it.log2_size, 1'b0} - 4'd1;
    nx   = '0;
    ny   = '0;
    if (it.has_last) begin
      nx = (it.x_prefix < cmax) ? it.x_prefix + 4'd1 : cmax;
      ny = (it.y_prefix < cmax) ? it.y_prefix + 4'd1 : cmax;
    end
    ns = it.sig_none ? 5'd0 : 5'(it.sig_start) + 5'd1 - 5'(it.dc_inferred);
    ng = (it.sig_count > 5'd8) ? 4'd8 : it.sig_count[3:0];
    info.b1 = 6'(nx);
    info.b2 = info.b1 + 6'(ny);
    info.b3 = info.b2 + 6'(it.has_csbf);
    info.b4 = info.b3 + 6'(ns);
    info.b5 = info.b4 + 6'(ng);
    case (it.kind)
      ItemEmpty: info.total = it.two ? 6'd2 : 6'd1;
      ItemZero:  info.total = 6'd16;
      default:   info.total = info.b5 + 6'(it.gt1 != '0);
    endcase
    info.pos = scan_pos(wl, it.scan_idx, it.sb);
    info.nbr = csbf_nbr(it.csbf, wl, info.pos);
    for (int i = 0; i < 2; i++) begin
      info.nbr_empty[i] = csbf_nbr(it.csbf, wl, scan_pos(wl, it.scan_idx, it.sb - SbIdxW'(i)));
    end
    return info;
  endfunction

  // regular bins of an item, two per cycle from the pointer
  function automatic rbin_t bin_at(input slp_hevc_prep_t it, input walk_info_t info,
                                   input logic [5:0] p, input logic [1:0] set);
    rbin_t b;
    logic [2:0] log2_size;
    logic [3:0] n;
    logic [2:0] k;
    logic [1:0] g1;
    b = '0;
    log2_size = it.log2_size;
    case (it.kind)
      ItemEmpty: begin
        b.ctx = csbf_ctx(it.c_idx, info.nbr_empty[p[0]]);
      end
      ItemZero: begin
        n = 4'd15 - p[3:0];
        b.ctx = sig_ctx(log2_size, it.c_idx, it.scan_idx, info.pos, n, info.nbr);
        b.blk_end = (p == 6'd15);
      end
      default: begin
        if (p < info.b1) begin
          b.ctx   = last_ctx(log2_size, it.c_idx, 1'b0, p[3:0]);
          b.value = (p[3:0] < it.x_prefix);
        end else if (p < info.b2) begin
          b.ctx = last_ctx(log2_size, it.c_idx, 1'b1, 4'(p - info.b1));
          b.value = (4'(p - info.b1) < it.y_prefix);
          b.seg_end = (p == info.b2 - 6'd1) && (it.x_sfx_len != '0 || it.y_sfx_len != '0);
        end else if (p < info.b3) begin
          b.ctx   = csbf_ctx(it.c_idx, info.nbr);
          b.value = 1'b1;
        end else if (p < info.b4) begin
          n = it.sig_start - 4'(p - info.b3);
          b.ctx = sig_ctx(log2_size, it.c_idx, it.scan_idx, info.pos, n, info.nbr);
          b.value = it.sig[n];
        end else if (p < info.b5) begin
          // greater1Ctx: 0 after a 1, otherwise one more per flag up to 3
          k = 3'(p - info.b4);
          g1 = ((it.gt1 & ((8'd1 << k) - 8'd1)) != '0) ? 2'd0 : (k >= 3'd2) ? 2'd3 : 2'(k + 3'd1);
          b.ctx = gt1_ctx(it.c_idx, set, g1);
          b.value = it.gt1[k];
        end else begin
          b.ctx   = gt2_ctx(it.c_idx, set);
          b.value = it.gt2;
        end
        if (p == info.total - 6'd1) begin
          b.seg_end = 1'b1;
        end
      end
    endcase
    return b;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_total = walk_valid_q ? walk_info_q.total - ptr_q : '0;
  assign ctx_set = {(walk_q.sb != '0) && (walk_q.c_idx == 2'd0), g1_prev_q && !walk_q.has_last};
  assign walk_bin[0] = bin_at(walk_q, walk_info_q, ptr_q, ctx_set);
  assign walk_bin[1] = bin_at(walk_q, walk_info_q, ptr_q + 6'd1, ctx_set);

  // two bins when two are left and two slots are free
  always_comb begin
    walk_push = '0;
    if (walk_valid_q && walk_total != '0 && !halt_i) begin
      if (walk_total >= 6'd2 && rq_count_q + 4'd2 <= 4'(RqDepth) + 4'(rq_pop)) begin
        walk_push = 2'd2;
      end else if (rq_count_q + 4'd1 <= 4'(RqDepth) + 4'(rq_pop)) begin
        walk_push = 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_took_q <= 1'b0;
      bld_took_q <= 1'b0;
      ptr_q <= '0;
      g1_prev_q <= 1'b0;
      rq_count_q <= '0;
    end else if (flush_i) begin
      walk_valid_q <= 1'b0;
      walk_took_q <= 1'b0;
      bld_took_q <= 1'b0;
      ptr_q <= '0;
      g1_prev_q <= 1'b0;
      rq_count_q <= '0;
    end else begin
      walk_took_q <= (walk_took_q || walk_take) && !prep_ready_o;
      bld_took_q  <= (bld_took_q || bld_take) && !prep_ready_o;
      if (walk_take) begin
        walk_valid_q <= 1'b1;
        ptr_q <= '0;
        if (walk_valid_q && walk_q.kind == ItemSb && walk_q.gt1 != '0) begin
          g1_prev_q <= 1'b1;
        end else if (walk_valid_q && walk_q.kind == ItemSb) begin
          g1_prev_q <= 1'b0;
        end
      end else begin
        ptr_q <= ptr_q + 6'(walk_push);
      end
      rq_count_q <= rq_count_q - 4'(rq_pop) + 4'(walk_push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_take) begin
      walk_q <= prep_i;
      walk_info_q <= walk_info(prep_i);
    end
  end

  // regular queue: pop from the front, push behind what stays
  always_comb begin
    logic [3:0] keep;
    keep = rq_count_q - 4'(rq_pop);
    rq_d = rq_q;
    for (int i = 0; i < RqDepth; i++) begin
      if (rq_pop == 2'd1 && i + 1 < RqDepth) begin
        rq_d[i] = rq_q[i+1];
      end else if (rq_pop == 2'd2 && i + 2 < RqDepth) begin
        rq_d[i] = rq_q[i+2];
      end
    end
    for (int i = 0; i < RqDepth; i++) begin
      if (walk_push != 2'd0 && keep == 4'(i)) begin
        rq_d[i] = walk_bin[0];
      end
      if (walk_push == 2'd2 && keep + 4'd1 == 4'(i)) begin
        rq_d[i] = walk_bin[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rq_q <= rq_d;
  end

  function automatic logic [2:0] rice_next(input logic [2:0] rice, input logic [15:0] level);
    return ({1'b0, level} > (17'd3 << rice) && rice != 3'd4) ? rice + 3'd1 : rice;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] rem_of(input slp_hevc_prep_t it, input logic [3:0] k);
    logic [1:0] base;
    base = 2'd1;
    if (k < 4'd8) begin
      base = 2'd1 + 2'(it.gt1[k[2:0]]) + 2'(it.gt2 && k[2:0] == it.g2_rank);
    end
    return it.level[k] - 16'(base);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bypass strings: the last position suffix, the signs, then remaining levels two at a time.
  // The builder, the string expansion and the insertion into the buffer are three stages,
  // so that no cycle holds two chained level binarizations and the buffer shift.
  always_comb begin
    logic [15:0] rest;
    logic [3:0] k0;
    logic [3:0] k1;
    logic have1;
    logic [2:0] rice1;
    logic [4:0] sfx_len;

    piece = '0;
    bld_issue = 1'b0;
    mask_next = mask_q;
    rice_new = rice_q;
    rest = mask_q;
    k0 = '0;
    k1 = '0;
    have1 = 1'b0;

    for (int j = 15; j >= 0; j--) begin
      if (rest[j]) begin
        k0 = 4'(j);
      end
    end
    rest[k0] = 1'b0;
    for (int j = 15; j >= 0; j--) begin
      if (rest[j]) begin
        k1 = 4'(j);
        have1 = 1'b1;
      end
    end
    rest[k1] = 1'b0;
    rice1 = rice_next(rice_q, bld_item_q.level[k0]);
    sfx_len = 5'(bld_item_q.x_sfx_len) + 5'(bld_item_q.y_sfx_len);

    if (!halt_i && (!piece_valid_q || piece_take)) begin
      case (bld_q)
        BldSuffix: begin
          bld_issue = 1'b1;
          piece.raw_len = sfx_len;
          piece.raw = ((16'(bld_item_q.x_sfx) << bld_item_q.y_sfx_len) |
                       16'(bld_item_q.y_sfx)) << (5'd16 - sfx_len);
          piece.seg_end = 1'b1;
        end
        BldSign: begin
          bld_issue = 1'b1;
          piece.raw_len = bld_item_q.sign_count;
          for (int j = 0; j < 16; j++) begin
            piece.raw[15-j] = (5'(j) < bld_item_q.sign_count) && bld_item_q.sign[j];
          end
          piece.seg_end = (mask_q == '0);
          piece.blk_end = (mask_q == '0) && bld_item_q.blk_end;
        end
        BldRem: begin
          bld_issue = 1'b1;
          piece.is_rem = 1'b1;
          piece.value0 = rem_of(bld_item_q, k0);
          piece.rice0 = rice_q;
          piece.two = have1;
          piece.value1 = rem_of(bld_item_q, k1);
          piece.rice1 = rice1;
          mask_next = rest;
          rice_new = have1 ? rice_next(rice1, bld_item_q.level[k1]) : rice1;
          piece.seg_end = (mask_next == '0);
          piece.blk_end = (mask_next == '0) && bld_item_q.blk_end;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_q  <= BldIdle;
      mask_q <= '0;
      rice_q <= '0;
    end else if (flush_i) begin
      bld_q <= BldIdle;
    end else begin
      case (bld_q)
        BldIdle: begin
          if (bld_take && prep_i.kind == ItemSb) begin
            mask_q <= prep_i.need;
            rice_q <= '0;
            bld_q <= (prep_i.has_last && (prep_i.x_sfx_len != '0 || prep_i.y_sfx_len != '0)) ?
                BldSuffix : BldSign;
          end
        end
        BldSuffix: begin
          if (bld_issue) begin
            bld_q <= BldSign;
          end
        end
        BldSign: begin
          if (bld_issue) begin
            bld_q <= (mask_q == '0) ? BldIdle : BldRem;
          end
        end
        BldRem: begin
          if (bld_issue) begin
            mask_q <= mask_next;
            rice_q <= rice_new;
            if (mask_next == '0) begin
              bld_q <= BldIdle;
            end
          end
        end
        default: bld_q <= BldIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (bld_take) begin
      bld_item_q <= prep_i;
    end
  end

  // expand the levels into bin strings
  always_comb begin
    logic [37:0] bins0;
    logic [37:0] bins1;
    bins0 = rem_bins(piece_q.value0, piece_q.rice0);
    bins1 = rem_bins(piece_q.value1, piece_q.rice1);
    strings = '0;
    strings.seg_end = piece_q.seg_end;
    strings.blk_end = piece_q.blk_end;
    if (piece_q.is_rem) begin
      strings.bits0 = bins0[31:0];
      strings.len0  = bins0[37:32];
      if (piece_q.two) begin
        strings.bits1 = bins1[31:0];
        strings.len1  = bins1[37:32];
      end
    end else begin
      strings.bits0 = {piece_q.raw, 16'b0};
      strings.len0  = 6'(piece_q.raw_len);
    end
  end

  assign piece_take = piece_valid_q && (!strings_valid_q || strings_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
      piece_q <= '0;
      strings_valid_q <= 1'b0;
      strings_q <= '0;
    end else if (flush_i) begin
      piece_valid_q   <= 1'b0;
      strings_valid_q <= 1'b0;
    end else begin
      if (bld_issue) begin
        piece_valid_q <= 1'b1;
        piece_q <= piece;
      end else if (piece_take) begin
        piece_valid_q <= 1'b0;
      end
      if (piece_take) begin
        strings_valid_q <= 1'b1;
        strings_q <= strings;
      end else if (strings_take) begin
        strings_valid_q <= 1'b0;
      end
    end
  end

  // both strings of a step join the buffer together; the segment closes with its last string
  assign strings_take = strings_valid_q && !halt_i &&
      (7'(BufW) - buf_count_q >= 7'(strings_q.len0) + 7'(strings_q.len1)) &&
      (!strings_q.seg_end || seg_ready);
  assign add0_len = strings_take ? strings_q.len0 : '0;
  assign add1_len = strings_take ? strings_q.len1 : '0;
  assign add0 = strings_take ? {strings_q.bits0, 64'b0} : '0;
  assign add1 = strings_take ? {strings_q.bits1, 64'b0} : '0;
  assign seg_push = strings_take && strings_q.seg_end;
  assign seg_in.len = seg_acc_q + SegLenW'(strings_q.len0) + SegLenW'(strings_q.len1);
  assign seg_in.blk_end = strings_q.blk_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_acc_q   <= '0;
      buf_count_q <= '0;
    end else if (flush_i) begin
      seg_acc_q   <= '0;
      buf_count_q <= '0;
    end else begin
      buf_count_q <= buf_count_q - 7'(buf_pop) + 7'(add0_len) + 7'(add1_len);
      if (strings_take) begin
        seg_acc_q <= strings_q.seg_end ? '0 : seg_in.len;
      end
    end
  end

  // the string buffer: bins leave from the top, strings join behind what stays
  always_ff @(posedge clk_i) begin
    logic [BufW-1:0] next;
    // join first, then pop, so that the wide shifts do not wait for the request's count
    next = buf_q | (add0 >> buf_count_q) | (add1 >> (buf_count_q + 7'(add0_len)));
    next = next << buf_pop;
    if (flush_i) begin
      next = '0;
    end
    buf_q <= next;
  end

  slp_fifo #(
      .Width($bits(seg_t)),
      .Depth(4)
  ) u_seg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (flush_i),
      .push_valid_i(seg_push),
      .push_ready_o(seg_ready),
      .push_data_i (seg_in),
      .pop_valid_o (seg_valid),
      .pop_ready_i (seg_pop),
      .pop_data_o  (seg_head),
      .count_o     (seg_count)
  );

  // one request a cycle: a regular pair from the queue or up to four bypass bins
  always_comb begin
    logic two;
    logic [SegLenW-1:0] left;
    logic [2:0] count;
    req = '0;
    req_valid = 1'b0;
    req_blk_end = 1'b0;
    rq_pop = '0;
    buf_pop = '0;
    seg_pop = 1'b0;
    two = 1'b0;
    left = '0;
    count = '0;
    load = !halt_i && (!out_valid_q || bin_req_ready_i);
    if (!byp_mode_q) begin
      if (rq_count_q != '0) begin
        two = (rq_count_q >= 4'd2) && !rq_q[0].seg_end;
        // wait a cycle for a partner bin rather than send a lone one
        if (two || rq_q[0].seg_end || rq_q[0].blk_end || walk_total == '0) begin
          req_valid = 1'b1;
          req.kind = BinRegular;
          req.count = two ? 5'd2 : 5'd1;
          req.ctx[0] = rq_q[0].ctx;
          req.ctx[1] = two ? rq_q[1].ctx : '0;
          req.value = {14'b0, two && rq_q[1].value, rq_q[0].value};
          req_blk_end = rq_q[0].blk_end || (two && rq_q[1].blk_end);
          rq_pop = load ? (two ? 2'd2 : 2'd1) : 2'd0;
        end
      end
    end else begin
      left  = seg_head.len - used_q;
      count = (buf_count_q > 7'd4) ? 3'd4 : 3'(buf_count_q);
      if (seg_valid && left < SegLenW'(count)) begin
        count = 3'(left);
      end
      if (count != '0) begin
        req_valid = 1'b1;
        req.kind  = BinBypass;
        req.count = 5'(count);
        for (int j = 0; j < 4; j++) begin
          req.value[j] = (3'(j) < count) && buf_q[BufW-1-j];
        end
        req_blk_end = seg_valid && (left == SegLenW'(count)) && seg_head.blk_end;
        buf_pop = load ? count : 3'd0;
        seg_pop = load && seg_valid && (left == SegLenW'(count));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byp_mode_q <= 1'b0;
      used_q <= '0;
      out_valid_q <= 1'b0;
      out_blk_end_q <= 1'b0;
      out_q <= '0;
    end else if (flush_i) begin
      byp_mode_q <= 1'b0;
      used_q <= '0;
      out_valid_q <= 1'b0;
      out_blk_end_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= req_valid;
        out_q <= req;
        out_blk_end_q <= req_valid && req_blk_end;
        if (req_valid && !byp_mode_q &&
            (rq_q[0].seg_end || (req.count == 5'd2 && rq_q[1].seg_end))) begin
          byp_mode_q <= 1'b1;
        end
        if (req_valid && byp_mode_q) begin
          if (seg_pop) begin
            used_q <= '0;
            byp_mode_q <= 1'b0;
          end else begin
            used_q <= used_q + SegLenW'(buf_pop);
          end
        end
      end else if (bin_req_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign bin_req_o = out_q;
  assign bin_req_valid_o = out_valid_q;
  assign done_valid_o = out_valid_q && bin_req_ready_i && out_blk_end_q;
  assign idle_o = (walk_total == '0) && (bld_q == BldIdle) && !piece_valid_q && !strings_valid_q &&
      (rq_count_q == '0) && (buf_count_q == '0) && (seg_count == '0) && !out_valid_q;

  `SLP_ASSERT(req_hold, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> bin_req_valid_o)
  `SLP_ASSERT(req_stable, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> $stable(bin_req_o))
  `SLP_ASSERT(rq_bounded, rq_count_q <= 4'(RqDepth))
  `SLP_ASSERT(buf_bounded, buf_count_q <= 7'(BufW))
  `SLP_ASSERT(strings_fit_buffer,
              strings_valid_q |-> strings_q.len0 <= 6'd32 && strings_q.len1 <= 6'd32)
  `SLP_ASSERT(rem_piece_has_bins, piece_valid_q && piece_q.is_rem |-> strings.len0 != '0)

endmodule
