module slp_arith_dec
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic job_start_i,
    input  logic abort_i,
    input  logic tbl_load_i,
    input  slp_rd_beat_t tbl_beat_i,
    input  logic tbl_valid_i,
    output logic tbl_ready_o,
    output logic tables_valid_o,
    output logic tbl_busy_o,
    input  slp_bin_req_t req_i,
    input  logic req_valid_i,
    output logic req_ready_o,
    output slp_bin_res_t res_o,
    output logic res_valid_o,
    output slp_ctx_rd_t [3:0] ctx_rd_o,
    input  logic [3:0][StateW-1:0] ctx_state_i,
    output slp_ctx_wr_t [1:0] ctx_wr_o,
    input  logic [WindowW-1:0] win_bits_i,
    input  logic [WindowCountW-1:0] win_count_i,
    input  logic win_final_i,
    output logic [TakeW-1:0] win_take_o,
    input  logic [2:0] win_bitpos_i,
    output logic stall_window_o,
    output logic stall_forward_o,
    output slp_err_ev_t err_o,
    output logic [31:0] regular_bins_o,
    output logic [31:0] bypass_bins_o,
    output logic [15:0] term_bins_o,
    output logic idle_o
);

`include "slp_assert.svh"

  assign tbl_ready_o = '0;
  assign tables_valid_o = '0;
  assign tbl_busy_o = '0;
  assign req_ready_o = '0;
  assign res_o = '0;
  assign res_valid_o = '0;
  assign ctx_rd_o = '0;
  assign ctx_wr_o = '0;
  assign win_take_o = '0;
  assign stall_window_o = '0;
  assign stall_forward_o = '0;
  assign err_o = '0;
  assign regular_bins_o = '0;
  assign bypass_bins_o = '0;
  assign term_bins_o = '0;
  assign idle_o = '0;

endmodule
