module slp_err
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic job_start_i,
    input  logic job_active_i,
    input  logic job_end_i,
    input  slp_err_ev_t [ErrSrcN-1:0] ev_i,
    input  logic [31:0] byte_pos_i,
    input  logic [31:0] wdog_base_i,
    input  logic [31:0] wdog_per_byte_i,
    input  logic [31:0] wdog_per_block_i,
    input  logic [LenW-1:0] slice_len_i,
    input  logic [15:0] blocks_i,
    input  logic wait_i,
    output logic abort_o,
    output logic err_valid_o,
    output slp_err_e err_code_o,
    output logic [31:0] err_pos_o
);

`include "slp_assert.svh"

  assign abort_o = '0;
  assign err_valid_o = '0;
  assign err_code_o = ErrNone;
  assign err_pos_o = '0;

endmodule
