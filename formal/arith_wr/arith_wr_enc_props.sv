module arith_wr_enc_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic abort_i,
    input logic tbl_load_i,
    input slp_rd_beat_t tbl_beat_i,
    input logic tbl_valid_i,
    input slp_enc_bin_t req_i,
    input logic req_valid_i,
    input logic [3:0][StateW-1:0] ctx_state_i,
    input logic pack_ready_i
);

  logic tbl_ready;
  logic tables_valid;
  logic tbl_busy;
  logic req_ready;
  slp_ctx_rd_t [3:0] ctx_rd;
  slp_ctx_wr_t [1:0] ctx_wr;
  slp_pack_t pack;
  logic pack_valid;
  logic stall_run;
  logic stall_window;
  slp_err_ev_t err;
  logic [31:0] regular_bins;
  logic [31:0] bypass_bins;
  logic [15:0] term_bins;
  logic idle;

  slp_arith_enc u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (job_start_i),
      .abort_i       (abort_i),
      .tbl_load_i    (tbl_load_i),
      .tbl_beat_i    (tbl_beat_i),
      .tbl_valid_i   (tbl_valid_i),
      .tbl_ready_o   (tbl_ready),
      .tables_valid_o(tables_valid),
      .tbl_busy_o    (tbl_busy),
      .req_i         (req_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready),
      .ctx_rd_o      (ctx_rd),
      .ctx_state_i   (ctx_state_i),
      .ctx_wr_o      (ctx_wr),
      .pack_o        (pack),
      .pack_valid_o  (pack_valid),
      .pack_ready_i  (pack_ready_i),
      .stall_run_o   (stall_run),
      .stall_window_o(stall_window),
      .err_o         (err),
      .regular_bins_o(regular_bins),
      .bypass_bins_o (bypass_bins),
      .term_bins_o   (term_bins),
      .idle_o        (idle)
  );

  logic checking;

  arith_wr_check u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ctx_wr_i  (ctx_wr),
      .checking_o(checking)
  );

  // a same-context pair writes once
  always_ff @(posedge clk_i) begin
    if (checking) begin
      cover (ctx_wr[0].valid && u_dut.group_same);
    end
  end

endmodule
