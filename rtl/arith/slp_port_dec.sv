module slp_port_dec
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic syn_req_valid_i,
    output logic syn_req_ready_o,
    input  slp_syn_req_t syn_req_i,
    output logic syn_rsp_valid_o,
    input  logic syn_rsp_ready_i,
    output slp_syn_rsp_t syn_rsp_o,
    input  logic drain_i,
    output logic idle_o,
    input  logic head_valid_i,
    input  logic [JobTagW-1:0] head_tag_i,
    output logic begin_o,
    input  logic job_start_i,
    input  slp_job_cfg_t job_cfg_i,
    input  logic abort_i,
    output logic job_end_o,
    output slp_err_ev_t err_o,
    output logic [15:0] blocks_o,
    output logic wait_o,
    output slp_unit_t unit_o,
    output logic unit_valid_o,
    input  logic unit_ready_i,
    output logic snapshot_o,
    output slp_resid_t resid_o,
    output logic avc_resid_valid_o,
    input  logic avc_resid_ready_i,
    output logic hevc_resid_valid_o,
    input  logic hevc_resid_ready_i,
    input  logic avc_done_valid_i,
    input  logic avc_done_cbf_i,
    input  logic [SbCountW-1:0] avc_done_sb_count_i,
    input  logic hevc_done_valid_i,
    input  logic hevc_done_cbf_i,
    input  logic [SbCountW-1:0] hevc_done_sb_count_i,
    output logic trail_check_o,
    input  logic trail_done_i,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    input  logic bin_req_ready_i,
    input  slp_bin_res_t bin_res_i,
    input  logic bin_res_valid_i,
    input  slp_bin_req_t avc_bin_req_i,
    input  logic avc_bin_req_valid_i,
    output logic avc_bin_req_ready_o,
    input  slp_bin_req_t hevc_bin_req_i,
    input  logic hevc_bin_req_valid_i,
    output logic hevc_bin_req_ready_o,
    input  logic eng_idle_i
);

`include "slp_assert.svh"

  assign syn_req_ready_o = '0;
  assign syn_rsp_valid_o = '0;
  assign syn_rsp_o = '0;
  assign idle_o = '0;
  assign begin_o = '0;
  assign job_end_o = '0;
  assign err_o = '0;
  assign blocks_o = '0;
  assign wait_o = '0;
  assign unit_o = '0;
  assign unit_valid_o = '0;
  assign snapshot_o = '0;
  assign resid_o = '0;
  assign avc_resid_valid_o = '0;
  assign hevc_resid_valid_o = '0;
  assign trail_check_o = '0;
  assign bin_req_o = '0;
  assign bin_req_valid_o = '0;
  assign avc_bin_req_ready_o = '0;
  assign hevc_bin_req_ready_o = '0;

endmodule
