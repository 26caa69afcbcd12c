package slp_hevc_pkg;

  import slp_pkg::*;

  localparam int unsigned SbIdxW = 6;
  localparam int unsigned RemAccW = 18;
  localparam int unsigned RemCountW = 5;

  // up-right diagonal scans, entry i is {y, x}
  localparam logic [3:0][1:0] Diag2 = {2'h3, 2'h1, 2'h2, 2'h0};

  localparam logic [15:0][3:0] Diag4 = {
    4'hf, 4'hb, 4'he, 4'h7, 4'ha, 4'hd, 4'h3, 4'h6, 4'h9, 4'hc, 4'h2, 4'h5, 4'h8, 4'h1, 4'h4, 4'h0
  };

  localparam logic [63:0][5:0] Diag8 = {
    6'h3f,
    6'h37,
    6'h3e,
    6'h2f,
    6'h36,
    6'h3d,
    6'h27,
    6'h2e,
    6'h35,
    6'h3c,
    6'h1f,
    6'h26,
    6'h2d,
    6'h34,
    6'h3b,
    6'h17,
    6'h1e,
    6'h25,
    6'h2c,
    6'h33,
    6'h3a,
    6'h0f,
    6'h16,
    6'h1d,
    6'h24,
    6'h2b,
    6'h32,
    6'h39,
    6'h07,
    6'h0e,
    6'h15,
    6'h1c,
    6'h23,
    6'h2a,
    6'h31,
    6'h38,
    6'h06,
    6'h0d,
    6'h14,
    6'h1b,
    6'h22,
    6'h29,
    6'h30,
    6'h05,
    6'h0c,
    6'h13,
    6'h1a,
    6'h21,
    6'h28,
    6'h04,
    6'h0b,
    6'h12,
    6'h19,
    6'h20,
    6'h03,
    6'h0a,
    6'h11,
    6'h18,
    6'h02,
    6'h09,
    6'h10,
    6'h01,
    6'h08,
    6'h00
  };

  // inverse diagonal scans, entry {y, x} is the scan index
  localparam logic [3:0][1:0] Diag2Inv = {2'd3, 2'd1, 2'd2, 2'd0};

  localparam logic [15:0][3:0] Diag4Inv = {
    4'd15,
    4'd13,
    4'd10,
    4'd6,
    4'd14,
    4'd11,
    4'd7,
    4'd3,
    4'd12,
    4'd8,
    4'd4,
    4'd1,
    4'd9,
    4'd5,
    4'd2,
    4'd0
  };

  localparam logic [63:0][5:0] Diag8Inv = {
    6'd63,
    6'd61,
    6'd58,
    6'd54,
    6'd49,
    6'd43,
    6'd36,
    6'd28,
    6'd62,
    6'd59,
    6'd55,
    6'd50,
    6'd44,
    6'd37,
    6'd29,
    6'd21,
    6'd60,
    6'd56,
    6'd51,
    6'd45,
    6'd38,
    6'd30,
    6'd22,
    6'd15,
    6'd57,
    6'd52,
    6'd46,
    6'd39,
    6'd31,
    6'd23,
    6'd16,
    6'd10,
    6'd53,
    6'd47,
    6'd40,
    6'd32,
    6'd24,
    6'd17,
    6'd11,
    6'd6,
    6'd48,
    6'd41,
    6'd33,
    6'd25,
    6'd18,
    6'd12,
    6'd7,
    6'd3,
    6'd42,
    6'd34,
    6'd26,
    6'd19,
    6'd13,
    6'd8,
    6'd4,
    6'd1,
    6'd35,
    6'd27,
    6'd20,
    6'd14,
    6'd9,
    6'd5,
    6'd2,
    6'd0
  };

  // sigCtx of a 4x4 block by raster position
  localparam logic [15:0][3:0] CtxIdxMap = {
    4'd8, 4'd8, 4'd7, 4'd7, 4'd8, 4'd8, 4'd6, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd5, 4'd4, 4'd1, 4'd0
  };

  // what each outstanding decoder request was, oldest first
  typedef enum logic [3:0] {
    DescLastX = 4'd0,
    DescLastY = 4'd1,
    DescSuffix = 4'd2,
    DescCsbf = 4'd3,
    DescAlt = 4'd4,
    DescSig = 4'd5,
    DescGt1 = 4'd6,
    DescGt2 = 4'd7,
    DescSign = 4'd8,
    DescRem = 4'd9
  } slp_hevc_desc_e;

  // coeff_abs_level_remaining parse state between bypass bins
  typedef struct packed {
    logic done;
    logic err;
    logic suffix;
    logic [4:0] ones;
    logic [4:0] left;
    logic [2:0] rice;
    logic [RemCountW-1:0] idx;
    logic [RemAccW-1:0] acc;
  } slp_rem_state_t;

  // remaining levels of one sub-block: an optional base-3 level first, then
  // base-2 levels, then base-1 levels
  typedef struct packed {
    logic [RemCountW-1:0] count;
    logic has3;
    logic [3:0] twos;
  } slp_rem_plan_t;

  // a finished coeff_abs_level_remaining before its value is formed
  typedef struct packed {
    logic [4:0] ones;
    logic [2:0] rice;
    logic [RemAccW-1:0] acc;
  } slp_rem_raw_t;

  // a parse state with flags that the next steps decide on, kept ahead so that a chain of
  // steps needs no adder between its decisions: the level being parsed is the last one, one
  // suffix bin is left, and the base level of the current level
  typedef struct packed {
    slp_rem_state_t state;
    logic last;
    logic left_one;
    logic [1:0] base;
  } slp_rem_fast_t;

  // an outstanding decoder request. A rem group carries the parse state, plan and skip
  // that it starts from, the states after its first two bins by their pattern (stored
  // with the issue), and its done and error flags by pattern (filled in the next cycle).
  typedef struct packed {
    slp_hevc_desc_e kind;
    logic start;
    logic blk_id;
    slp_resid_t resid;
    logic [SbIdxW-1:0] sub_block;
    logic [3:0] pos;
    logic [2:0] count;
    logic infer_dc;
    logic [2:0] skip;
    slp_rem_state_t group_source;
    slp_rem_plan_t group_plan;
    logic [2:0] group_skip;
    slp_rem_state_t [3:0] group_mid;
    logic [15:0] done_mask;
    logic [15:0] err_mask;
  } slp_hevc_desc_t;

  // phases of the decoder request walk
  typedef enum logic [3:0] {
    PhIdle = 4'd0,
    PhLastX = 4'd1,
    PhLastY = 4'd2,
    PhSuffix = 4'd3,
    PhLastWait = 4'd4,
    PhCsbf = 4'd5,
    PhAlt = 4'd6,
    PhAltRes = 4'd7,
    PhSig = 4'd8,
    PhGt1 = 4'd9,
    PhGt2 = 4'd10,
    PhSign = 4'd11,
    PhRem = 4'd12,
    PhRemWait = 4'd13,
    PhRemExact = 4'd14
  } slp_hevc_phase_e;

  // state of the decoder request walk. The issued count is of prefix pairs, suffix bins,
  // greater1 groups or signs, by phase. A doomed group is a continuation that its
  // predecessor's result has already made void.
  typedef struct packed {
    slp_hevc_phase_e phase;
    slp_resid_t blk;
    logic blk_id;
    logic [4:0] issued;
    logic [SbIdxW-1:0] sub_block;
    logic has_last;
    logic [3:0] sig_pos;
    logic prev_gt1_one;
    logic continued;
    logic doomed;
    logic use_ones_state;
    slp_rem_state_t ones_state;
  } slp_hevc_walk_t;

  // candidate state changes of a cycle: the one that needs no result, then those that a
  // result picks
  typedef enum logic [1:0] {
    PickBase   = 2'd0,
    PickFirst  = 2'd1,
    PickSecond = 2'd2,
    PickThird  = 2'd3
  } slp_hevc_pick_e;

  // resets of what the results have shown, that go with a state change
  typedef struct packed {
    logic sig_count_load;
    logic sig_count_one;
    logic gt1_one_clear;
    logic prefix_end_clear;
  } slp_hevc_known_reset_t;

  // context indices of a walk state and whether the first equals the second or third
  typedef struct packed {
    logic [2:0][CtxW-1:0] ctx;
    logic same01;
    logic same02;
  } slp_hevc_ctx_t;

  // contexts of one sub-block: sig_coeff_flag by scan position, whether each equals the
  // one at the position below it, and coded_sub_block_flag
  typedef struct packed {
    logic [15:0][CtxW-1:0] sig;
    logic [15:0] same_below;
    logic [CtxW-1:0] csbf;
  } slp_hevc_sb_ctx_t;

  // contexts that depend on the block alone: the last position prefix bins of x and y with
  // whether each equals the next, and greater1 and greater2 by {ctxSet, greater1Ctx}
  typedef struct packed {
    logic [1:0][15:0][CtxW-1:0] last;
    logic [1:0][15:0] last_same_next;
    logic [15:0][CtxW-1:0] gt1;
    logic [3:0][CtxW-1:0] gt2;
  } slp_hevc_blk_ctx_t;

  // regular request whose next modes come from equalities known in advance
  function automatic slp_bin_req_t regular_pick(input slp_cond_e cond, input logic [CtxW-1:0] ctx,
                                                input logic second0, input logic [CtxW-1:0] ctx0,
                                                input logic same0, input logic second1,
                                                input logic [CtxW-1:0] ctx1, input logic same1);
    slp_bin_req_t req;
    slp_next_e next0;
    slp_next_e next1;
    next0 = !second0 ? NextNone : same0 ? NextSame : NextIndex;
    next1 = !second1 ? NextNone : same1 ? NextSame : NextIndex;
    req = '0;
    req.kind = BinRegular;
    req.cond = cond;
    req.sel = SelNone;
    req.ctx_a[0] = ctx;
    req.ctx_a[1] = ctx;
    req.ctx_b[0] = ctx0;
    req.ctx_b[1] = ctx1;
    for (int s = 0; s < 2; s++) begin
      req.next[s][0] = next0;
      req.next[s][1] = next1;
    end
    req.count = 3'd1;
    return req;
  endfunction

  // one decoded sub-block: flags and signs by rank (rank 0 is the highest scan
  // position), remaining levels by their order in the bitstream
  typedef struct packed {
    logic [15:0] sig;
    logic [4:0] sig_count;
    logic [7:0] gt1;
    logic [2:0] gt2_rank;
    logic gt2;
    logic [15:0] sign;
    logic hidden;
    logic [1:0] scan_idx;
    logic range_risk;
  } slp_hevc_sb_t;

  // encoder work items in coding order
  typedef enum logic [1:0] {
    ItemSb = 2'd0,
    ItemEmpty = 2'd1,
    ItemZero = 2'd2
  } slp_hevc_item_e;

  // one item from the record reader: a listed sub-block with its coefficients in raster
  // order, one or two empty sub-blocks, or an empty sub-block 0
  typedef struct packed {
    slp_hevc_item_e kind;
    logic two;
    logic [SbIdxW-1:0] sb;
    logic has_last;
    logic has_csbf;
    logic blk_end;
    logic [2:0] log2_size;
    logic [1:0] c_idx;
    logic [1:0] scan_idx;
    logic hiding;
    logic [63:0] csbf;
    logic [15:0][15:0] coef;
    logic [15:0] sig;
  } slp_hevc_item_t;

  // a prepared item: flags by scan position or by rank, levels by rank
  typedef struct packed {
    slp_hevc_item_e kind;
    logic two;
    logic [SbIdxW-1:0] sb;
    logic has_last;
    logic has_csbf;
    logic blk_end;
    logic [2:0] log2_size;
    logic [1:0] c_idx;
    logic [1:0] scan_idx;
    logic [63:0] csbf;
    logic [3:0] x_prefix;
    logic [3:0] y_prefix;
    logic [2:0] x_sfx_len;
    logic [2:0] y_sfx_len;
    logic [2:0] x_sfx;
    logic [2:0] y_sfx;
    logic [3:0] sig_start;
    logic sig_none;
    logic dc_inferred;
    logic [15:0] sig;
    logic [4:0] sig_count;
    logic [7:0] gt1;
    logic [2:0] g2_rank;
    logic gt2;
    logic [15:0] sign;
    logic [4:0] sign_count;
    logic [15:0] need;
    logic [15:0][15:0] level;
  } slp_hevc_prep_t;

  // decoded state that the request side reads back, all registered
  typedef struct packed {
    logic blk_id;
    logic prefix_done;
    logic [3:0] x_prefix;
    logic [3:0] y_prefix;
    logic last_ready;
    logic [SbIdxW-1:0] last_sb;
    logic [3:0] last_pos;
    logic [63:0] csbf;
    logic [SbIdxW-1:0] sub_block;
    logic sig_done;
    logic [4:0] sig_count;
    logic hidden;
    logic gt_done;
    slp_rem_plan_t plan;
    slp_rem_state_t rem;
  } slp_hevc_decoded_t;

  // position of scan index i in a square of side 1 << log2_side (0 to 3), as {y, x}
  function automatic logic [5:0] scan_pos(input logic [1:0] log2_side, input logic [1:0] scan_idx,
                                          input logic [5:0] i);
    logic [5:0] pos;
    pos = '0;
    case (log2_side)
      2'd0: pos = '0;
      2'd1: begin
        case (scan_idx)
          2'd1: pos = {2'b0, i[1], 2'b0, i[0]};
          2'd2: pos = {2'b0, i[0], 2'b0, i[1]};
          default: pos = {2'b0, Diag2[i[1:0]][1], 2'b0, Diag2[i[1:0]][0]};
        endcase
      end
      2'd2: begin
        case (scan_idx)
          2'd1: pos = {1'b0, i[3:2], 1'b0, i[1:0]};
          2'd2: pos = {1'b0, i[1:0], 1'b0, i[3:2]};
          default: pos = {1'b0, Diag4[i[3:0]][3:2], 1'b0, Diag4[i[3:0]][1:0]};
        endcase
      end
      default: begin
        case (scan_idx)
          2'd1: pos = i;
          2'd2: pos = {i[2:0], i[5:3]};
          default: pos = Diag8[i];
        endcase
      end
    endcase
    return pos;
  endfunction

  // scan index of position (x, y) in a square of side 1 << log2_side
  function automatic logic [5:0] scan_index(input logic [1:0] log2_side, input logic [1:0] scan_idx,
                                            input logic [2:0] x, input logic [2:0] y);
    logic [5:0] idx;
    idx = '0;
    case (log2_side)
      2'd0: idx = '0;
      2'd1: begin
        case (scan_idx)
          2'd1: idx = {4'b0, y[0], x[0]};
          2'd2: idx = {4'b0, x[0], y[0]};
          default: idx = {4'b0, Diag2Inv[{y[0], x[0]}]};
        endcase
      end
      2'd2: begin
        case (scan_idx)
          2'd1: idx = {2'b0, y[1:0], x[1:0]};
          2'd2: idx = {2'b0, x[1:0], y[1:0]};
          default: idx = {2'b0, Diag4Inv[{y[1:0], x[1:0]}]};
        endcase
      end
      default: begin
        case (scan_idx)
          2'd1: idx = {y, x};
          2'd2: idx = {x, y};
          default: idx = Diag8Inv[{y, x}];
        endcase
      end
    endcase
    return idx;
  endfunction

  // raster index (y * 4 + x) of scan position n in a 4x4 sub-block
  function automatic logic [3:0] raster4(input logic [1:0] scan_idx, input logic [3:0] n);
    case (scan_idx)
      2'd1: return n;
      2'd2: return {n[1:0], n[3:2]};
      default: return Diag4[n];
    endcase
  endfunction

  // bit of sub-block (x, y) in a map of side 1 << log2_side
  function automatic logic [5:0] map_bit(input logic [1:0] log2_side, input logic [2:0] x,
                                         input logic [2:0] y);
    logic [5:0] idx;
    case (log2_side)
      2'd0: idx = '0;
      2'd1: idx = {4'b0, y[0], x[0]};
      2'd2: idx = {2'b0, y[1:0], x[1:0]};
      default: idx = {y, x};
    endcase
    return idx;
  endfunction

  // coded_sub_block_flag of the right and below neighbours, right in bit 0
  function automatic logic [1:0] csbf_nbr(input logic [63:0] map, input logic [1:0] log2_side,
                                          input logic [5:0] pos);
    logic [2:0] x;
    logic [2:0] y;
    logic [2:0] last;
    logic [1:0] nbr;
    x = pos[2:0];
    y = pos[5:3];
    last = 3'((1 << log2_side) - 1);
    nbr[0] = (x != last) && map[map_bit(log2_side, x+3'd1, y)];
    nbr[1] = (y != last) && map[map_bit(log2_side, x, y+3'd1)];
    return nbr;
  endfunction

  function automatic logic [CtxW-1:0] csbf_ctx(input logic [1:0] c_idx, input logic [1:0] nbr);
    return CtxW'(HevcCsbf) + CtxW'(nbr != 2'b00) + ((c_idx != 2'd0) ? CtxW'(2) : CtxW'(0));
  endfunction

  // sig_coeff_flag context offset of scan position n in sub-block pos ({y, x}), within the
  // luma or chroma set
  function automatic logic [4:0] sig_local(input logic [2:0] log2_size, input logic [1:0] c_idx,
                                           input logic [1:0] scan_idx, input logic [5:0] pos,
                                           input logic [3:0] n, input logic [1:0] nbr);
    logic [3:0] rast;
    logic [1:0] xp;
    logic [1:0] yp;
    logic [2:0] xy;
    logic [4:0] sig;
    rast = raster4(scan_idx, n);
    xp   = rast[1:0];
    yp   = rast[3:2];
    xy   = {1'b0, xp} + {1'b0, yp};
    if (log2_size == 3'd2) begin
      sig = {1'b0, CtxIdxMap[rast]};
    end else if (pos == 6'd0 && rast == 4'd0) begin
      sig = 5'd0;
    end else begin
      case (nbr)
        2'b00:   sig = (xy == 3'd0) ? 5'd2 : (xy < 3'd3) ? 5'd1 : 5'd0;
        2'b01:   sig = (yp == 2'd0) ? 5'd2 : (yp == 2'd1) ? 5'd1 : 5'd0;
        2'b10:   sig = (xp == 2'd0) ? 5'd2 : (xp == 2'd1) ? 5'd1 : 5'd0;
        default: sig = 5'd2;
      endcase
      if (c_idx == 2'd0) begin
        if (pos != 6'd0) begin
          sig = sig + 5'd3;
        end
        if (log2_size == 3'd3) begin
          sig = sig + ((scan_idx == 2'd0) ? 5'd9 : 5'd15);
        end else begin
          sig = sig + 5'd21;
        end
      end else begin
        sig = sig + ((log2_size == 3'd3) ? 5'd9 : 5'd12);
      end
    end
    return sig;
  endfunction

  // sig_coeff_flag context: the offset placed in the context map
  function automatic logic [CtxW-1:0] sig_ctx(input logic [2:0] log2_size, input logic [1:0] c_idx,
                                              input logic [1:0] scan_idx, input logic [5:0] pos,
                                              input logic [3:0] n, input logic [1:0] nbr);
    return CtxW'(HevcSig) + CtxW'(sig_local(log2_size, c_idx, scan_idx, pos, n, nbr)) +
        ((c_idx != 2'd0) ? CtxW'(27) : CtxW'(0));
  endfunction

  // last_sig_coeff prefix context of bin b
  function automatic logic [CtxW-1:0] last_ctx(input logic [2:0] log2_size, input logic [1:0] c_idx,
                                               input logic is_y, input logic [3:0] b);
    logic [4:0] offset;
    logic [3:0] inc;
    if (c_idx == 2'd0) begin
      offset = 5'd3 * {2'b0, log2_size - 3'd2} + {4'b0, log2_size == 3'd5};
      inc = b >> ((log2_size + 3'd1) >> 2);
    end else begin
      offset = 5'd15;
      inc = b >> (log2_size - 3'd2);
    end
    return (is_y ? CtxW'(HevcLastY) : CtxW'(HevcLastX)) + CtxW'(offset) + CtxW'(inc);
  endfunction

  function automatic logic [CtxW-1:0] gt1_ctx(input logic [1:0] c_idx, input logic [1:0] ctx_set,
                                              input logic [1:0] g1);
    return CtxW'(HevcGt1) + ((c_idx != 2'd0) ? CtxW'(16) : CtxW'(0)) + CtxW'({ctx_set, g1});
  endfunction

  function automatic logic [CtxW-1:0] gt2_ctx(input logic [1:0] c_idx, input logic [1:0] ctx_set);
    return CtxW'(HevcGt2) + ((c_idx != 2'd0) ? CtxW'(4) : CtxW'(0)) + CtxW'(ctx_set);
  endfunction

  // second bin of a regular pair: the same context needs the updated state
  function automatic slp_next_e next_mode(input logic valid, input logic [CtxW-1:0] first,
                                          input logic [CtxW-1:0] second);
    if (!valid) begin
      return NextNone;
    end
    return (first == second) ? NextSame : NextIndex;
  endfunction

  // regular request, same next modes for both summaries
  function automatic slp_bin_req_t regular_req(input slp_cond_e cond, input logic [CtxW-1:0] ctx,
                                               input logic second0, input logic [CtxW-1:0] ctx0,
                                               input logic second1, input logic [CtxW-1:0] ctx1);
    slp_bin_req_t req;
    req = '0;
    req.kind = BinRegular;
    req.cond = cond;
    req.sel = SelNone;
    req.ctx_a[0] = ctx;
    req.ctx_a[1] = ctx;
    req.ctx_b[0] = ctx0;
    req.ctx_b[1] = ctx1;
    for (int s = 0; s < 2; s++) begin
      req.next[s][0] = next_mode(second0, ctx, ctx0);
      req.next[s][1] = next_mode(second1, ctx, ctx1);
    end
    req.count = 3'd1;
    return req;
  endfunction

  function automatic slp_bin_req_t bypass_req(input logic [2:0] count);
    slp_bin_req_t req;
    req = '0;
    req.kind = BinBypass;
    req.cond = CondAlways;
    req.count = count;
    for (int p = 0; p < 16; p++) begin
      req.commit[p] = count;
    end
    return req;
  endfunction

  function automatic logic [1:0] rem_base(input logic has3, input logic [3:0] twos,
                                          input logic [RemCountW-1:0] idx);
    if (has3 && idx == '0) begin
      return 2'd3;
    end
    if (idx < RemCountW'(has3) + RemCountW'(twos)) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

  function automatic slp_rem_state_t rem_start(input logic [RemCountW-1:0] count);
    slp_rem_state_t state;
    state = '0;
    state.done = (count == '0);
    return state;
  endfunction

  // A remaining level can take its coefficient out of the 16-bit range only when its prefix ones
  // and Rice parameter add up to this sum or more; below it the level is at most 16,415.
  localparam int unsigned RangeRiskSum = 17;

  function automatic logic rem_range_risk(input logic [4:0] ones, input logic [2:0] rice);
    return (6'(ones) + 6'(rice)) >= 6'(RangeRiskSum);
  endfunction

  // value of a finished coeff_abs_level_remaining, saturated to 16 bits
  function automatic logic [15:0] rem_value(input logic [4:0] ones, input logic [2:0] rice,
                                            input logic [RemAccW-1:0] acc);
    logic [21:0] value;
    if (ones < 5'd3) begin
      value = (22'(ones) << rice) + 22'(acc);
    end else begin
      value = (((22'd1 << (ones - 5'd3)) + 22'd2) << rice) + 22'(acc);
    end
    return (value > 22'hffff) ? 16'hffff : value[15:0];
  endfunction

  // one bypass bin of the remaining-level phase; finished reports a completed value
  function automatic slp_rem_state_t rem_step(input slp_rem_state_t state,
                                              input slp_rem_plan_t plan, input logic bin,
                                              output logic finished, output slp_rem_raw_t raw);
    slp_rem_state_t after;
    logic [4:0] length;
    logic [1:0] base;
    logic grow;
    after = state;
    finished = 1'b0;
    raw = '0;
    length = (state.ones < 5'd3) ? 5'(state.rice) : state.ones - 5'd3 + 5'(state.rice);
    if (state.done) begin
      return after;
    end
    if (!state.suffix) begin
      if (bin) begin
        if (state.ones == 5'(HevcRemPrefixMax)) begin
          after.err = 1'b1;
        end else begin
          after.ones = state.ones + 5'd1;
        end
      end else if (length == '0) begin
        finished = 1'b1;
      end else begin
        after.suffix = 1'b1;
        after.left = length;
        after.acc = '0;
      end
    end else begin
      after.acc  = {state.acc[RemAccW-2:0], bin};
      after.left = state.left - 5'd1;
      finished   = (state.left == 5'd1);
    end
    if (finished) begin
      raw.ones = after.ones;
      raw.rice = state.rice;
      raw.acc = after.acc;

      // the rice parameter grows when base + value > 3 << rice; a prefix of three
      // or more ones always makes the level large enough
      base = rem_base(plan.has3, plan.twos, state.idx);
      grow = (after.ones >= 5'd3) ||
          ({2'b0, after.acc[4:0]} + 7'(base) > (7'(5'd3 - after.ones) << state.rice));
      after.rice = (grow && state.rice != 3'd4) ? state.rice + 3'd1 : state.rice;
      after.idx = state.idx + 1'b1;
      after.suffix = 1'b0;
      after.ones = '0;
      after.left = '0;
      after.acc = '0;
      after.done = (state.idx + 1'b1 == plan.count);
    end
    return after;
  endfunction

  function automatic slp_rem_fast_t rem_fast_in(input slp_rem_state_t state,
                                                input slp_rem_plan_t plan);
    slp_rem_fast_t fast;
    fast.state = state;
    fast.last = (state.idx + 1'b1 == plan.count);
    fast.left_one = (state.left == 5'd1);
    fast.base = rem_base(plan.has3, plan.twos, state.idx);
    return fast;
  endfunction

  // rem_step on a state with its flags. The suffix length is 0 exactly when rice is 0 and
  // at most three ones were seen, and 1 for rice 1 below four ones or for four ones and
  // rice 0, so neither test waits for the length adder.
  function automatic slp_rem_fast_t rem_fast_step(input slp_rem_fast_t fast,
                                                  input slp_rem_plan_t plan, input logic bin,
                                                  output logic finished, output slp_rem_raw_t raw);
    slp_rem_fast_t after;
    logic [4:0] length;
    logic length_zero;
    logic length_one;
    logic grow;
    after = fast;
    finished = 1'b0;
    raw = '0;
    length = '0;
    length_zero = 1'b0;
    length_one = 1'b0;
    grow = 1'b0;
    if (!fast.state.done) begin
      length = (fast.state.ones < 5'd3) ? 5'(fast.state.rice) :
          fast.state.ones - 5'd3 + 5'(fast.state.rice);
      length_zero = (fast.state.rice == 3'd0) && (fast.state.ones <= 5'd3);
      length_one = (fast.state.ones < 5'd3) ? (fast.state.rice == 3'd1) :
          ((fast.state.ones == 5'd3 && fast.state.rice == 3'd1) ||
           (fast.state.ones == 5'd4 && fast.state.rice == 3'd0));
      if (!fast.state.suffix) begin
        if (bin) begin
          if (fast.state.ones == 5'(HevcRemPrefixMax)) begin
            after.state.err = 1'b1;
          end else begin
            after.state.ones = fast.state.ones + 5'd1;
          end
        end else if (length_zero) begin
          finished = 1'b1;
        end else begin
          after.state.suffix = 1'b1;
          after.state.left = length;
          after.state.acc = '0;
          after.left_one = length_one;
        end
      end else begin
        after.state.acc = {fast.state.acc[RemAccW-2:0], bin};
        after.state.left = fast.state.left - 5'd1;
        after.left_one = (fast.state.left == 5'd2);
        finished = fast.left_one;
      end
      if (finished) begin
        raw.ones = after.state.ones;
        raw.rice = fast.state.rice;
        raw.acc = after.state.acc;
        grow = (after.state.ones >= 5'd3) ||
            ({2'b0, after.state.acc[4:0]} + 7'(fast.base) >
             (7'(5'd3 - after.state.ones) << fast.state.rice));
        after.state.rice =
            (grow && fast.state.rice != 3'd4) ? fast.state.rice + 3'd1 : fast.state.rice;
        after.state.idx = fast.state.idx + 1'b1;
        after.state.suffix = 1'b0;
        after.state.ones = '0;
        after.state.left = '0;
        after.state.acc = '0;
        after.state.done = fast.last;
        after.last = (fast.state.idx + 5'd2 == plan.count);
        after.left_one = 1'b0;
        after.base = rem_base(plan.has3, plan.twos, fast.state.idx + 1'b1);
      end
    end
    return after;
  endfunction

  // last_sig_coeff prefix of a coordinate
  function automatic logic [3:0] last_prefix(input logic [4:0] v);
    if (v < 5'd4) begin
      return 4'(v);
    end
    if (v[4]) begin
      return {3'd4, v[3]};
    end
    if (v[3]) begin
      return {3'd3, v[2]};
    end
    return {3'd2, v[1]};
  endfunction

  // bins of coeff_abs_level_remaining, first bin in bit 31; values up to 32767 fit
  function automatic logic [37:0] rem_bins(input logic [15:0] v, input logic [2:0] rice);
    logic [15:0] q;
    logic [15:0] m;
    logic [ 4:0] exp;
    logic [ 4:0] ones;
    logic [ 4:0] len;
    logic [15:0] suffix;
    logic [ 5:0] total;
    logic [31:0] bits;
    q   = v >> rice;
    exp = '0;
    if (q < 16'd4) begin
      ones = 5'(q);
      len = 5'(rice);
      suffix = v & ((16'd1 << rice) - 16'd1);
    end else begin
      m = q - 16'd2;
      for (int b = 1; b < 16; b++) begin
        if (m[b]) begin
          exp = 5'(b);
        end
      end
      ones = exp + 5'd3;
      len = exp + 5'(rice);
      suffix = v - (((16'd1 << exp) + 16'd2) << rice);
    end
    total = 6'(ones) + 6'd1 + 6'(len);
    bits  = ((32'd1 << ones) - 32'd1) << (len + 5'd1);
    bits  = (bits | 32'(suffix)) << (6'd32 - total);
    return {total, bits};
  endfunction

  // parse state after two bins of a group of four, from bin first on; the first skip bins
  // of the group are signs
  /* verilator lint_off UNUSEDSIGNAL */
  // the finished flag and raw value of each step serve the result side only
  function automatic slp_rem_state_t rem_pair(input slp_rem_state_t state,
                                              input slp_rem_plan_t plan, input logic [2:0] skip,
                                              input logic [2:0] first, input logic [1:0] pair);
    slp_rem_fast_t current;
    logic finished;
    slp_rem_raw_t raw;
    current = rem_fast_in(state, plan);
    for (int b = 0; b < 2; b++) begin
      if (first + 3'(b) >= skip && !current.state.done && !current.state.err) begin
        current = rem_fast_step(current, plan, pair[b], finished, raw);
      end
    end
    return current.state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // parse state after a group of four whose bins after the skip signs are all 1, in closed
  // form: ones run on in the prefix, or finish the suffix and start the next prefix, so at
  // most one level ends
  function automatic slp_rem_state_t rem_ones(input slp_rem_state_t state,
                                              input slp_rem_plan_t plan, input logic [2:0] skip);
    slp_rem_state_t after;
    logic [2:0] level_bins;
    logic [2:0] suffix_left;
    logic [5:0] total;
    logic [4:0] acc;
    logic [1:0] base;
    logic grow;
    after = state;
    level_bins = (skip >= 3'd4) ? 3'd0 : 3'd4 - skip;
    suffix_left = 3'(state.left);
    total = 6'(state.ones) + 6'(level_bins);
    acc = 5'(state.acc << suffix_left) | ((5'd1 << suffix_left) - 5'd1);
    base = rem_base(plan.has3, plan.twos, state.idx);
    grow = (state.ones >= 5'd3) || ({2'b0, acc} + 7'(base) > (7'(5'd3 - state.ones) << state.rice));
    if (state.done || level_bins == 3'd0) begin
      after = state;
    end else if (!state.suffix) begin
      if (total > 6'(HevcRemPrefixMax)) begin
        after.ones = 5'(HevcRemPrefixMax);
        after.err  = 1'b1;
      end else begin
        after.ones = 5'(total);
      end
    end else if (state.left > 5'(level_bins)) begin
      after.acc  = (state.acc << level_bins) | ((RemAccW'(1) << level_bins) - RemAccW'(1));
      after.left = state.left - 5'(level_bins);
    end else begin
      after.rice = (grow && state.rice != 3'd4) ? state.rice + 3'd1 : state.rice;
      after.idx = state.idx + 1'b1;
      after.suffix = 1'b0;
      after.left = '0;
      after.acc = '0;
      after.done = (state.idx + 1'b1 == plan.count);
      after.ones = after.done ? 5'd0 : 5'(level_bins - suffix_left);
    end
    return after;
  endfunction

  // done flags of a group of four by pattern, in one piece, for checks
  /* verilator lint_off UNUSEDSIGNAL */
  // the commit table and the state after four ones are not read here
  function automatic logic [15:0] rem_done_mask(input slp_rem_state_t state,
                                                input slp_rem_plan_t plan, input logic [2:0] skip);
    logic [15:0][2:0] commit;
    logic [15:0] done_mask;
    slp_rem_state_t ones_state;
    rem_group_ref(state, plan, skip, commit, done_mask, ones_state);
    return done_mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // commit counts of a bypass group of four whose first skip bins are signs. A group ends
  // with the prefix one that makes the error, so that the engine takes no bit behind it. A
  // group formed after the error is dropped or aborted, and still commits its bins because
  // the engine takes no empty group.
  /* verilator lint_off UNUSEDSIGNAL */
  // the finished flag and raw value of each step serve the result side only
  function automatic void rem_group(input slp_rem_state_t state, input slp_rem_plan_t plan,
                                    input logic [2:0] skip, output logic [15:0][2:0] commit,
                                    output logic [15:0] done_mask,
                                    output slp_rem_state_t ones_state);
    slp_rem_fast_t current;
    logic finished;
    slp_rem_raw_t raw;
    logic [2:0] used;
    ones_state = state;
    for (int p = 0; p < 16; p++) begin
      current = rem_fast_in(state, plan);
      used = '0;
      for (int b = 0; b < 4; b++) begin
        if (3'(b) < skip) begin
          used = used + 3'd1;
        end else if (!current.state.done && !(current.state.err && !state.err)) begin
          used = used + 3'd1;
          current = rem_fast_step(current, plan, p[b], finished, raw);
        end
      end
      commit[p] = used;
      done_mask[p] = current.state.done;
      if (p == 15) begin
        ones_state = current.state;
      end
    end
  endfunction

  // the same tables one plain step at a time, for checks
  function automatic void rem_group_ref(input slp_rem_state_t state, input slp_rem_plan_t plan,
                                        input logic [2:0] skip, output logic [15:0][2:0] commit,
                                        output logic [15:0] done_mask,
                                        output slp_rem_state_t ones_state);
    slp_rem_state_t current;
    logic finished;
    slp_rem_raw_t raw;
    logic [2:0] used;
    ones_state = state;
    for (int p = 0; p < 16; p++) begin
      current = state;
      used = '0;
      for (int b = 0; b < 4; b++) begin
        if (3'(b) < skip) begin
          used = used + 3'd1;
        end else if (!current.done && !(current.err && !state.err)) begin
          used = used + 3'd1;
          current = rem_step(current, plan, p[b], finished, raw);
        end
      end
      commit[p] = used;
      done_mask[p] = current.done;
      if (p == 15) begin
        ones_state = current;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic slp_hevc_sb_ctx_t sb_contexts(
      input logic [2:0] log2_size, input logic [1:0] c_idx, input logic [1:0] scan_idx,
      input logic [63:0] map, input logic [SbIdxW-1:0] sub_block);
    slp_hevc_sb_ctx_t contexts;
    logic [1:0] log2_sb_width;
    logic [5:0] pos;
    logic [1:0] nbr;
    logic [15:0][4:0] local_sig;
    log2_sb_width = 2'(log2_size - 3'd2);
    pos = scan_pos(log2_sb_width, scan_idx, sub_block);
    nbr = csbf_nbr(map, log2_sb_width, pos);
    contexts = '0;
    // equal offsets give equal contexts, and the offsets are compared before the add
    for (int n = 0; n < 16; n++) begin
      local_sig[n] = sig_local(log2_size, c_idx, scan_idx, pos, 4'(n), nbr);
      contexts.sig[n] = CtxW'(HevcSig) + CtxW'(local_sig[n]) +
          ((c_idx != 2'd0) ? CtxW'(27) : CtxW'(0));
    end
    for (int n = 1; n < 16; n++) begin
      contexts.same_below[n] = (local_sig[n] == local_sig[n-1]);
    end
    contexts.csbf = csbf_ctx(c_idx, nbr);
    return contexts;
  endfunction

  function automatic slp_hevc_blk_ctx_t block_contexts(input logic [2:0] log2_size,
                                                       input logic [1:0] c_idx);
    slp_hevc_blk_ctx_t contexts;
    contexts = '0;
    for (int y = 0; y < 2; y++) begin
      for (int b = 0; b < 16; b++) begin
        contexts.last[y][b] = last_ctx(log2_size, c_idx, y != 0, 4'(b));
      end
      for (int b = 0; b < 15; b++) begin
        contexts.last_same_next[y][b] = (contexts.last[y][b] == contexts.last[y][b+1]);
      end
    end
    for (int i = 0; i < 16; i++) begin
      contexts.gt1[i] = gt1_ctx(c_idx, 2'(i / 4), 2'(i % 4));
    end
    for (int i = 0; i < 4; i++) begin
      contexts.gt2[i] = gt2_ctx(c_idx, 2'(i));
    end
    return contexts;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // a state's level parse and the equalities of the sub-block before it are not read
  // contexts of a walk state from the sub-block tables of its sub-block and the one
  // before it; the greater1 flags after the first group take ctx[0] before a 1 was seen
  // and ctx[2] after
  function automatic slp_hevc_ctx_t state_contexts(
      input slp_hevc_walk_t state, input slp_hevc_sb_ctx_t current_table,
      input slp_hevc_sb_ctx_t prev_table, input slp_hevc_blk_ctx_t block);
    slp_hevc_ctx_t contexts;
    logic [1:0] ctx_set;
    logic [3:0] first_bin;
    logic is_y;
    ctx_set = {(state.sub_block != '0) && (state.blk.c_idx == 2'd0), state.prev_gt1_one};
    first_bin = {state.issued[2:0], 1'b0};
    is_y = (state.phase == PhLastY);
    contexts = '0;
    case (state.phase)
      PhLastX, PhLastY: begin
        contexts.ctx[0] = block.last[is_y][first_bin];
        contexts.ctx[1] = block.last[is_y][first_bin+4'd1];
        contexts.same01 = block.last_same_next[is_y][first_bin];
      end
      PhCsbf: begin
        contexts.ctx[0] = current_table.csbf;
      end
      PhAlt: begin
        contexts.ctx[0] = current_table.sig[15];
        contexts.ctx[1] = current_table.sig[14];
        contexts.same01 = current_table.same_below[15];
        contexts.ctx[2] = (state.sub_block != SbIdxW'(1)) ? prev_table.csbf : prev_table.sig[15];
        contexts.same02 = (contexts.ctx[0] == contexts.ctx[2]);
      end
      PhSig: begin
        contexts.ctx[0] = current_table.sig[state.sig_pos];
        contexts.ctx[1] = current_table.sig[state.sig_pos-4'd1];
        contexts.same01 = current_table.same_below[state.sig_pos];
      end
      PhGt1: begin
        contexts.ctx[0] = block.gt1[{ctx_set, (state.issued=='0)?2'd1 : 2'd3}];
        contexts.ctx[1] = block.gt1[{ctx_set, 2'd2}];
        contexts.ctx[2] = block.gt1[{ctx_set, 2'd0}];
      end
      PhGt2: begin
        contexts.ctx[0] = block.gt2[ctx_set];
      end
      default: ;
    endcase
    return contexts;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // length of the last_sig_coeff suffix that follows a prefix
  function automatic logic [2:0] last_suffix_length(input logic [3:0] prefix);
    return (prefix > 4'd3) ? 3'(prefix[3:1] - 3'd1) : 3'd0;
  endfunction

  // leave a finished sub-block for the next one in decoding order
  function automatic slp_hevc_walk_t next_sub_block(input slp_hevc_walk_t state);
    slp_hevc_walk_t next;
    next = state;
    next.has_last = 1'b0;
    if (state.sub_block == '0) begin
      next.phase = PhIdle;
    end else begin
      next.sub_block = state.sub_block - 1'b1;
      if (state.sub_block == SbIdxW'(1)) begin
        next.phase   = PhSig;
        next.sig_pos = 4'd15;
      end else begin
        next.phase = PhCsbf;
      end
    end
    return next;
  endfunction

endpackage
