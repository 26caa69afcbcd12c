module slp_rdo
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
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
    input logic axi_awready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic axi_wlast_o,
    output logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic [AxiIdW-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    output logic axi_bready_o,
    output logic [AxiIdW-1:0] axi_arid_o,
    output logic [AddrW-1:0] axi_araddr_o,
    output logic [7:0] axi_arlen_o,
    output logic [2:0] axi_arsize_o,
    output logic [1:0] axi_arburst_o,
    output logic [3:0] axi_arcache_o,
    output logic [2:0] axi_arprot_o,
    output logic axi_arvalid_o,
    input logic axi_arready_i,
    input logic [AxiIdW-1:0] axi_rid_i,
    input logic [AxiDataW-1:0] axi_rdata_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    output logic axi_rready_o,
    output logic irq_o,
    input logic req_valid_i,
    output logic req_ready_o,
    input slp_rdo_req_t req_i,
    output logic rsp_valid_o,
    input logic rsp_ready_i,
    output slp_rdo_rsp_t rsp_o
);

  `include "slp_assert.svh"

  logic rst_n;
  logic table_busy;
  logic port_ready;

  // registers and memory unit
  logic tbl_load;
  logic [AddrW-1:0] table_base;
  logic [31:0] bus_timeout;
  logic tbl_done;
  logic tbl_error;
  logic loading;
  logic base_valid;
  logic bus_hang;
  logic busy;
  slp_rdo_err_ev_t mem_err;
  slp_rdo_err_ev_t port_err;
  slp_rdo_err_ev_t pick_err;

  // commands and results
  slp_rdo_cmd_t cmd;
  logic cmd_valid;
  logic cmd_ready;
  logic mem_hold;
  slp_rdo_rsp_t mem_rsp;
  logic mem_rsp_valid;
  logic mem_rsp_ready;
  logic mem_rsp_pending;
  logic rsp_taken;
  logic cand_sent;
  logic dec_sent;

  // table beats and base beats
  logic tbl_start;
  slp_rdo_tbl_beat_t tbl_beat;
  logic tbl_beat_valid;
  logic tbl_end;
  logic tbl_ok;
  logic tables_valid;
  logic tbl_busy;
  slp_rdo_base_beat_t base_wr;
  logic base_wr_valid;
  logic [SetBeatW-1:0] base_rd_index;
  logic [StatesPerBeat-1:0][StateW-1:0] base_rd;

  // groups, marks, rates and the store
  slp_rdo_group_t group;
  logic group_valid;
  logic group_ready;
  slp_rdo_mark_t mark;
  logic mark_valid;
  logic mark_ready;
  slp_rdo_rate_t rate;
  logic rate_valid;
  logic rate_ready;
  slp_rdo_rd_t [1:0] state_rd;
  logic [1:0][StateW-1:0] state_rd_data;
  slp_rdo_wr_t [1:0] state_wr;
  logic claim_ready;
  logic [OverlayW-1:0] claim_overlay;
  logic claim;
  logic [NumOverlays-1:0] claimed;
  slp_rdo_store_cmd_t store_cmd;
  logic store_cmd_valid;
  logic dec_done;
  slp_rdo_bins_t costed_bins;

  // walks
  logic walk_start;
  slp_job_cfg_t walk_cfg;
  logic walk_abort;
  slp_resid_t resid;
  logic avc_resid_valid;
  logic avc_resid_ready;
  logic hevc_resid_valid;
  logic hevc_resid_ready;
  slp_rd_beat_t record;
  logic avc_record_valid;
  logic avc_record_ready;
  logic hevc_record_valid;
  logic hevc_record_ready;
  slp_enc_bin_t avc_bin;
  logic avc_bin_valid;
  logic avc_bin_ready;
  slp_enc_bin_t hevc_bin;
  logic hevc_bin_valid;
  logic hevc_bin_ready;
  logic avc_done_valid;
  logic hevc_done_valid;
  logic hevc_checked;
  slp_unit_t unit;
  slp_avc_pkg::slp_avc_nbr_t unit_nbr;
  logic unit_valid;
  logic unit_ready;
  slp_err_ev_t avc_err;
  slp_err_ev_t hevc_err;

  // idle
  logic port_idle;
  logic cost_idle;
  logic pick_idle;
  logic mem_idle;
  logic avc_idle;
  logic hevc_idle;
  slp_rdo_stall_t stall_cause;

  slp_rst_sync u_rst_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .rst_no (rst_n)
  );

  slp_rdo_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .tbl_load_o    (tbl_load),
      .table_base_o  (table_base),
      .bus_timeout_o (bus_timeout),
      .busy_i        (busy),
      .tables_valid_i(tables_valid),
      .loading_i     (loading),
      .base_valid_i  (base_valid),
      .bus_hang_i    (bus_hang),
      .tbl_done_i    (tbl_done),
      .tbl_error_i   (tbl_error),
      .mem_err_i     (mem_err),
      .port_err_i    (port_err),
      .pick_err_i    (pick_err),
      .decision_i    (dec_sent),
      .candidate_i   (cand_sent),
      .bins_i        (costed_bins)
  );

  slp_rdo_mem u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .tbl_load_i       (tbl_load),
      .table_base_i     (table_base),
      .bus_timeout_i    (bus_timeout),
      .tbl_done_o       (tbl_done),
      .tbl_error_o      (tbl_error),
      .loading_o        (loading),
      .base_valid_o     (base_valid),
      .bus_hang_o       (bus_hang),
      .err_o            (mem_err),
      .idle_o           (mem_idle),
      .cmd_i            (cmd),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .mem_hold_o       (mem_hold),
      .mem_rsp_o        (mem_rsp),
      .mem_rsp_valid_o  (mem_rsp_valid),
      .mem_rsp_ready_i  (mem_rsp_ready),
      .mem_rsp_pending_o(mem_rsp_pending),
      .base_wr_o        (base_wr),
      .base_wr_valid_o  (base_wr_valid),
      .base_rd_index_o  (base_rd_index),
      .base_rd_i        (base_rd),
      .tbl_start_o      (tbl_start),
      .tbl_beat_o       (tbl_beat),
      .tbl_beat_valid_o (tbl_beat_valid),
      .tbl_end_o        (tbl_end),
      .tbl_ok_o         (tbl_ok),
      .tbl_busy_i       (tbl_busy),
      .axi_awid_o       (axi_awid_o),
      .axi_awaddr_o     (axi_awaddr_o),
      .axi_awlen_o      (axi_awlen_o),
      .axi_awsize_o     (axi_awsize_o),
      .axi_awburst_o    (axi_awburst_o),
      .axi_awcache_o    (axi_awcache_o),
      .axi_awprot_o     (axi_awprot_o),
      .axi_awvalid_o    (axi_awvalid_o),
      .axi_awready_i    (axi_awready_i),
      .axi_wdata_o      (axi_wdata_o),
      .axi_wstrb_o      (axi_wstrb_o),
      .axi_wlast_o      (axi_wlast_o),
      .axi_wvalid_o     (axi_wvalid_o),
      .axi_wready_i     (axi_wready_i),
      .axi_bid_i        (axi_bid_i),
      .axi_bresp_i      (axi_bresp_i),
      .axi_bvalid_i     (axi_bvalid_i),
      .axi_bready_o     (axi_bready_o),
      .axi_arid_o       (axi_arid_o),
      .axi_araddr_o     (axi_araddr_o),
      .axi_arlen_o      (axi_arlen_o),
      .axi_arsize_o     (axi_arsize_o),
      .axi_arburst_o    (axi_arburst_o),
      .axi_arcache_o    (axi_arcache_o),
      .axi_arprot_o     (axi_arprot_o),
      .axi_arvalid_o    (axi_arvalid_o),
      .axi_arready_i    (axi_arready_i),
      .axi_rid_i        (axi_rid_i),
      .axi_rdata_i      (axi_rdata_i),
      .axi_rresp_i      (axi_rresp_i),
      .axi_rlast_i      (axi_rlast_i),
      .axi_rvalid_i     (axi_rvalid_i),
      .axi_rready_o     (axi_rready_o)
  );

  slp_rdo_port u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid_i && !table_busy),
      .req_ready_o       (port_ready),
      .req_i             (req_i),
      .tables_valid_i    (tables_valid),
      .base_valid_i      (base_valid),
      .cmd_o             (cmd),
      .cmd_valid_o       (cmd_valid),
      .cmd_ready_i       (cmd_ready),
      .mem_hold_i        (mem_hold),
      .rsp_taken_i       (rsp_taken),
      .claim_ready_i     (claim_ready),
      .claim_overlay_i   (claim_overlay),
      .claim_o           (claim),
      .group_o           (group),
      .group_valid_o     (group_valid),
      .group_ready_i     (group_ready),
      .mark_o            (mark),
      .mark_valid_o      (mark_valid),
      .mark_ready_i      (mark_ready),
      .dec_done_i        (dec_done),
      .walk_start_o      (walk_start),
      .walk_abort_o      (walk_abort),
      .walk_cfg_o        (walk_cfg),
      .resid_o           (resid),
      .rec_o             (record),
      .hevc_resid_valid_o(hevc_resid_valid),
      .hevc_resid_ready_i(hevc_resid_ready),
      .hevc_rec_valid_o  (hevc_record_valid),
      .hevc_rec_ready_i  (hevc_record_ready),
      .hevc_group_i      (hevc_bin),
      .hevc_group_valid_i(hevc_bin_valid),
      .hevc_group_ready_o(hevc_bin_ready),
      .hevc_done_i       (hevc_done_valid),
      .hevc_checked_i    (hevc_checked),
      .hevc_err_i        (hevc_err),
      .avc_resid_valid_o (avc_resid_valid),
      .avc_resid_ready_i (avc_resid_ready),
      .avc_rec_valid_o   (avc_record_valid),
      .avc_rec_ready_i   (avc_record_ready),
      .unit_o            (unit),
      .nbr_o             (unit_nbr),
      .avc_unit_valid_o  (unit_valid),
      .avc_unit_ready_i  (unit_ready),
      .avc_group_i       (avc_bin),
      .avc_group_valid_i (avc_bin_valid),
      .avc_group_ready_o (avc_bin_ready),
      .avc_done_i        (avc_done_valid),
      .avc_err_i         (avc_err),
      .err_o             (port_err),
      .stall_o           (stall_cause),
      .idle_o            (port_idle)
  );

  slp_rdo_cost u_cost (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tbl_start_i     (tbl_start),
      .tbl_beat_i      (tbl_beat),
      .tbl_beat_valid_i(tbl_beat_valid),
      .tbl_end_i       (tbl_end),
      .tbl_ok_i        (tbl_ok),
      .tables_valid_o  (tables_valid),
      .tbl_busy_o      (tbl_busy),
      .group_i         (group),
      .group_valid_i   (group_valid),
      .group_ready_o   (group_ready),
      .rd_o            (state_rd),
      .rd_state_i      (state_rd_data),
      .wr_o            (state_wr),
      .rate_o          (rate),
      .rate_valid_o    (rate_valid),
      .rate_ready_i    (rate_ready),
      .bins_o          (costed_bins),
      .idle_o          (cost_idle)
  );

  slp_rdo_store u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rd_i             (state_rd),
      .rd_state_o       (state_rd_data),
      .wr_i             (state_wr),
      .claim_ready_o    (claim_ready),
      .claim_overlay_o  (claim_overlay),
      .claim_i          (claim),
      .claimed_o        (claimed),
      .store_cmd_i      (store_cmd),
      .store_cmd_valid_i(store_cmd_valid),
      .base_wr_i        (base_wr),
      .base_wr_valid_i  (base_wr_valid),
      .base_rd_index_i  (base_rd_index),
      .base_rd_o        (base_rd)
  );

  slp_rdo_pick u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .mark_i           (mark),
      .mark_valid_i     (mark_valid),
      .mark_ready_o     (mark_ready),
      .rate_i           (rate),
      .rate_valid_i     (rate_valid),
      .rate_ready_o     (rate_ready),
      .store_cmd_o      (store_cmd),
      .store_cmd_valid_o(store_cmd_valid),
      .dec_done_o       (dec_done),
      .mem_rsp_i        (mem_rsp),
      .mem_rsp_valid_i  (mem_rsp_valid),
      .mem_rsp_ready_o  (mem_rsp_ready),
      .mem_rsp_pending_i(mem_rsp_pending),
      .rsp_o            (rsp_o),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_ready_i      (rsp_ready_i),
      .err_o            (pick_err),
      .cand_sent_o      (cand_sent),
      .dec_sent_o       (dec_sent),
      .idle_o           (pick_idle)
  );

  slp_hevc_enc #(
      .DrainOnHalt(1'b1),
      .BlockGroups(1'b1)
  ) u_hevc (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .job_start_i    (walk_start),
      .job_cfg_i      (walk_cfg),
      .abort_i        (walk_abort),
      .resid_i        (resid),
      .resid_valid_i  (hevc_resid_valid),
      .resid_ready_o  (hevc_resid_ready),
      .rin_i          (record),
      .rin_valid_i    (hevc_record_valid),
      .rin_ready_o    (hevc_record_ready),
      .bin_req_o      (hevc_bin),
      .bin_req_valid_o(hevc_bin_valid),
      .bin_req_ready_i(hevc_bin_ready),
      .done_valid_o   (hevc_done_valid),
      .done_cbf_o     (),
      .done_sb_count_o(),
      .err_o          (hevc_err),
      .checked_o      (hevc_checked),
      .idle_o         (hevc_idle)
  );

  // no line buffer: the unit item carries the neighbor flags
  slp_avc_enc #(
      .NbrFromUnit(1'b1)
  ) u_avc (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .job_start_i    (walk_start),
      .job_cfg_i      (walk_cfg),
      .abort_i        (walk_abort),
      .resid_i        (resid),
      .resid_valid_i  (avc_resid_valid),
      .resid_ready_o  (avc_resid_ready),
      .rin_i          (record),
      .rin_valid_i    (avc_record_valid),
      .rin_ready_o    (avc_record_ready),
      .bin_req_o      (avc_bin),
      .bin_req_valid_o(avc_bin_valid),
      .bin_req_ready_i(avc_bin_ready),
      .done_valid_o   (avc_done_valid),
      .done_cbf_o     (),
      .done_sb_count_o(),
      .unit_i         (unit),
      .unit_valid_i   (unit_valid),
      .unit_ready_o   (unit_ready),
      .nbr_i          (unit_nbr),
      .nbr_req_o      (),
      .nbr_ready_i    (1'b0),
      .nbr_rsp_valid_i(1'b0),
      .nbr_rsp_i      ('0),
      .err_o          (avc_err),
      .idle_o         (avc_idle)
  );

  // no request is taken while a table load runs or its rows are built
  assign table_busy = loading || tbl_busy;
  assign req_ready_o = port_ready && !table_busy;

  assign rsp_taken = rsp_valid_o && rsp_ready_i;
  assign busy = !(port_idle && cost_idle && pick_idle && mem_idle && avc_idle && hevc_idle);

  `SLP_ASSERT_HANDSHAKE(req_hs, req_valid_i, req_ready_o, req_i)
  `SLP_ASSERT_HANDSHAKE(rsp_hs, rsp_valid_o, rsp_ready_i, rsp_o)
  `SLP_ASSERT(no_claim_twice, claim |-> !claimed[claim_overlay])
  `SLP_ASSERT(store_cmd_on_claimed, store_cmd_valid |-> (store_cmd.clear & ~claimed) == '0)
  `SLP_ASSERT(merge_cost_idle, store_cmd_valid && store_cmd.merge |-> cost_idle)
  `SLP_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)
  `SLP_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `SLP_ASSERT_KNOWN(irq_known, irq_o)

endmodule
