module slp_ctx
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic swap_i,
    input  slp_ctx_rd_t [3:0] rd_i,
    output logic [3:0][StateW-1:0] rd_state_o,
    input  slp_ctx_wr_t [1:0] wr_i,
    input  logic init_start_i,
    input  slp_rd_beat_t init_beat_i,
    input  logic init_valid_i,
    output logic init_ready_o,
    input  logic snapshot_i,
    input  logic idle_reserve_i,
    input  logic invalidate_i,
    output slp_idle_e idle_state_o
);

`include "slp_assert.svh"

  assign rd_state_o = '0;
  assign init_ready_o = '0;
  assign idle_state_o = IdleEmpty;

endmodule
