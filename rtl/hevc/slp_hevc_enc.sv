module slp_hevc_enc
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic job_start_i,
    input  slp_job_cfg_t job_cfg_i,
    input  logic abort_i,
    input  slp_resid_t resid_i,
    input  logic resid_valid_i,
    output logic resid_ready_o,
    input  slp_rd_beat_t rin_i,
    input  logic rin_valid_i,
    output logic rin_ready_o,
    output slp_enc_bin_t bin_req_o,
    output logic bin_req_valid_o,
    input  logic bin_req_ready_i,
    output logic done_valid_o,
    output logic done_cbf_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

`include "slp_assert.svh"

  assign resid_ready_o = '0;
  assign rin_ready_o = '0;
  assign bin_req_o = '0;
  assign bin_req_valid_o = '0;
  assign done_valid_o = '0;
  assign done_cbf_o = '0;
  assign done_sb_count_o = '0;
  assign err_o = '0;
  assign idle_o = '0;

endmodule
