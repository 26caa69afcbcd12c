module slp_nbr
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic job_start_i,
    input  logic job_end_i,
    input  slp_nbr_req_t req_i,
    output logic req_ready_o,
    output logic rsp_valid_o,
    output logic [NbrFlagsW-1:0] rsp_o,
    output logic idle_o
);

`include "slp_assert.svh"

  assign req_ready_o = '0;
  assign rsp_valid_o = '0;
  assign rsp_o = '0;
  assign idle_o = '0;

endmodule
