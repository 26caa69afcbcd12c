module slp_avc_dec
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
    input  slp_unit_t unit_i,
    input  logic unit_valid_i,
    output logic unit_ready_o,
    output slp_nbr_req_t nbr_req_o,
    input  logic nbr_ready_i,
    input  logic nbr_rsp_valid_i,
    input  logic [NbrFlagsW-1:0] nbr_rsp_i,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    input  logic bin_req_ready_i,
    input  slp_bin_res_t bin_res_i,
    input  logic bin_res_valid_i,
    output logic done_valid_o,
    output logic done_cbf_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output slp_rec_beat_t rec_o,
    output logic rec_valid_o,
    input  logic rec_ready_i,
    output slp_err_ev_t err_o,
    output logic idle_o
);

`include "slp_assert.svh"

  assign resid_ready_o = '0;
  assign unit_ready_o = '0;
  assign nbr_req_o = '0;
  assign bin_req_o = '0;
  assign bin_req_valid_o = '0;
  assign done_valid_o = '0;
  assign done_cbf_o = '0;
  assign done_sb_count_o = '0;
  assign rec_o = '0;
  assign rec_valid_o = '0;
  assign err_o = '0;
  assign idle_o = '0;

endmodule
