module slp_hevc_enc
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter bit DrainOnHalt = 1'b0,
    parameter bit BlockGroups = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the walk reads the sign hiding flag of the job
    input slp_job_cfg_t job_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic abort_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    input slp_rd_beat_t rin_i,
    input logic rin_valid_i,
    output logic rin_ready_o,
    output slp_enc_bin_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    output logic done_valid_o,
    output logic done_cbf_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output slp_err_ev_t err_o,
    output logic checked_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  logic flush;
  logic halt;
  slp_hevc_item_t item;
  logic item_valid;
  logic item_ready;
  slp_hevc_prep_t prep;
  logic prep_valid;
  logic prep_ready;
  slp_err_ev_t prep_err;
  logic prep_err_last;
  logic prep_halt;
  logic read_idle;
  logic prep_idle;
  logic emit_idle;

  assign flush = abort_i || job_start_i;

  // Without DrainOnHalt a walk error waits until the items formed before it have been issued,
  // so the blocks ahead of the failing one finish. With it the error is raised at once, the
  // preparation stage stops, and the emit stage issues only the items that passed their checks.
  slp_hevc_enc_read #(
      .InOrder(!DrainOnHalt)
  ) u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start_i),
      .sign_hiding_i   (job_cfg_i.sign_hiding),
      .abort_i         (abort_i),
      .resid_i         (resid_i),
      .resid_valid_i   (resid_valid_i),
      .resid_ready_o   (resid_ready_o),
      .rin_i           (rin_i),
      .rin_valid_i     (rin_valid_i),
      .rin_ready_o     (rin_ready_o),
      .item_o          (item),
      .item_valid_o    (item_valid),
      .item_ready_i    (item_ready),
      .stage_err_i     (prep_err),
      .stage_err_last_i(prep_err_last),
      .stages_idle_i   (prep_idle && emit_idle),
      .block_done_i    (done_valid_o),
      .done_sb_count_o (done_sb_count_o),
      .halt_o          (halt),
      .err_o           (err_o),
      .idle_o          (read_idle)
  );

  assign prep_halt = halt && DrainOnHalt;

  slp_hevc_enc_prep u_prep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .halt_i      (prep_halt),
      .item_i      (item),
      .item_valid_i(item_valid),
      .item_ready_o(item_ready),
      .prep_o      (prep),
      .prep_valid_o(prep_valid),
      .prep_ready_i(prep_ready),
      .err_o       (prep_err),
      .err_last_o  (prep_err_last),
      .checked_o   (checked_o),
      .idle_o      (prep_idle)
  );

  slp_hevc_enc_emit #(
      .BlockGroups(BlockGroups)
  ) u_emit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .prep_i         (prep),
      .prep_valid_i   (prep_valid),
      .prep_ready_o   (prep_ready),
      .bin_req_o      (bin_req_o),
      .bin_req_valid_o(bin_req_valid_o),
      .bin_req_ready_i(bin_req_ready_i),
      .done_valid_o   (done_valid_o),
      .idle_o         (emit_idle)
  );

  assign done_cbf_o = 1'b1;
  assign idle_o = read_idle && prep_idle && emit_idle;

  `SLP_ASSERT(idle_without_request, idle_o |-> !bin_req_valid_o)

endmodule
