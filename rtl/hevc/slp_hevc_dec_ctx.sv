module slp_hevc_dec_ctx
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // contexts need the phase, position and geometry of a state, not its level parse
    input slp_hevc_seq_t state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [63:0] csbf_i,
    input logic [5:0] pos_i,
    input logic [1:0] nbr_i,
    input logic [1:0] nbr_prev_i,
    output slp_hevc_ctx_t ctx_o
);

  `include "slp_assert.svh"

  logic [2:0] log2_size;
  logic [1:0] c_idx;
  logic [1:0] scan_idx;
  logic [1:0] wl;
  logic [5:0] pos_cur;
  logic [5:0] pos_zero;
  logic [1:0] nbr_cur;
  logic [1:0] nbr_prev;
  logic [1:0] nbr_zero;
  logic [1:0] ctx_set;
  logic [3:0] bin0;

  assign log2_size = state_i.blk.log2_size;
  assign c_idx = state_i.blk.c_idx;
  assign scan_idx = state_i.blk.scan_idx;
  assign wl = 2'(log2_size - 3'd2);

  // the position and neighbours of the state's sub-block and of the one before it come
  // from sub-block indices of registers, formed before the state is chosen
  assign pos_cur = pos_i;
  assign nbr_cur = nbr_i;
  assign nbr_prev = nbr_prev_i;
  assign pos_zero = scan_pos(wl, scan_idx, '0);
  assign nbr_zero = csbf_nbr(csbf_i, wl, pos_zero);
  assign ctx_set = {(state_i.sb != '0) && (c_idx == 2'd0), state_i.g1_prev};
  assign bin0 = {state_i.k[2:0], 1'b0};

  // contexts by phase; the greater1 flags after the first group take ctx[0] before a
  // 1 was seen and ctx[2] after
  always_comb begin
    ctx_o = '0;
    case (state_i.ph)
      PhLastX, PhLastY: begin
        ctx_o.ctx[0] = last_ctx(log2_size, c_idx, state_i.ph == PhLastY, bin0);
        ctx_o.ctx[1] = last_ctx(log2_size, c_idx, state_i.ph == PhLastY, bin0 + 4'd1);
      end
      PhCsbf: begin
        ctx_o.ctx[0] = csbf_ctx(c_idx, nbr_cur);
      end
      PhAlt: begin
        ctx_o.ctx[0] = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, 4'd15, nbr_cur);
        ctx_o.ctx[1] = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, 4'd14, nbr_cur);
        if (state_i.sb != SbIdxW'(1)) begin
          ctx_o.ctx[2] = csbf_ctx(c_idx, nbr_prev);
        end else begin
          ctx_o.ctx[2] = sig_ctx(log2_size, c_idx, scan_idx, pos_zero, 4'd15, nbr_zero);
        end
      end
      PhSig: begin
        ctx_o.ctx[0] = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, state_i.n, nbr_cur);
        ctx_o.ctx[1] = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, state_i.n - 4'd1, nbr_cur);
      end
      PhGt1: begin
        ctx_o.ctx[0] = gt1_ctx(c_idx, ctx_set, (state_i.k == '0) ? 2'd1 : 2'd3);
        ctx_o.ctx[1] = gt1_ctx(c_idx, ctx_set, 2'd2);
        ctx_o.ctx[2] = gt1_ctx(c_idx, ctx_set, 2'd0);
      end
      PhGt2: begin
        ctx_o.ctx[0] = gt2_ctx(c_idx, ctx_set);
      end
      default: ;
    endcase
    ctx_o.same01 = (ctx_o.ctx[0] == ctx_o.ctx[1]);
    ctx_o.same02 = (ctx_o.ctx[0] == ctx_o.ctx[2]);
  end

  `SLP_ASSERT(gt1_contexts_differ, state_i.ph == PhGt1 |-> !ctx_o.same01 && !ctx_o.same02)

endmodule
