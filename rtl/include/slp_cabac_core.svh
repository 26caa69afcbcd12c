  // job sequencing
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
  logic bits_starved;
  logic stall_window;
  slp_stall_t stall_cause;

  // tables and contexts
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

  // memory streams
  slp_rd_beat_t in_beat;
  logic in_valid;
  logic in_ready;
  slp_rec_beat_t rec_beat;
  logic rec_valid;
  logic rec_ready;
  slp_byte_beat_t sout_beat;
  logic sout_valid;
  logic sout_ready;
  logic overflow;

  // errors and statistics
  slp_err_ev_t [ErrSrcN-1:ErrSrcBits] err_ev;
  logic [31:0] byte_pos;
  slp_job_stats_t stats;
  slp_unit_idle_t unit_idle;

  // residual blocks and bin requests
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
  logic bin_req_valid;
  logic bin_req_ready;
  logic avc_bin_req_valid;
  logic avc_bin_req_ready;
  logic hevc_bin_req_valid;
  logic hevc_bin_req_ready;

  // line buffer
  slp_nbr_req_t nbr_req;
  logic nbr_ready;
  logic nbr_rsp_valid;
  logic [NbrFlagsW-1:0] nbr_rsp;

  slp_core #(
      .Encoder(Encoder)
  ) u_core (
      `include "slp_cabac_pins.svh"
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
      .sout_beat_i    (sout_beat),
      .sout_valid_i   (sout_valid),
      .sout_ready_o   (sout_ready),
      .overflow_i     (overflow),
      .unit_err_i     (err_ev),
      .byte_pos_i     (byte_pos),
      .stats_i        (stats),
      .syn_wait_i     (wait_syn),
      .bits_starved_i (bits_starved),
      .nbr_req_i      (nbr_req),
      .nbr_ready_o    (nbr_ready),
      .nbr_rsp_valid_o(nbr_rsp_valid),
      .nbr_rsp_o      (nbr_rsp),
      .wait_mem_o     (wait_mem)
  );

  // the bus side counts the record bytes
  assign stats.record_bytes = '0;
