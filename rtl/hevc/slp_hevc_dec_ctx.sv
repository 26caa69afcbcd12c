module slp_hevc_dec_ctx
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // contexts need the phase, position and geometry of a state, not its level parse
    input slp_hevc_walk_t state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic start_i,
    input slp_hevc_ctx_t start_ctx_i,
    input slp_hevc_blk_ctx_t block_i,
    input slp_hevc_sb_ctx_t table_i,
    input logic table_ok_i,
    input slp_hevc_sb_ctx_t prev_table_i,
    input logic prev_table_ok_i,
    output slp_hevc_ctx_t ctx_o,
    output logic ready_o
);

  `include "slp_assert.svh"

  // a block start takes the contexts registered with its residual request
  assign ctx_o = start_i ? start_ctx_i : state_contexts(state_i, table_i, prev_table_i, block_i);

  // a phase that reads a sub-block table waits while that table is not yet formed
  always_comb begin
    case (state_i.phase)
      PhCsbf, PhSig: ready_o = table_ok_i;
      PhAlt: ready_o = table_ok_i && prev_table_ok_i;
      default: ready_o = 1'b1;
    endcase
  end

  `SLP_ASSERT(gt1_contexts_differ, state_i.phase == PhGt1 |-> !ctx_o.same01 && !ctx_o.same02)

endmodule
