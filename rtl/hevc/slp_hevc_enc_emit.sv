module slp_hevc_enc_emit
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter bit BlockGroups = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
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

  localparam int unsigned RegularDepth = 8;
  localparam int unsigned BufferW = 96;
  localparam int unsigned SegmentLenW = 10;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic value;
    logic segment_end;
    logic blk_end;
  } regular_bin_t;

  typedef struct packed {
    logic [SegmentLenW-1:0] len;
    logic blk_end;
  } segment_t;

  // bin counts and neighbours of the walked item, registered when it is taken
  typedef struct packed {
    logic [5:0] x_prefix_end;
    logic [5:0] y_prefix_end;
    logic [5:0] csbf_end;
    logic [5:0] sig_end;
    logic [5:0] gt1_end;
    logic [5:0] total;
    logic [5:0] sb_pos;
    logic [1:0] neighbors;
    logic [1:0][1:0] empty_neighbors;
  } walk_info_t;

  // a builder step: raw bits, or up to two remaining levels with their rice parameters
  typedef struct packed {
    logic is_rem;
    logic [15:0] raw;
    logic [4:0] raw_len;
    logic [15:0] value0;
    logic [2:0] rice0;
    logic has_second;
    logic [15:0] value1;
    logic [2:0] rice1;
    logic segment_end;
    logic blk_end;
  } piece_t;

  // the same step as bin strings, first bin in the most significant bit
  typedef struct packed {
    logic [31:0] bits0;
    logic [5:0] len0;
    logic [31:0] bits1;
    logic [5:0] len1;
    logic segment_end;
    logic blk_end;
  } strings_t;

  typedef enum logic [1:0] {
    BuildIdle = 2'd0,
    BuildSuffix = 2'd1,
    BuildSign = 2'd2,
    BuildRemaining = 2'd3
  } builder_state_e;

  // prepared item, taken once by the walker and once by the builder
  logic walk_taken_q;
  logic builder_taken_q;
  logic walk_take;
  logic builder_take;

  // regular walker
  logic walk_valid_q;
  slp_hevc_prep_t walk_item_q;
  walk_info_t walk_info_q;
  logic [5:0] bin_index_q;
  logic prev_gt1_q;
  logic [5:0] walk_left;
  logic [1:0] ctx_set;
  regular_bin_t [1:0] walk_bin;
  logic [1:0] walk_push;

  // regular bin queue
  regular_bin_t [RegularDepth-1:0] regular_q;
  regular_bin_t [RegularDepth-1:0] regular_d;
  logic [3:0] regular_count_q;
  logic [1:0] regular_pop;

  // bypass string builder
  builder_state_e builder_q;
  slp_hevc_prep_t builder_item_q;
  logic [15:0] level_mask_q;
  logic [2:0] rice_q;
  logic [15:0] level_mask_next;
  logic [2:0] rice_new;
  logic builder_issue;
  piece_t piece;
  logic piece_valid_q;
  piece_t piece_q;
  logic piece_take;
  logic strings_valid_q;
  strings_t strings_q;
  strings_t strings;
  logic strings_take;

  // string buffer and segments
  logic [SegmentLenW-1:0] segment_len_q;
  logic [BufferW-1:0] buffer_q;
  logic [6:0] buffer_count_q;
  logic [2:0] buffer_pop;
  logic [BufferW-1:0] join0;
  logic [BufferW-1:0] join1;
  logic [5:0] join0_len;
  logic [5:0] join1_len;
  logic segment_push;
  segment_t segment_in;
  logic segment_ready;
  logic segment_valid;
  segment_t segment_head;
  logic [2:0] segment_count;

  // request merger
  logic bypass_mode_q;
  logic [SegmentLenW-1:0] segment_used_q;
  slp_enc_bin_t req;
  logic req_valid;
  logic req_blk_end;
  logic segment_pop;
  slp_enc_bin_t out_q;
  logic out_valid_q;
  logic out_blk_end_q;
  logic out_load;

  // take the prepared item once each
  assign walk_take = prep_valid_i && !walk_taken_q && (!walk_valid_q || walk_left == '0);
  assign builder_take = prep_valid_i && !builder_taken_q && (builder_q == BuildIdle);
  assign prep_ready_o = (walk_taken_q || walk_take) && (builder_taken_q || builder_take);

  // bin counts and neighbours of an item
  /* verilator lint_off UNUSEDSIGNAL */
  // each function reads the fields of the prepared item that its syntax needs
  function automatic walk_info_t walk_info(input slp_hevc_prep_t item);
    walk_info_t info;
    logic [1:0] log2_side;
    logic [3:0] c_max;
    logic [3:0] x_bins;
    logic [3:0] y_bins;
    logic [4:0] sig_bins;
    logic [3:0] gt1_bins;
    info = '0;
    log2_side = 2'(item.log2_size - 3'd2);
    c_max = {item.log2_size, 1'b0} - 4'd1;
    x_bins = '0;
    y_bins = '0;
    if (item.has_last) begin
      x_bins = (item.x_prefix < c_max) ? item.x_prefix + 4'd1 : c_max;
      y_bins = (item.y_prefix < c_max) ? item.y_prefix + 4'd1 : c_max;
    end
    sig_bins = item.sig_none ? 5'd0 : 5'(item.sig_start) + 5'd1 - 5'(item.dc_inferred);
    gt1_bins = (item.sig_count > 5'd8) ? 4'd8 : item.sig_count[3:0];
    info.x_prefix_end = 6'(x_bins);
    info.y_prefix_end = info.x_prefix_end + 6'(y_bins);
    info.csbf_end = info.y_prefix_end + 6'(item.has_csbf);
    info.sig_end = info.csbf_end + 6'(sig_bins);
    info.gt1_end = info.sig_end + 6'(gt1_bins);
    case (item.kind)
      ItemEmpty: info.total = item.two ? 6'd2 : 6'd1;
      ItemZero:  info.total = 6'd16;
      default:   info.total = info.gt1_end + 6'(item.gt1 != '0);
    endcase
    info.sb_pos = scan_pos(log2_side, item.scan_idx, item.sb);
    info.neighbors = csbf_nbr(item.csbf, log2_side, info.sb_pos);
    for (int i = 0; i < 2; i++) begin
      info.empty_neighbors[i] =
          csbf_nbr(item.csbf, log2_side, scan_pos(log2_side, item.scan_idx, item.sb - SbIdxW'(i)));
    end
    return info;
  endfunction

  // regular bins of an item, two per cycle from the bin index
  function automatic regular_bin_t bin_at(input slp_hevc_prep_t item, input walk_info_t info,
                                          input logic [5:0] index, input logic [1:0] gt_ctx_set);
    regular_bin_t bin;
    logic [2:0] log2_size;
    logic [3:0] sig_pos;
    logic [2:0] gt1_rank;
    logic [1:0] greater1_ctx;
    bin = '0;
    log2_size = item.log2_size;
    case (item.kind)
      ItemEmpty: begin
        bin.ctx = csbf_ctx(item.c_idx, info.empty_neighbors[index[0]]);
      end
      ItemZero: begin
        sig_pos = 4'd15 - index[3:0];
        bin.ctx =
            sig_ctx(log2_size, item.c_idx, item.scan_idx, info.sb_pos, sig_pos, info.neighbors);
        bin.blk_end = (index == 6'd15);
      end
      default: begin
        if (index < info.x_prefix_end) begin
          bin.ctx   = last_ctx(log2_size, item.c_idx, 1'b0, index[3:0]);
          bin.value = (index[3:0] < item.x_prefix);
        end else if (index < info.y_prefix_end) begin
          bin.ctx = last_ctx(log2_size, item.c_idx, 1'b1, 4'(index - info.x_prefix_end));
          bin.value = (4'(index - info.x_prefix_end) < item.y_prefix);
          bin.segment_end = (index == info.y_prefix_end - 6'd1) &&
              (item.x_sfx_len != '0 || item.y_sfx_len != '0);
        end else if (index < info.csbf_end) begin
          bin.ctx   = csbf_ctx(item.c_idx, info.neighbors);
          bin.value = 1'b1;
        end else if (index < info.sig_end) begin
          sig_pos = item.sig_start - 4'(index - info.csbf_end);
          bin.ctx =
              sig_ctx(log2_size, item.c_idx, item.scan_idx, info.sb_pos, sig_pos, info.neighbors);
          bin.value = item.sig[sig_pos];
        end else if (index < info.gt1_end) begin
          // greater1Ctx: 0 after a 1, otherwise one more per flag up to 3
          gt1_rank = 3'(index - info.sig_end);
          greater1_ctx = ((item.gt1 & ((8'd1 << gt1_rank) - 8'd1)) != '0) ? 2'd0 :
              (gt1_rank >= 3'd2) ? 2'd3 : 2'(gt1_rank + 3'd1);
          bin.ctx = gt1_ctx(item.c_idx, gt_ctx_set, greater1_ctx);
          bin.value = item.gt1[gt1_rank];
        end else begin
          bin.ctx   = gt2_ctx(item.c_idx, gt_ctx_set);
          bin.value = item.gt2;
        end
        if (index == info.total - 6'd1) begin
          bin.segment_end = 1'b1;
        end
      end
    endcase
    return bin;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_left = walk_valid_q ? walk_info_q.total - bin_index_q : '0;
  assign ctx_set = {
    (walk_item_q.sb != '0) && (walk_item_q.c_idx == 2'd0), prev_gt1_q && !walk_item_q.has_last
  };
  assign walk_bin[0] = bin_at(walk_item_q, walk_info_q, bin_index_q, ctx_set);
  assign walk_bin[1] = bin_at(walk_item_q, walk_info_q, bin_index_q + 6'd1, ctx_set);

  // two bins when two are left and two slots are free
  always_comb begin
    walk_push = '0;
    if (walk_valid_q && walk_left != '0) begin
      if (walk_left >= 6'd2 && regular_count_q + 4'd2 <= 4'(RegularDepth) + 4'(regular_pop)) begin
        walk_push = 2'd2;
      end else if (regular_count_q + 4'd1 <= 4'(RegularDepth) + 4'(regular_pop)) begin
        walk_push = 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_taken_q <= 1'b0;
      builder_taken_q <= 1'b0;
      bin_index_q <= '0;
      prev_gt1_q <= 1'b0;
      regular_count_q <= '0;
    end else if (flush_i) begin
      walk_valid_q <= 1'b0;
      walk_taken_q <= 1'b0;
      builder_taken_q <= 1'b0;
      bin_index_q <= '0;
      prev_gt1_q <= 1'b0;
      regular_count_q <= '0;
    end else begin
      walk_taken_q <= (walk_taken_q || walk_take) && !prep_ready_o;
      builder_taken_q <= (builder_taken_q || builder_take) && !prep_ready_o;
      if (walk_take) begin
        walk_valid_q <= 1'b1;
        bin_index_q  <= '0;
        if (walk_valid_q && walk_item_q.kind == ItemSb && walk_item_q.gt1 != '0) begin
          prev_gt1_q <= 1'b1;
        end else if (walk_valid_q && walk_item_q.kind == ItemSb) begin
          prev_gt1_q <= 1'b0;
        end
      end else begin
        bin_index_q <= bin_index_q + 6'(walk_push);
      end
      regular_count_q <= regular_count_q - 4'(regular_pop) + 4'(walk_push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_take) begin
      walk_item_q <= prep_i;
      walk_info_q <= walk_info(prep_i);
    end
  end

  // regular queue: pop from the front, push behind what stays
  always_comb begin
    logic [3:0] keep;
    keep = regular_count_q - 4'(regular_pop);
    regular_d = regular_q;
    for (int i = 0; i < RegularDepth; i++) begin
      if (regular_pop == 2'd1 && i + 1 < RegularDepth) begin
        regular_d[i] = regular_q[i+1];
      end else if (regular_pop == 2'd2 && i + 2 < RegularDepth) begin
        regular_d[i] = regular_q[i+2];
      end
    end
    for (int i = 0; i < RegularDepth; i++) begin
      if (walk_push != 2'd0 && keep == 4'(i)) begin
        regular_d[i] = walk_bin[0];
      end
      if (walk_push == 2'd2 && keep + 4'd1 == 4'(i)) begin
        regular_d[i] = walk_bin[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    regular_q <= regular_d;
  end

  function automatic logic [2:0] rice_next(input logic [2:0] rice, input logic [15:0] level);
    return ({1'b0, level} > (17'd3 << rice) && rice != 3'd4) ? rice + 3'd1 : rice;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] rem_of(input slp_hevc_prep_t item, input logic [3:0] rank);
    logic [1:0] base;
    base = 2'd1;
    if (rank < 4'd8) begin
      base = 2'd1 + 2'(item.gt1[rank[2:0]]) + 2'(item.gt2 && rank[2:0] == item.g2_rank);
    end
    return item.level[rank] - 16'(base);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bypass strings: the last position suffix, the signs, then remaining levels two at a time.
  // The builder, the string expansion and the insertion into the buffer are three stages,
  // so that no cycle holds two chained level binarizations and the buffer shift.
  always_comb begin
    logic [15:0] rest_mask;
    logic [3:0] first_rank;
    logic [3:0] second_rank;
    logic has_second;
    logic [2:0] second_rice;
    logic [4:0] suffix_len;

    piece = '0;
    builder_issue = 1'b0;
    level_mask_next = level_mask_q;
    rice_new = rice_q;
    rest_mask = level_mask_q;
    first_rank = '0;
    second_rank = '0;
    has_second = 1'b0;

    for (int j = 15; j >= 0; j--) begin
      if (rest_mask[j]) begin
        first_rank = 4'(j);
      end
    end
    rest_mask[first_rank] = 1'b0;
    for (int j = 15; j >= 0; j--) begin
      if (rest_mask[j]) begin
        second_rank = 4'(j);
        has_second  = 1'b1;
      end
    end
    rest_mask[second_rank] = 1'b0;
    second_rice = rice_next(rice_q, builder_item_q.level[first_rank]);
    suffix_len = 5'(builder_item_q.x_sfx_len) + 5'(builder_item_q.y_sfx_len);

    if (!piece_valid_q || piece_take) begin
      case (builder_q)
        BuildSuffix: begin
          builder_issue = 1'b1;
          piece.raw_len = suffix_len;
          piece.raw = ((16'(builder_item_q.x_sfx) << builder_item_q.y_sfx_len) |
                       16'(builder_item_q.y_sfx)) << (5'd16 - suffix_len);
          piece.segment_end = 1'b1;
        end
        BuildSign: begin
          builder_issue = 1'b1;
          piece.raw_len = builder_item_q.sign_count;
          for (int j = 0; j < 16; j++) begin
            piece.raw[15-j] = (5'(j) < builder_item_q.sign_count) && builder_item_q.sign[j];
          end
          piece.segment_end = (level_mask_q == '0);
          piece.blk_end = (level_mask_q == '0) && builder_item_q.blk_end;
        end
        BuildRemaining: begin
          builder_issue = 1'b1;
          piece.is_rem = 1'b1;
          piece.value0 = rem_of(builder_item_q, first_rank);
          piece.rice0 = rice_q;
          piece.has_second = has_second;
          piece.value1 = rem_of(builder_item_q, second_rank);
          piece.rice1 = second_rice;
          level_mask_next = rest_mask;
          rice_new = has_second ? rice_next(second_rice, builder_item_q.level[second_rank]) :
              second_rice;
          piece.segment_end = (level_mask_next == '0);
          piece.blk_end = (level_mask_next == '0) && builder_item_q.blk_end;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      builder_q <= BuildIdle;
      level_mask_q <= '0;
      rice_q <= '0;
    end else if (flush_i) begin
      builder_q <= BuildIdle;
    end else begin
      case (builder_q)
        BuildIdle: begin
          if (builder_take && prep_i.kind == ItemSb) begin
            level_mask_q <= prep_i.need;
            rice_q <= '0;
            builder_q <= (prep_i.has_last && (prep_i.x_sfx_len != '0 || prep_i.y_sfx_len != '0)) ?
                BuildSuffix : BuildSign;
          end
        end
        BuildSuffix: begin
          if (builder_issue) begin
            builder_q <= BuildSign;
          end
        end
        BuildSign: begin
          if (builder_issue) begin
            builder_q <= (level_mask_q == '0) ? BuildIdle : BuildRemaining;
          end
        end
        BuildRemaining: begin
          if (builder_issue) begin
            level_mask_q <= level_mask_next;
            rice_q <= rice_new;
            if (level_mask_next == '0) begin
              builder_q <= BuildIdle;
            end
          end
        end
        default: builder_q <= BuildIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (builder_take) begin
      builder_item_q <= prep_i;
    end
  end

  // expand the levels into bin strings
  always_comb begin
    logic [37:0] bins0;
    logic [37:0] bins1;
    bins0 = rem_bins(piece_q.value0, piece_q.rice0);
    bins1 = rem_bins(piece_q.value1, piece_q.rice1);
    strings = '0;
    strings.segment_end = piece_q.segment_end;
    strings.blk_end = piece_q.blk_end;
    if (piece_q.is_rem) begin
      strings.bits0 = bins0[31:0];
      strings.len0  = bins0[37:32];
      if (piece_q.has_second) begin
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
      if (builder_issue) begin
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
  assign strings_take = strings_valid_q &&
      (7'(BufferW) - buffer_count_q >= 7'(strings_q.len0) + 7'(strings_q.len1)) &&
      (!strings_q.segment_end || segment_ready);
  assign join0_len = strings_take ? strings_q.len0 : '0;
  assign join1_len = strings_take ? strings_q.len1 : '0;
  assign join0 = strings_take ? {strings_q.bits0, 64'b0} : '0;
  assign join1 = strings_take ? {strings_q.bits1, 64'b0} : '0;
  assign segment_push = strings_take && strings_q.segment_end;
  assign segment_in.len = segment_len_q + SegmentLenW'(strings_q.len0) + SegmentLenW'(strings_q.len1);
  assign segment_in.blk_end = strings_q.blk_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_len_q  <= '0;
      buffer_count_q <= '0;
    end else if (flush_i) begin
      segment_len_q  <= '0;
      buffer_count_q <= '0;
    end else begin
      buffer_count_q <= buffer_count_q - 7'(buffer_pop) + 7'(join0_len) + 7'(join1_len);
      if (strings_take) begin
        segment_len_q <= strings_q.segment_end ? '0 : segment_in.len;
      end
    end
  end

  // the string buffer: bins leave from the top, strings join behind what stays
  always_ff @(posedge clk_i) begin
    logic [BufferW-1:0] buffer_next;
    // join first, then pop, so that the wide shifts do not wait for the request's count
    buffer_next = buffer_q | (join0 >> buffer_count_q) | (join1 >> (buffer_count_q + 7'(join0_len)));
    buffer_next = buffer_next << buffer_pop;
    if (flush_i) begin
      buffer_next = '0;
    end
    buffer_q <= buffer_next;
  end

  slp_fifo #(
      .Width($bits(segment_t)),
      .Depth(4)
  ) u_segment (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (flush_i),
      .push_valid_i(segment_push),
      .push_ready_o(segment_ready),
      .push_data_i (segment_in),
      .pop_valid_o (segment_valid),
      .pop_ready_i (segment_pop),
      .pop_data_o  (segment_head),
      .count_o     (segment_count)
  );

  // one request a cycle: a regular pair from the queue or up to four bypass bins
  always_comb begin
    logic pair;
    logic [SegmentLenW-1:0] segment_left;
    logic [2:0] bypass_count;
    req = '0;
    req_valid = 1'b0;
    req_blk_end = 1'b0;
    regular_pop = '0;
    buffer_pop = '0;
    segment_pop = 1'b0;
    pair = 1'b0;
    segment_left = '0;
    bypass_count = '0;
    out_load = !out_valid_q || bin_req_ready_i;
    if (!bypass_mode_q) begin
      if (regular_count_q != '0) begin
        // The last sig flag of a block with an empty DC sub-block can pair with the next block's
        // first bin. BlockGroups keeps them apart for a caller that charges blocks separately.
        pair = (regular_count_q >= 4'd2) && !regular_q[0].segment_end &&
            !(BlockGroups && regular_q[0].blk_end);
        // wait a cycle for a partner bin rather than send a lone one
        if (pair || regular_q[0].segment_end || regular_q[0].blk_end || walk_left == '0) begin
          req_valid = 1'b1;
          req.kind = BinRegular;
          req.count = pair ? 5'd2 : 5'd1;
          req.ctx[0] = regular_q[0].ctx;
          req.ctx[1] = pair ? regular_q[1].ctx : '0;
          req.value = {14'b0, pair && regular_q[1].value, regular_q[0].value};
          req_blk_end = regular_q[0].blk_end || (pair && regular_q[1].blk_end);
          regular_pop = out_load ? (pair ? 2'd2 : 2'd1) : 2'd0;
        end
      end
    end else begin
      segment_left = segment_head.len - segment_used_q;
      bypass_count = (buffer_count_q > 7'd4) ? 3'd4 : 3'(buffer_count_q);
      if (segment_valid && segment_left < SegmentLenW'(bypass_count)) begin
        bypass_count = 3'(segment_left);
      end
      if (bypass_count != '0) begin
        req_valid = 1'b1;
        req.kind  = BinBypass;
        req.count = 5'(bypass_count);
        for (int j = 0; j < 4; j++) begin
          req.value[j] = (3'(j) < bypass_count) && buffer_q[BufferW-1-j];
        end
        req_blk_end = segment_valid && (segment_left == SegmentLenW'(bypass_count)) && segment_head.blk_end;
        buffer_pop = out_load ? bypass_count : 3'd0;
        segment_pop = out_load && segment_valid && (segment_left == SegmentLenW'(bypass_count));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_mode_q <= 1'b0;
      segment_used_q <= '0;
      out_valid_q <= 1'b0;
      out_blk_end_q <= 1'b0;
      out_q <= '0;
    end else if (flush_i) begin
      bypass_mode_q <= 1'b0;
      segment_used_q <= '0;
      out_valid_q <= 1'b0;
      out_blk_end_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= req_valid;
        out_q <= req;
        out_blk_end_q <= req_valid && req_blk_end;
        if (req_valid && !bypass_mode_q &&
            (regular_q[0].segment_end || (req.count == 5'd2 && regular_q[1].segment_end))) begin
          bypass_mode_q <= 1'b1;
        end
        if (req_valid && bypass_mode_q) begin
          if (segment_pop) begin
            segment_used_q <= '0;
            bypass_mode_q  <= 1'b0;
          end else begin
            segment_used_q <= segment_used_q + SegmentLenW'(buffer_pop);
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
  assign idle_o = (walk_left == '0) && (builder_q == BuildIdle) && !piece_valid_q && !strings_valid_q &&
      (regular_count_q == '0) && (buffer_count_q == '0) && (segment_count == '0) && !out_valid_q;

  `SLP_ASSERT(req_hold, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> bin_req_valid_o)
  `SLP_ASSERT(req_stable, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> $stable(bin_req_o))
  `SLP_ASSERT(rq_bounded, regular_count_q <= 4'(RegularDepth))
  `SLP_ASSERT(buf_bounded, buffer_count_q <= 7'(BufferW))
  `SLP_ASSERT(strings_fit_buffer,
              strings_valid_q |-> strings_q.len0 <= 6'd32 && strings_q.len1 <= 6'd32)
  `SLP_ASSERT(rem_piece_has_bins, piece_valid_q && piece_q.is_rem |-> strings.len0 != '0)

endmodule
