module slp_hevc_dec
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the sign hiding flag and the record capacity of the job matter to this walk
    input slp_job_cfg_t job_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic abort_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input slp_bin_res_t bin_res_i,
    input logic bin_res_valid_i,
    output logic done_valid_o,
    output logic done_cbf_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output slp_rec_beat_t rec_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output slp_err_ev_t err_o,
    output logic err_take_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned RecDepth = 16;

  logic flush;
  logic halt_q;
  logic rec_stop;
  slp_hevc_desc_t head;
  logic take;
  slp_hevc_decoded_t decoded;
  logic sub_block_valid;
  slp_hevc_sb_t sub_block;
  slp_rem_raw_t [15:0] sub_block_rem;
  logic hdr_valid;
  slp_rec_hdr_t hdr;
  logic hdr_blk_id;
  logic [1:0] busy_blk;
  logic [5:0] rec_used;
  logic bad_req;
  slp_err_ev_t result_err;
  slp_err_ev_t rec_err;
  logic req_idle;
  logic result_idle;
  logic rec_idle;
  logic open_range_risk;
  logic rec_range_risk;
  logic range_hold;
  logic [LenW-1:0] room_q;

  assign flush = abort_i || job_start_i;

  slp_hevc_dec_req #(
      .RecSlots(RecDepth)
  ) u_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .halt_i         (halt_q),
      .range_hold_i   (range_hold),
      .resid_i        (resid_i),
      .resid_valid_i  (resid_valid_i),
      .resid_ready_o  (resid_ready_o),
      .bin_req_o      (bin_req_o),
      .bin_req_valid_o(bin_req_valid_o),
      .bin_req_ready_i(bin_req_ready_i),
      .bin_res_i      (bin_res_i),
      .bin_res_valid_i(bin_res_valid_i),
      .head_o         (head),
      .take_o         (take),
      .decoded_i      (decoded),
      .rec_used_i     (rec_used),
      .busy_blk_o     (busy_blk),
      .bad_req_o      (bad_req),
      .idle_o         (req_idle)
  );

  slp_hevc_dec_res u_res (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .sign_hiding_i    (job_cfg_i.sign_hiding),
      .room_i           (room_q),
      .head_i           (head),
      .take_i           (take),
      .bin_res_i        (bin_res_i),
      .decoded_o        (decoded),
      .sub_block_valid_o(sub_block_valid),
      .sub_block_o      (sub_block),
      .sub_block_rem_o  (sub_block_rem),
      .hdr_valid_o      (hdr_valid),
      .hdr_o            (hdr),
      .hdr_blk_id_o     (hdr_blk_id),
      .range_risk_o     (open_range_risk),
      .err_o            (result_err),
      .idle_o           (result_idle)
  );

  slp_hevc_dec_rec #(
      .Depth(RecDepth)
  ) u_rec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (job_start_i),
      .abort_i          (abort_i),
      .sub_block_valid_i(sub_block_valid && !rec_stop),
      .sub_block_i      (sub_block),
      .sub_block_rem_i  (sub_block_rem),
      .hdr_valid_i      (hdr_valid && !rec_stop),
      .hdr_i            (hdr),
      .hdr_blk_id_i     (hdr_blk_id),
      .busy_blk_i       (busy_blk),
      .room_i           (room_q),
      .rec_o            (rec_o),
      .rec_valid_o      (rec_valid_o),
      .rec_ready_i      (rec_ready_i),
      .done_valid_o     (done_valid_o),
      .done_sb_count_o  (done_sb_count_o),
      .used_o           (rec_used),
      .range_risk_o     (rec_range_risk),
      .err_o            (rec_err),
      .idle_o           (rec_idle)
  );

  // first error of the job, then everything stops until the abort. A result check fires in
  // the cycle in which the engine takes the failing bins, a range check of the record stage
  // later.
  always_comb begin
    err_o = '0;
    err_take_o = 1'b0;
    if (!halt_q) begin
      if (bad_req) begin
        err_o.valid = 1'b1;
        err_o.code  = ErrRequest;
      end else if (result_err.valid) begin
        err_o = result_err;
        err_take_o = 1'b1;
      end else if (rec_err.valid) begin
        err_o = rec_err;
      end
    end
  end

  // A level range error of the record stage stops the record stage itself, so the
  // records of this cycle need not wait for it. The result side raises no sub-block in
  // the cycle of its own error.
  assign rec_stop   = halt_q || bad_req;

  // Only remaining-level groups, which belong to the flagged sub-block, are issued until its
  // range check has passed, so a level range error comes before any error of a later bin.
  assign range_hold = open_range_risk || rec_range_risk;

  // record room left to the job, taken by each block at its done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else if (job_start_i) begin
      room_q <= job_cfg_i.record_len;
    end else if (done_valid_o) begin
      room_q <= room_q - block_record_bytes(done_sb_count_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else if (flush) begin
      halt_q <= 1'b0;
    end else if (err_o.valid) begin
      halt_q <= 1'b1;
    end
  end

  assign done_cbf_o = 1'b1;
  assign idle_o = req_idle && result_idle && rec_idle;

  `SLP_ASSERT(err_is_event, err_o.valid |=> !err_o.valid || flush)
  `SLP_ASSERT(done_fits, done_valid_o |-> room_q >= block_record_bytes(done_sb_count_o))
  `SLP_ASSERT_KNOWN(req_valid_known, bin_req_valid_o)
  `SLP_ASSERT_KNOWN(rec_valid_known, rec_valid_o)
  `SLP_ASSERT(rec_hold, rec_valid_o && !rec_ready_i && !flush |=> rec_valid_o)
  `SLP_ASSERT(rec_stable, rec_valid_o && !rec_ready_i && !flush |=> $stable(rec_o))

endmodule
