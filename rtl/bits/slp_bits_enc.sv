module slp_bits_enc
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic job_start_i,
    input  slp_job_cfg_t job_cfg_i,
    input  logic abort_i,
    input  slp_pack_t pack_i,
    input  logic pack_valid_i,
    output logic pack_ready_o,
    output slp_byte_beat_t sout_o,
    output logic sout_valid_o,
    input  logic sout_ready_i,
    output logic overflow_o,
    output logic done_o,
    output logic [31:0] stream_bytes_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

`include "slp_assert.svh"

  assign pack_ready_o = '0;
  assign sout_o = '0;
  assign sout_valid_o = '0;
  assign overflow_o = '0;
  assign done_o = '0;
  assign stream_bytes_o = '0;
  assign err_o = '0;
  assign idle_o = '0;

endmodule
