module slp_cabac_dec
  import slp_pkg::*;
(
    `include "slp_cabac_ports.svh"
);

  `include "slp_assert.svh"

  localparam bit Encoder = 1'b0;

  `include "slp_cabac_core.svh"

  // bit window
  logic [WindowW-1:0] win_bits;
  logic [WindowCountW-1:0] win_count;
  logic win_final;
  logic [TakeW-1:0] win_take;
  logic [2:0] win_bitpos;
  logic trail_check;
  logic trail_done;

  // bins and records
  slp_bin_req_t bin_req;
  slp_bin_res_t bin_res;
  logic bin_res_valid;
  slp_bin_req_t avc_bin_req;
  slp_bin_req_t hevc_bin_req;
  logic stall_init;
  slp_rec_beat_t avc_rec;
  logic avc_rec_valid;
  logic avc_rec_ready;
  slp_rec_beat_t hevc_rec;
  logic hevc_rec_valid;
  logic hevc_rec_ready;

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

  slp_arith_dec u_arith (
      `include "slp_cabac_arith.svh"
      .res_o         (bin_res),
      .res_valid_o   (bin_res_valid),
      .win_bits_i    (win_bits),
      .win_count_i   (win_count),
      .win_final_i   (win_final),
      .win_take_o    (win_take),
      .win_bitpos_i  (win_bitpos),
      .stall_window_o(stall_window),
      .stall_init_o  (stall_init)
  );

  slp_port_dec u_port (
      `include "slp_cabac_port.svh"
      .trail_check_o  (trail_check),
      .trail_done_i   (trail_done),
      .bin_res_i      (bin_res),
      .bin_res_valid_i(bin_res_valid),
      .eng_init_i     (stall_init)
  );

  slp_avc_dec u_avc (
      .clk_i          (clk_i),
      .rst_ni         (eng_rst_n),
      .job_start_i    (job_start),
      .job_cfg_i      (job_cfg),
      .abort_i        (flush),
      .bin_req_o      (avc_bin_req),
      .bin_req_valid_o(avc_bin_req_valid),
      .bin_req_ready_i(avc_bin_req_ready),
      .bin_res_i      (bin_res),
      .bin_res_valid_i(bin_res_valid),
      .resid_i        (resid),
      .resid_valid_i  (avc_resid_valid),
      .resid_ready_o  (avc_resid_ready),
      .unit_i         (unit),
      .unit_valid_i   (unit_valid),
      .unit_ready_o   (unit_ready),
      .done_valid_o   (avc_done_valid),
      .done_cbf_o     (avc_done_cbf),
      .done_sb_count_o(avc_done_sb_count),
      .nbr_req_o      (nbr_req),
      .nbr_ready_i    (nbr_ready),
      .nbr_rsp_valid_i(nbr_rsp_valid),
      .nbr_rsp_i      (nbr_rsp),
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
      .bin_req_o      (hevc_bin_req),
      .bin_req_valid_o(hevc_bin_req_valid),
      .bin_req_ready_i(hevc_bin_req_ready),
      .bin_res_i      (bin_res),
      .bin_res_valid_i(bin_res_valid),
      .resid_i        (resid),
      .resid_valid_i  (hevc_resid_valid),
      .resid_ready_o  (hevc_resid_ready),
      .done_valid_o   (hevc_done_valid),
      .done_cbf_o     (hevc_done_cbf),
      .done_sb_count_o(hevc_done_sb_count),
      .rec_o          (hevc_rec),
      .rec_valid_o    (hevc_rec_valid),
      .rec_ready_i    (hevc_rec_ready),
      .err_o          (err_ev[ErrSrcHevc]),
      .idle_o         (unit_idle.hevc)
  );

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

  // no slice output in the decoder
  assign sout_beat = '0;
  assign sout_valid = 1'b0;
  assign overflow = 1'b0;

  `SLP_ASSERT(one_walk_writes, !(avc_rec_valid && hevc_rec_valid))
  `SLP_ASSERT_KNOWN(syn_rsp_valid_known, syn_rsp_valid_o)

endmodule
