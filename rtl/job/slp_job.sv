module slp_job
  import slp_pkg::*;
#(
    parameter bit Encoder = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic eng_rst_ni,
    input  logic psel_i,
    input  logic penable_i,
    input  logic pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [3:0] pstrb_i,
    input  logic [2:0] pprot_i,
    output logic pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pslverr_o,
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
    output logic irq_o,
    output logic eng_rst_req_o,
    output logic drain_o,
    input  logic port_idle_i,
    output logic head_valid_o,
    output logic [JobTagW-1:0] head_tag_o,
    input  logic begin_i,
    output logic job_start_o,
    output slp_job_cfg_t job_cfg_o,
    output logic job_active_o,
    input  logic job_end_i,
    input  logic eng_idle_i,
    output logic tbl_load_o,
    output slp_rd_beat_t tbl_beat_o,
    output logic tbl_valid_o,
    input  logic tbl_ready_i,
    input  logic tables_valid_i,
    input  logic tbl_busy_i,
    output logic init_start_o,
    output slp_rd_beat_t init_beat_o,
    output logic init_valid_o,
    input  logic init_ready_i,
    input  slp_idle_e idle_state_i,
    output logic idle_reserve_o,
    output slp_rd_beat_t slice_beat_o,
    output logic slice_valid_o,
    input  logic slice_ready_i,
    output logic slice_drop_o,
    input  slp_rec_beat_t rec_beat_i,
    input  logic rec_valid_i,
    output logic rec_ready_o,
    output slp_rd_beat_t rin_beat_o,
    output logic rin_valid_o,
    input  logic rin_ready_i,
    output logic rin_drop_o,
    input  slp_byte_beat_t sout_beat_i,
    input  logic sout_valid_i,
    output logic sout_ready_o,
    input  logic overflow_i,
    output slp_err_ev_t err_o,
    input  logic err_valid_i,
    input  slp_err_e err_code_i,
    input  logic [31:0] err_pos_i,
    input  slp_job_stats_t stats_i,
    output logic [31:0] wdog_base_o,
    output logic [31:0] wdog_per_byte_o,
    output logic [31:0] wdog_per_block_o,
    output logic wait_mem_o
);

`include "slp_assert.svh"

  assign pready_o = '0;
  assign prdata_o = '0;
  assign pslverr_o = '0;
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
  assign irq_o = '0;
  assign eng_rst_req_o = '0;
  assign drain_o = '0;
  assign head_valid_o = '0;
  assign head_tag_o = '0;
  assign job_start_o = '0;
  assign job_cfg_o = '0;
  assign job_active_o = '0;
  assign tbl_load_o = '0;
  assign tbl_beat_o = '0;
  assign tbl_valid_o = '0;
  assign init_start_o = '0;
  assign init_beat_o = '0;
  assign init_valid_o = '0;
  assign idle_reserve_o = '0;
  assign slice_beat_o = '0;
  assign slice_valid_o = '0;
  assign slice_drop_o = '0;
  assign rec_ready_o = '0;
  assign rin_beat_o = '0;
  assign rin_valid_o = '0;
  assign rin_drop_o = '0;
  assign sout_ready_o = '0;
  assign err_o = '0;
  assign wdog_base_o = '0;
  assign wdog_per_byte_o = '0;
  assign wdog_per_block_o = '0;
  assign wait_mem_o = '0;

endmodule
