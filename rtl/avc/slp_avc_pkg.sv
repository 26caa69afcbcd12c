package slp_avc_pkg;

  import slp_pkg::*;

  // neighbor word: bottom row of a macroblock, I_PCM and skip folded in
  localparam int unsigned NbrLuma = 0;
  localparam int unsigned NbrCb = 4;
  localparam int unsigned NbrCr = 6;
  localparam int unsigned NbrLumaDc = 8;
  localparam int unsigned NbrCbDc = 9;
  localparam int unsigned NbrCrDc = 10;

  localparam int unsigned AvcPrefixMax = 14;

  // coded_block_flags of the macroblock's own blocks, before cbp, skip and I_PCM apply
  typedef struct packed {
    logic [3:0] cr_ac;
    logic [3:0] cb_ac;
    logic cr_dc;
    logic cb_dc;
    logic dc;
    logic [15:0] luma;
  } slp_avc_own_t;

  // flags handed in with a unit where no line buffer is kept; the left word holds the
  // right column of the left macroblock at the line buffer word's bit positions, and own
  // holds the blocks of this macroblock that earlier decisions already coded
  typedef struct packed {
    slp_avc_own_t own;
    logic [NbrFlagsW-1:0] left;
    logic [NbrFlagsW-1:0] above;
  } slp_avc_nbr_t;

  typedef logic [3:0] idx_t;

  // states of the decoder's walk
  typedef enum logic [3:0] {
    WalkIdle,
    WalkCbf,
    WalkSig0,
    WalkSig,
    WalkPrefix0,
    WalkPrefix,
    WalkUnary,
    WalkSuffix,
    WalkSign,
    WalkDone,
    WalkFail
  } slp_avc_walk_e;

  typedef enum logic [2:0] {
    DescCbf,
    DescSig,
    DescPrefix,
    DescUnary,
    DescSuffix,
    DescSign
  } slp_avc_desc_kind_e;

  // what a decoder engine request in flight was for
  typedef struct packed {
    slp_avc_desc_kind_e kind;
    logic [1:0] group;
    logic [2:0] width;
    logic sign;
    idx_t slot;
  } slp_avc_desc_t;

  // ctxBlockCatOffset of the standard, per category
  function automatic logic [CtxW-1:0] cbf_offset(input logic [2:0] cat);
    case (cat)
      3'd1: return CtxW'(4);
      3'd2: return CtxW'(8);
      3'd3: return CtxW'(12);
      3'd4: return CtxW'(16);
      default: return CtxW'(0);
    endcase
  endfunction

  function automatic logic [CtxW-1:0] sig_offset(input logic [2:0] cat);
    case (cat)
      3'd1: return CtxW'(15);
      3'd2: return CtxW'(29);
      3'd3: return CtxW'(44);
      3'd4: return CtxW'(47);
      default: return CtxW'(0);
    endcase
  endfunction

  function automatic logic [CtxW-1:0] abs_offset(input logic [2:0] cat);
    case (cat)
      3'd1: return CtxW'(10);
      3'd2: return CtxW'(20);
      3'd3: return CtxW'(30);
      3'd4: return CtxW'(39);
      default: return CtxW'(0);
    endcase
  endfunction

  // index of the last entry of the coefficient list
  function automatic idx_t last_index(input logic [2:0] cat);
    case (cat)
      3'd1, 3'd4: return idx_t'(14);
      3'd3: return idx_t'(3);
      default: return idx_t'(15);
    endcase
  endfunction

  // significance and last ctxIdxInc of list entry idx; chroma DC has one 2x2 block in 4:2:0
  function automatic logic [3:0] sig_inc(input logic [2:0] cat, input idx_t idx);
    if (cat == 3'd3 && idx > idx_t'(2)) begin
      return 4'd2;
    end
    return idx;
  endfunction

  // 4x4 scans: raster position (4 * row + column) of scan position pos
  function automatic idx_t frame_scan(input idx_t pos);
    case (pos)
      4'd0: return 4'd0;
      4'd1: return 4'd1;
      4'd2: return 4'd4;
      4'd3: return 4'd8;
      4'd4: return 4'd5;
      4'd5: return 4'd2;
      4'd6: return 4'd3;
      4'd7: return 4'd6;
      4'd8: return 4'd9;
      4'd9: return 4'd12;
      4'd10: return 4'd13;
      4'd11: return 4'd10;
      4'd12: return 4'd7;
      4'd13: return 4'd11;
      4'd14: return 4'd14;
      default: return 4'd15;
    endcase
  endfunction

  function automatic idx_t field_scan(input idx_t pos);
    case (pos)
      4'd0: return 4'd0;
      4'd1: return 4'd4;
      4'd2: return 4'd1;
      4'd3: return 4'd8;
      4'd4: return 4'd12;
      4'd5: return 4'd5;
      4'd6: return 4'd9;
      4'd7: return 4'd13;
      4'd8: return 4'd2;
      4'd9: return 4'd6;
      4'd10: return 4'd10;
      4'd11: return 4'd14;
      4'd12: return 4'd3;
      4'd13: return 4'd7;
      4'd14: return 4'd11;
      default: return 4'd15;
    endcase
  endfunction

  // record slot of list entry idx: AC lists start at scan position 1, chroma DC is in list order
  function automatic idx_t coef_slot(input logic [2:0] cat, input logic field, input idx_t idx);
    idx_t pos;
    if (cat == 3'd3) begin
      return idx;
    end
    pos = (cat == 3'd1 || cat == 3'd4) ? idx + 4'd1 : idx;
    return field ? field_scan(pos) : frame_scan(pos);
  endfunction

  // commit table of an EG0 unary group of count bins: up to and including the first 0
  function automatic logic [15:0][2:0] unary_commit(input logic [2:0] count);
    logic [15:0][2:0] table_out;
    for (int p = 0; p < 16; p++) begin
      table_out[p] = count;
      for (int j = 3; j >= 0; j--) begin
        if (j < int'(count) && !p[j]) begin
          table_out[p] = 3'(j + 1);
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [15:0][2:0] full_commit(input logic [2:0] count);
    logic [15:0][2:0] table_out;
    for (int p = 0; p < 16; p++) begin
      table_out[p] = count;
    end
    return table_out;
  endfunction

  // highest set bit, 0 when none
  function automatic idx_t top_bit(input logic [15:0] bits);
    idx_t result;
    result = '0;
    for (int i = 0; i < 16; i++) begin
      if (bits[i]) begin
        result = idx_t'(i);
      end
    end
    return result;
  endfunction

endpackage
