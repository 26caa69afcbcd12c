module slp_axi
  import slp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic [AxiIdW-1:0] axi_awid_o,
    output logic [AddrW-1:0] axi_awaddr_o,
    output logic [7:0] axi_awlen_o,
    output logic [2:0] axi_awsize_o,
    output logic [1:0] axi_awburst_o,
    output logic [3:0] axi_awcache_o,
    output logic [2:0] axi_awprot_o,
    output logic axi_awvalid_o,
    input  logic axi_awready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic axi_wlast_o,
    output logic axi_wvalid_o,
    input  logic axi_wready_i,
    input  logic [AxiIdW-1:0] axi_bid_i,
    input  logic [1:0] axi_bresp_i,
    input  logic axi_bvalid_i,
    output logic axi_bready_o,
    output logic [AxiIdW-1:0] axi_arid_o,
    output logic [AddrW-1:0] axi_araddr_o,
    output logic [7:0] axi_arlen_o,
    output logic [2:0] axi_arsize_o,
    output logic [1:0] axi_arburst_o,
    output logic [3:0] axi_arcache_o,
    output logic [2:0] axi_arprot_o,
    output logic axi_arvalid_o,
    input  logic axi_arready_i,
    input  logic [AxiIdW-1:0] axi_rid_i,
    input  logic [AxiDataW-1:0] axi_rdata_i,
    input  logic [1:0] axi_rresp_i,
    input  logic axi_rlast_i,
    input  logic axi_rvalid_i,
    output logic axi_rready_o,
    input  logic drain_i,
    output logic idle_o,
    input  logic [31:0] bus_timeout_i,
    output logic timeout_o,
    output logic [SlotW-1:0] timeout_slot_o,
    input  logic [RdStreams-1:0] rd_cmd_valid_i,
    output logic [RdStreams-1:0] rd_cmd_ready_o,
    input  slp_stream_cmd_t [RdStreams-1:0] rd_cmd_i,
    input  logic [RdStreams-1:0] rd_cancel_i,
    input  logic [SlotW-1:0] rd_cancel_slot_i,
    output slp_rd_beat_t [RdStreams-1:0] rd_beat_o,
    output logic [RdStreams-1:0] rd_valid_o,
    input  logic [RdStreams-1:0] rd_ready_i,
    input  logic [WrStreams-1:0] wr_cmd_valid_i,
    output logic [WrStreams-1:0] wr_cmd_ready_o,
    input  slp_stream_cmd_t [WrStreams-1:0] wr_cmd_i,
    input  slp_rec_beat_t rec_beat_i,
    input  logic rec_valid_i,
    output logic rec_ready_o,
    input  logic rec_end_i,
    input  slp_byte_beat_t byte_beat_i,
    input  logic byte_valid_i,
    output logic byte_ready_o,
    input  slp_cmpl_t cmpl_i,
    input  logic cmpl_valid_i,
    output logic cmpl_ready_o,
    output logic cmpl_done_o,
    output logic cmpl_err_o,
    output logic [31:0] rec_bytes_o,
    output logic rec_overflow_o,
    output logic [JobRing-1:0] wr_pending_o,
    output slp_bus_err_t bus_err_o
);

`include "slp_assert.svh"

  assign axi_awid_o = '0;
  assign axi_awaddr_o = '0;
  assign axi_awlen_o = '0;
  assign axi_awsize_o = '0;
  assign axi_awburst_o = '0;
  assign axi_awcache_o = '0;
  assign axi_awprot_o = '0;
  assign axi_awvalid_o = '0;
  assign axi_wdata_o = '0;
  assign axi_wstrb_o = '0;
  assign axi_wlast_o = '0;
  assign axi_wvalid_o = '0;
  assign axi_bready_o = '0;
  assign axi_arid_o = '0;
  assign axi_araddr_o = '0;
  assign axi_arlen_o = '0;
  assign axi_arsize_o = '0;
  assign axi_arburst_o = '0;
  assign axi_arcache_o = '0;
  assign axi_arprot_o = '0;
  assign axi_arvalid_o = '0;
  assign axi_rready_o = '0;
  assign idle_o = '0;
  assign timeout_o = '0;
  assign timeout_slot_o = '0;
  assign rd_cmd_ready_o = '0;
  assign rd_beat_o = '0;
  assign rd_valid_o = '0;
  assign wr_cmd_ready_o = '0;
  assign rec_ready_o = '0;
  assign byte_ready_o = '0;
  assign cmpl_ready_o = '0;
  assign cmpl_done_o = '0;
  assign cmpl_err_o = '0;
  assign rec_bytes_o = '0;
  assign rec_overflow_o = '0;
  assign wr_pending_o = '0;
  assign bus_err_o = '0;

endmodule
