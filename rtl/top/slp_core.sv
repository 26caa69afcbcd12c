module slp_core
  import slp_pkg::*;
#(
    parameter bit Encoder = 1'b0
) (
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
    output logic eng_rst_no,
    output logic drain_o,
    output logic abort_o,
    output logic flush_o,
    output logic head_valid_o,
    output logic [JobTagW-1:0] head_tag_o,
    input logic begin_i,
    output logic job_start_o,
    output slp_job_cfg_t job_cfg_o,
    output logic job_active_o,
    input logic job_end_i,
    input slp_unit_idle_t unit_idle_i,
    output logic eng_idle_o,
    output logic tbl_load_o,
    output slp_rd_beat_t tbl_beat_o,
    output logic tbl_valid_o,
    input logic tbl_ready_i,
    input logic tables_valid_i,
    input logic tbl_busy_i,
    input slp_ctx_rd_t [3:0] ctx_rd_i,
    output logic [3:0][StateW-1:0] ctx_state_o,
    input slp_ctx_wr_t [1:0] ctx_wr_i,
    input logic snap_valid_i,
    input slp_snap_e snap_kind_i,
    output logic snap_ready_o,
    output logic snap_busy_o,
    output slp_rd_beat_t in_beat_o,
    output logic in_valid_o,
    input logic in_ready_i,
    input slp_rec_beat_t rec_beat_i,
    input logic rec_valid_i,
    output logic rec_ready_o,
    output logic rec_hdr_done_o,
    output logic rec_hdr_fits_o,
    input slp_byte_beat_t sout_beat_i,
    input logic sout_valid_i,
    output logic sout_ready_o,
    input logic overflow_i,
    input slp_err_ev_t [ErrSrcN-1:ErrSrcBits] unit_err_i,
    input logic [ErrSrcN-1:ErrSrcBits] unit_err_take_i,
    input logic [31:0] byte_pos_i,
    input slp_job_stats_t stats_i,
    input logic syn_wait_i,
    input logic syn_block_i,
    input logic bits_starved_i,
    input slp_nbr_req_t nbr_req_i,
    output logic nbr_ready_o,
    output logic nbr_rsp_valid_o,
    output logic [NbrFlagsW-1:0] nbr_rsp_o,
    output logic wait_mem_o
);

  `include "slp_assert.svh"

  logic pin_rst_n;
  logic eng_rst_req;
  logic eng_rst_n;
  logic drain;
  logic abort;
  logic eng_idle;
  logic nbr_idle;

  slp_err_ev_t [ErrSrcN-1:0] err_ev;
  logic err_valid;
  slp_err_e err_code;
  logic [31:0] err_pos;
  logic [31:0] wdog_base;
  logic [31:0] wdog_per_byte;
  logic [31:0] wdog_per_block;

  logic init_start;
  slp_rd_beat_t init_beat;
  logic init_valid;
  logic init_ready;
  slp_idle_e idle_state;
  logic snap_ready;
  logic snap_busy;
  logic snap_room;
  slp_snap_beat_t snap_beat;
  logic snap_beat_valid;
  logic snap_beat_ready;

  // resets
  slp_rst_sync u_pin_rst (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .rst_no (pin_rst_n)
  );

  // the soft reset clears the engine synchronizer on the clock, so no gate sits on the
  // asynchronous reset path
  slp_rst_sync u_eng_rst (
      .clk_i  (clk_i),
      .rst_ni (pin_rst_n),
      .clear_i(eng_rst_req),
      .rst_no (eng_rst_n)
  );

  assign eng_rst_no = eng_rst_n;

  slp_job #(
      .Encoder(Encoder)
  ) u_job (
      .clk_i            (clk_i),
      .rst_ni           (pin_rst_n),
      .eng_rst_ni       (eng_rst_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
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
      .axi_rready_o     (axi_rready_o),
      .irq_o            (irq_o),
      .eng_rst_req_o    (eng_rst_req),
      .drain_o          (drain),
      .port_idle_i      (unit_idle_i.port),
      .head_valid_o     (head_valid_o),
      .head_tag_o       (head_tag_o),
      .begin_i          (begin_i),
      .job_start_o      (job_start_o),
      .job_cfg_o        (job_cfg_o),
      .job_active_o     (job_active_o),
      .job_end_i        (job_end_i),
      .eng_idle_i       (eng_idle),
      .tbl_load_o       (tbl_load_o),
      .tbl_beat_o       (tbl_beat_o),
      .tbl_valid_o      (tbl_valid_o),
      .tbl_ready_i      (tbl_ready_i),
      .tables_valid_i   (tables_valid_i),
      .tbl_busy_i       (tbl_busy_i),
      .init_start_o     (init_start),
      .init_beat_o      (init_beat),
      .init_valid_o     (init_valid),
      .init_ready_i     (init_ready),
      .idle_state_i     (idle_state),
      .snap_take_i      (snap_valid_i && snap_ready),
      .snap_kind_i      (snap_kind_i),
      .snap_beat_i      (snap_beat),
      .snap_beat_valid_i(snap_beat_valid),
      .snap_beat_ready_o(snap_beat_ready),
      .snap_room_o      (snap_room),
      .in_beat_o        (in_beat_o),
      .in_valid_o       (in_valid_o),
      .in_ready_i       (in_ready_i),
      .rec_beat_i       (rec_beat_i),
      .rec_valid_i      (rec_valid_i),
      .rec_ready_o      (rec_ready_o),
      .rec_hdr_done_o   (rec_hdr_done_o),
      .rec_hdr_fits_o   (rec_hdr_fits_o),
      .sout_beat_i      (sout_beat_i),
      .sout_valid_i     (sout_valid_i),
      .sout_ready_o     (sout_ready_o),
      .overflow_i       (overflow_i),
      .err_o            (err_ev[ErrSrcJob]),
      .err_valid_i      (err_valid),
      .err_code_i       (err_code),
      .err_pos_i        (err_pos),
      .stats_i          (stats_i),
      .wdog_base_o      (wdog_base),
      .wdog_per_byte_o  (wdog_per_byte),
      .wdog_per_block_o (wdog_per_block),
      .wait_mem_o       (wait_mem_o)
  );

  assign err_ev[ErrSrcN-1:ErrSrcBits] = unit_err_i;

  slp_err u_err (
      .clk_i           (clk_i),
      .rst_ni          (eng_rst_n),
      .job_start_i     (job_start_o),
      .job_active_i    (job_active_o),
      .job_end_i       (job_end_i),
      .ev_i            (err_ev),
      .ev_take_i       ({unit_err_take_i, 1'b0}),
      .byte_pos_i      (byte_pos_i),
      .wdog_base_i     (wdog_base),
      .wdog_per_byte_i (wdog_per_byte),
      .wdog_per_block_i(wdog_per_block),
      .slice_len_i     (job_cfg_o.slice_len),
      .block_i         (syn_block_i),
      .wait_i          (wait_mem_o || syn_wait_i || bits_starved_i),
      .abort_o         (abort),
      .err_valid_o     (err_valid),
      .err_code_o      (err_code),
      .err_pos_o       (err_pos)
  );

  slp_ctx u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (eng_rst_n),
      .swap_i           (job_start_o),
      .rd_i             (ctx_rd_i),
      .rd_state_o       (ctx_state_o),
      .wr_i             (ctx_wr_i),
      .init_start_i     (init_start),
      .init_beat_i      (init_beat),
      .init_valid_i     (init_valid),
      .init_ready_o     (init_ready),
      .idle_state_o     (idle_state),
      .snap_valid_i     (snap_valid_i),
      .snap_ready_o     (snap_ready),
      .snap_busy_o      (snap_busy),
      .snap_room_i      (snap_room),
      .snap_beat_o      (snap_beat),
      .snap_beat_valid_o(snap_beat_valid),
      .snap_beat_ready_i(snap_beat_ready)
  );

  assign snap_ready_o = snap_ready;
  assign snap_busy_o  = snap_busy;

  slp_nbr u_nbr (
      .clk_i      (clk_i),
      .rst_ni     (eng_rst_n),
      .job_start_i(job_start_o),
      .job_end_i  (job_end_i),
      .req_i      (nbr_req_i),
      .req_ready_o(nbr_ready_o),
      .rsp_valid_o(nbr_rsp_valid_o),
      .rsp_o      (nbr_rsp_o),
      .idle_o     (nbr_idle)
  );

  // the soft reset's drain withdraws stream beats and kills the running job, so the
  // engine units flush as on an abort before the reset reaches them
  assign drain_o = drain;
  assign abort_o = abort;
  assign flush_o = abort || drain;

  // a copy reads the active bank, so the next job can't swap it in before the copy ends
  assign eng_idle = unit_idle_i.bits && unit_idle_i.arith && unit_idle_i.avc && unit_idle_i.hevc &&
      nbr_idle && !snap_busy;
  assign eng_idle_o = eng_idle;

  `SLP_ASSERT_KNOWN(irq_known, irq_o)

  // the next job's initial states load while the current job runs
  `SLP_COVER(init_during_job, job_active_o && init_start)
  `SLP_COVER(init_beat_during_job, job_active_o && init_valid && init_ready)

endmodule
