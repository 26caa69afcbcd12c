module slp_cabac_enc
  import slp_pkg::*;
(
    `include "slp_cabac_ports.svh"
);

  `include "slp_assert.svh"

  localparam bit Encoder = 1'b1;

  `include "slp_cabac_core.svh"

  // packer
  logic avc_rin_ready;
  logic hevc_rin_ready;
  logic bits_done;
  slp_pack_t pack;
  logic pack_valid;
  logic pack_ready;
  logic stall_run;

  // bins
  slp_enc_bin_t bin_req;
  slp_enc_bin_t avc_bin_req;
  slp_enc_bin_t hevc_bin_req;

  slp_arith_enc u_arith (
      `include "slp_cabac_arith.svh"
      .pack_o        (pack),
      .pack_valid_o  (pack_valid),
      .pack_ready_i  (pack_ready),
      .stall_run_o   (stall_run),
      .stall_window_o(stall_window)
  );

  slp_bits_enc u_bits (
      .clk_i         (clk_i),
      .rst_ni        (eng_rst_n),
      .job_start_i   (job_start),
      .job_cfg_i     (job_cfg),
      .abort_i       (flush),
      .pack_i        (pack),
      .pack_valid_i  (pack_valid),
      .pack_ready_o  (pack_ready),
      .sout_o        (sout_beat),
      .sout_valid_o  (sout_valid),
      .sout_ready_i  (sout_ready),
      .overflow_o    (overflow),
      .done_o        (bits_done),
      .stream_bytes_o(stats.stream_bytes),
      .err_o         (err_ev[ErrSrcBits]),
      .idle_o        (unit_idle.bits)
  );

  slp_port_enc u_port (
      `include "slp_cabac_port.svh"
      .bits_done_i (bits_done),
      .arith_idle_i(unit_idle.arith)
  );

  slp_avc_enc u_avc (
      .clk_i          (clk_i),
      .rst_ni         (eng_rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (flush),
      .rin_i          (in_beat),
      .rin_valid_i    (in_valid && (job_cfg.standard != StdHevc)),
      .rin_ready_o    (avc_rin_ready),
      .resid_i        (resid),
      .resid_valid_i  (avc_resid_valid),
      .resid_ready_o  (avc_resid_ready),
      .bin_req_o      (avc_bin_req),
      .bin_req_valid_o(avc_bin_req_valid),
      .bin_req_ready_i(avc_bin_req_ready),
      .done_valid_o   (avc_done_valid),
      .done_cbf_o     (avc_done_cbf),
      .done_sb_count_o(avc_done_sb_count),
      .unit_i         (unit),
      .unit_valid_i   (unit_valid),
      .unit_ready_o   (unit_ready),
      .nbr_req_o      (nbr_req),
      .nbr_ready_i    (nbr_ready),
      .nbr_rsp_valid_i(nbr_rsp_valid),
      .nbr_rsp_i      (nbr_rsp),
      .err_o          (err_ev[ErrSrcAvc]),
      .idle_o         (unit_idle.avc)
  );

  slp_hevc_enc u_hevc (
      .clk_i          (clk_i),
      .rst_ni         (eng_rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (flush),
      .rin_i          (in_beat),
      .rin_valid_i    (in_valid && (job_cfg.standard == StdHevc)),
      .rin_ready_o    (hevc_rin_ready),
      .resid_i        (resid),
      .resid_valid_i  (hevc_resid_valid),
      .resid_ready_o  (hevc_resid_ready),
      .bin_req_o      (hevc_bin_req),
      .bin_req_valid_o(hevc_bin_req_valid),
      .bin_req_ready_i(hevc_bin_req_ready),
      .done_valid_o   (hevc_done_valid),
      .done_cbf_o     (hevc_done_cbf),
      .done_sb_count_o(hevc_done_sb_count),
      .err_o          (err_ev[ErrSrcHevc]),
      .idle_o         (unit_idle.hevc)
  );

  // record stream goes to the walk of the running standard
  assign in_ready = (job_cfg.standard == StdHevc) ? hevc_rin_ready : avc_rin_ready;

  // no record output in the encoder
  assign rec_beat = '0;
  assign rec_valid = 1'b0;

  // no bit window in the encoder
  assign bits_starved = 1'b0;
  assign byte_pos = stats.stream_bytes;

  `SLP_ASSERT_KNOWN(syn_rsp_valid_known, syn_rsp_valid_o)

endmodule
