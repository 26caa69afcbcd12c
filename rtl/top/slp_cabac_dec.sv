module slp_cabac_dec
  import slp_pkg::*;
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
    input logic syn_req_valid_i,
    output logic syn_req_ready_o,
    input slp_syn_req_t syn_req_i,
    output logic syn_rsp_valid_o,
    input logic syn_rsp_ready_i,
    output slp_syn_rsp_t syn_rsp_o
);

  `include "slp_assert.svh"

  // job control
  logic eng_rst_n;
  logic drain;
  logic abort;
  logic flush;
  logic head_valid;
  logic [JobTagW-1:0] head_tag;
  logic begin_job;
  logic job_start;
  slp_job_cfg_t job_cfg;
  logic job_active;
  logic job_end;
  logic eng_idle;
  logic wait_mem;
  logic wait_syn;
  logic block_syn;
  slp_stall_t stall_cause;

  // unit reports
  slp_unit_idle_t unit_idle;
  slp_err_ev_t [ErrSrcN-1:ErrSrcBits] err_ev;
  logic [ErrSrcN-1:ErrSrcBits] err_take;
  logic hevc_err_take;
  slp_job_stats_t stats;
  logic [31:0] byte_pos;

  // tables, contexts and snapshots
  logic tbl_load;
  slp_rd_beat_t tbl_beat;
  logic tbl_valid;
  logic tbl_ready;
  logic tables_valid;
  logic tbl_busy;
  slp_ctx_rd_t [3:0] ctx_rd;
  logic [3:0][StateW-1:0] ctx_state;
  slp_ctx_wr_t [1:0] ctx_wr;
  logic snap_valid;
  slp_snap_e snap_kind;
  logic snap_ready;
  logic snap_busy;

  // slice and record streams
  slp_rd_beat_t in_beat;
  logic in_valid;
  logic in_ready;
  slp_rec_beat_t rec_beat;
  logic rec_valid;
  logic rec_ready;
  logic rec_hdr_done;
  logic rec_hdr_fits;
  slp_rec_beat_t avc_rec;
  logic avc_rec_valid;
  logic avc_rec_ready;
  slp_rec_beat_t hevc_rec;
  logic hevc_rec_valid;
  logic hevc_rec_ready;

  // bit window
  logic [WindowW-1:0] win_bits;
  logic [WindowCountW-1:0] win_count;
  logic win_final;
  logic [TakeW-1:0] win_take;
  logic [2:0] win_bitpos;
  logic trail_check;
  logic trail_done;
  logic bits_starved;

  // residual blocks
  slp_resid_t resid;
  logic avc_resid_valid;
  logic avc_resid_ready;
  logic hevc_resid_valid;
  logic hevc_resid_ready;
  logic avc_done_valid;
  logic avc_done_cbf;
  logic [SbCountW-1:0] avc_done_sb_count;
  logic hevc_done_valid;
  logic hevc_done_cbf;
  logic [SbCountW-1:0] hevc_done_sb_count;
  slp_unit_t unit;
  logic unit_valid;
  logic unit_ready;

  // bins
  slp_bin_req_t bin_req;
  logic bin_req_valid;
  logic bin_req_ready;
  slp_bin_res_t bin_res;
  logic bin_res_valid;
  slp_bin_req_t avc_bin_req;
  logic avc_bin_req_valid;
  logic avc_bin_req_ready;
  slp_bin_req_t hevc_bin_req;
  logic hevc_bin_req_valid;
  logic hevc_bin_req_ready;
  logic stall_window;
  logic stall_init;
  logic init_wait;
  logic init_fail;

  // line buffer
  slp_nbr_req_t nbr_req;
  logic nbr_ready;
  logic nbr_rsp_valid;
  logic [NbrFlagsW-1:0] nbr_rsp;

  slp_core #(
      .Encoder(1'b0)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .axi_awid_o     (axi_awid_o),
      .axi_awaddr_o   (axi_awaddr_o),
      .axi_awlen_o    (axi_awlen_o),
      .axi_awsize_o   (axi_awsize_o),
      .axi_awburst_o  (axi_awburst_o),
      .axi_awcache_o  (axi_awcache_o),
      .axi_awprot_o   (axi_awprot_o),
      .axi_awvalid_o  (axi_awvalid_o),
      .axi_awready_i  (axi_awready_i),
      .axi_wdata_o    (axi_wdata_o),
      .axi_wstrb_o    (axi_wstrb_o),
      .axi_wlast_o    (axi_wlast_o),
      .axi_wvalid_o   (axi_wvalid_o),
      .axi_wready_i   (axi_wready_i),
      .axi_bid_i      (axi_bid_i),
      .axi_bresp_i    (axi_bresp_i),
      .axi_bvalid_i   (axi_bvalid_i),
      .axi_bready_o   (axi_bready_o),
      .axi_arid_o     (axi_arid_o),
      .axi_araddr_o   (axi_araddr_o),
      .axi_arlen_o    (axi_arlen_o),
      .axi_arsize_o   (axi_arsize_o),
      .axi_arburst_o  (axi_arburst_o),
      .axi_arcache_o  (axi_arcache_o),
      .axi_arprot_o   (axi_arprot_o),
      .axi_arvalid_o  (axi_arvalid_o),
      .axi_arready_i  (axi_arready_i),
      .axi_rid_i      (axi_rid_i),
      .axi_rdata_i    (axi_rdata_i),
      .axi_rresp_i    (axi_rresp_i),
      .axi_rlast_i    (axi_rlast_i),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (axi_rready_o),
      .irq_o          (irq_o),
      .eng_rst_no     (eng_rst_n),
      .drain_o        (drain),
      .abort_o        (abort),
      .flush_o        (flush),
      .head_valid_o   (head_valid),
      .head_tag_o     (head_tag),
      .begin_i        (begin_job),
      .job_start_o    (job_start),
      .job_cfg_o      (job_cfg),
      .job_active_o   (job_active),
      .job_end_i      (job_end),
      .unit_idle_i    (unit_idle),
      .eng_idle_o     (eng_idle),
      .tbl_load_o     (tbl_load),
      .tbl_beat_o     (tbl_beat),
      .tbl_valid_o    (tbl_valid),
      .tbl_ready_i    (tbl_ready),
      .tables_valid_i (tables_valid),
      .tbl_busy_i     (tbl_busy),
      .ctx_rd_i       (ctx_rd),
      .ctx_state_o    (ctx_state),
      .ctx_wr_i       (ctx_wr),
      .snap_valid_i   (snap_valid),
      .snap_kind_i    (snap_kind),
      .snap_ready_o   (snap_ready),
      .snap_busy_o    (snap_busy),
      .in_beat_o      (in_beat),
      .in_valid_o     (in_valid),
      .in_ready_i     (in_ready),
      .rec_beat_i     (rec_beat),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_hdr_done_o (rec_hdr_done),
      .rec_hdr_fits_o (rec_hdr_fits),
      .sout_beat_i    ('0),
      .sout_valid_i   (1'b0),
      .sout_ready_o   (),
      .overflow_i     (1'b0),
      .unit_err_i     (err_ev),
      .unit_err_take_i(err_take),
      .byte_pos_i     (byte_pos),
      .stats_i        (stats),
      .syn_wait_i     (wait_syn),
      .syn_block_i    (block_syn),
      .bits_starved_i (bits_starved),
      .nbr_req_i      (nbr_req),
      .nbr_ready_o    (nbr_ready),
      .nbr_rsp_valid_o(nbr_rsp_valid),
      .nbr_rsp_o      (nbr_rsp),
      .wait_mem_o     (wait_mem)
  );

  slp_port_dec u_port (
      .clk_i               (clk_i),
      .rst_ni              (eng_rst_n),
      .syn_req_valid_i     (syn_req_valid_i),
      .syn_req_ready_o     (syn_req_ready_o),
      .syn_req_i           (syn_req_i),
      .syn_rsp_valid_o     (syn_rsp_valid_o),
      .syn_rsp_ready_i     (syn_rsp_ready_i),
      .syn_rsp_o           (syn_rsp_o),
      .drain_i             (drain),
      .idle_o              (unit_idle.port),
      .head_valid_i        (head_valid),
      .head_tag_i          (head_tag),
      .begin_o             (begin_job),
      .job_start_i         (job_start),
      .job_active_i        (job_active),
      .job_cfg_i           (job_cfg),
      .abort_i             (abort),
      .job_end_o           (job_end),
      .err_o               (err_ev[ErrSrcPort]),
      .blocks_o            (stats.blocks),
      .block_o             (block_syn),
      .wait_o              (wait_syn),
      .unit_o              (unit),
      .unit_valid_o        (unit_valid),
      .unit_ready_i        (unit_ready),
      .snap_valid_o        (snap_valid),
      .snap_kind_o         (snap_kind),
      .snap_ready_i        (snap_ready),
      .snap_busy_i         (snap_busy),
      .resid_o             (resid),
      .avc_resid_valid_o   (avc_resid_valid),
      .avc_resid_ready_i   (avc_resid_ready),
      .hevc_resid_valid_o  (hevc_resid_valid),
      .hevc_resid_ready_i  (hevc_resid_ready),
      .avc_done_valid_i    (avc_done_valid),
      .avc_done_cbf_i      (avc_done_cbf),
      .avc_done_sb_count_i (avc_done_sb_count),
      .hevc_done_valid_i   (hevc_done_valid),
      .hevc_done_cbf_i     (hevc_done_cbf),
      .hevc_done_sb_count_i(hevc_done_sb_count),
      .rec_hdr_done_i      (rec_hdr_done),
      .rec_hdr_fits_i      (rec_hdr_fits),
      .trail_check_o       (trail_check),
      .trail_done_i        (trail_done),
      .bin_req_o           (bin_req),
      .bin_req_valid_o     (bin_req_valid),
      .bin_req_ready_i     (bin_req_ready),
      .bin_res_i           (bin_res),
      .bin_res_valid_i     (bin_res_valid),
      .avc_bin_req_i       (avc_bin_req),
      .avc_bin_req_valid_i (avc_bin_req_valid),
      .avc_bin_req_ready_o (avc_bin_req_ready),
      .hevc_bin_req_i      (hevc_bin_req),
      .hevc_bin_req_valid_i(hevc_bin_req_valid),
      .hevc_bin_req_ready_o(hevc_bin_req_ready),
      .eng_idle_i          (eng_idle),
      .walk_idle_i         (unit_idle.avc && unit_idle.hevc),
      .mem_wait_i          (wait_mem),
      .eng_window_i        (stall_window),
      .eng_init_i          (stall_init),
      .init_wait_i         (init_wait),
      .init_fail_i         (init_fail),
      .stall_cause_o       (stall_cause)
  );

  slp_arith_dec u_arith (
      .clk_i         (clk_i),
      .rst_ni        (eng_rst_n),
      .job_start_i   (job_start),
      .abort_i       (flush),
      .tbl_load_i    (tbl_load),
      .tbl_beat_i    (tbl_beat),
      .tbl_valid_i   (tbl_valid),
      .tbl_ready_o   (tbl_ready),
      .tables_valid_o(tables_valid),
      .tbl_busy_o    (tbl_busy),
      .req_i         (bin_req),
      .req_valid_i   (bin_req_valid),
      .req_ready_o   (bin_req_ready),
      .res_o         (bin_res),
      .res_valid_o   (bin_res_valid),
      .ctx_rd_o      (ctx_rd),
      .ctx_state_i   (ctx_state),
      .ctx_wr_o      (ctx_wr),
      .win_bits_i    (win_bits),
      .win_count_i   (win_count),
      .win_final_i   (win_final),
      .win_take_o    (win_take),
      .win_bitpos_i  (win_bitpos),
      .stall_window_o(stall_window),
      .stall_init_o  (stall_init),
      .init_wait_o   (init_wait),
      .init_fail_o   (init_fail),
      .err_o         (err_ev[ErrSrcArith]),
      .regular_bins_o(stats.regular_bins),
      .bypass_bins_o (stats.bypass_bins),
      .term_bins_o   (stats.term_bins),
      .idle_o        (unit_idle.arith)
  );

  slp_bits_dec u_bits (
      .clk_i         (clk_i),
      .rst_ni        (eng_rst_n),
      .job_start_i   (job_start),
      .job_cfg_i     (job_cfg),
      .abort_i       (flush),
      .slice_beat_i  (in_beat),
      .slice_valid_i (in_valid),
      .slice_ready_o (in_ready),
      .win_bits_o    (win_bits),
      .win_count_o   (win_count),
      .win_final_o   (win_final),
      .win_take_i    (win_take),
      .win_bitpos_o  (win_bitpos),
      .trail_check_i (trail_check),
      .trail_done_o  (trail_done),
      .err_o         (err_ev[ErrSrcBits]),
      .byte_pos_o    (byte_pos),
      .stream_bytes_o(stats.stream_bytes),
      .starved_o     (bits_starved),
      .idle_o        (unit_idle.bits)
  );

  slp_avc_dec u_avc (
      .clk_i          (clk_i),
      .rst_ni         (eng_rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (flush),
      .resid_i        (resid),
      .resid_valid_i  (avc_resid_valid),
      .resid_ready_o  (avc_resid_ready),
      .unit_i         (unit),
      .unit_valid_i   (unit_valid),
      .unit_ready_o   (unit_ready),
      .nbr_req_o      (nbr_req),
      .nbr_ready_i    (nbr_ready),
      .nbr_rsp_valid_i(nbr_rsp_valid),
      .nbr_rsp_i      (nbr_rsp),
      .bin_req_o      (avc_bin_req),
      .bin_req_valid_o(avc_bin_req_valid),
      .bin_req_ready_i(avc_bin_req_ready),
      .bin_res_i      (bin_res),
      .bin_res_valid_i(bin_res_valid),
      .done_valid_o   (avc_done_valid),
      .done_cbf_o     (avc_done_cbf),
      .done_sb_count_o(avc_done_sb_count),
      .rec_o          (avc_rec),
      .rec_valid_o    (avc_rec_valid),
      .rec_ready_i    (avc_rec_ready),
      .err_o          (err_ev[ErrSrcAvc]),
      .idle_o         (unit_idle.avc)
  );

  slp_hevc_dec u_hevc (
      .clk_i          (clk_i),
      .rst_ni         (eng_rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (flush),
      .resid_i        (resid),
      .resid_valid_i  (hevc_resid_valid),
      .resid_ready_o  (hevc_resid_ready),
      .bin_req_o      (hevc_bin_req),
      .bin_req_valid_o(hevc_bin_req_valid),
      .bin_req_ready_i(hevc_bin_req_ready),
      .bin_res_i      (bin_res),
      .bin_res_valid_i(bin_res_valid),
      .done_valid_o   (hevc_done_valid),
      .done_cbf_o     (hevc_done_cbf),
      .done_sb_count_o(hevc_done_sb_count),
      .rec_o          (hevc_rec),
      .rec_valid_o    (hevc_rec_valid),
      .rec_ready_i    (hevc_rec_ready),
      .err_o          (err_ev[ErrSrcHevc]),
      .err_take_o     (hevc_err_take),
      .idle_o         (unit_idle.hevc)
  );

  // Events that come in the cycle in which the engine takes the failing bits. The engine's
  // underrun takes the rest of the window with its event, and nothing is taken after its
  // range error, so every engine event qualifies.
  always_comb begin
    err_take = '0;
    err_take[ErrSrcArith] = 1'b1;
    err_take[ErrSrcHevc] = hevc_err_take;
  end

  // record merge: one walk is active per job
  always_comb begin
    if (job_cfg.standard == StdHevc) begin
      rec_beat  = hevc_rec;
      rec_valid = hevc_rec_valid;
    end else begin
      rec_beat  = avc_rec;
      rec_valid = avc_rec_valid;
    end
  end

  assign avc_rec_ready = rec_ready && (job_cfg.standard != StdHevc);
  assign hevc_rec_ready = rec_ready && (job_cfg.standard == StdHevc);

  // the bus side counts the record bytes
  assign stats.record_bytes = '0;

  `SLP_ASSERT(one_walk_writes, !(avc_rec_valid && hevc_rec_valid))
  `SLP_ASSERT_KNOWN(syn_rsp_valid_known, syn_rsp_valid_o)

endmodule
