module slp_bits_dec
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic job_start_i,
    input  slp_job_cfg_t job_cfg_i,
    input  logic abort_i,
    input  logic drop_i,
    input  slp_rd_beat_t slice_beat_i,
    input  logic slice_valid_i,
    output logic slice_ready_o,
    output logic [WindowW-1:0] win_bits_o,
    output logic [WindowCountW-1:0] win_count_o,
    output logic win_final_o,
    input  logic [TakeW-1:0] win_take_i,
    output logic [2:0] win_bitpos_o,
    input  logic trail_check_i,
    output logic trail_done_o,
    output slp_err_ev_t err_o,
    output logic [31:0] byte_pos_o,
    output logic [31:0] stream_bytes_o,
    output logic starved_o,
    output logic idle_o
);

`include "slp_assert.svh"

  assign slice_ready_o = '0;
  assign win_bits_o = '0;
  assign win_count_o = '0;
  assign win_final_o = '0;
  assign win_bitpos_o = '0;
  assign trail_done_o = '0;
  assign err_o = '0;
  assign byte_pos_o = '0;
  assign stream_bytes_o = '0;
  assign starved_o = '0;
  assign idle_o = '0;

endmodule
