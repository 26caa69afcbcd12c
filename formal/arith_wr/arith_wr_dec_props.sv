module arith_wr_dec_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic abort_i,
    input logic tbl_load_i,
    input slp_rd_beat_t tbl_beat_i,
    input logic tbl_valid_i,
    input slp_bin_req_t req_i,
    input logic req_valid_i,
    input logic [3:0][StateW-1:0] ctx_state_i,
    input logic [WindowW-1:0] win_bits_i,
    input logic [WindowCountW-1:0] win_count_i,
    input logic win_final_i,
    input logic [2:0] win_bitpos_i
);

  logic tbl_ready;
  logic tables_valid;
  logic tbl_busy;
  logic req_ready;
  slp_bin_res_t res;
  logic res_valid;
  slp_ctx_rd_t [3:0] ctx_rd;
  slp_ctx_wr_t [1:0] ctx_wr;
  logic [TakeW-1:0] win_take;
  logic stall_window;
  logic stall_init;
  logic init_wait;
  logic init_fail;
  slp_err_ev_t err;
  logic [31:0] regular_bins;
  logic [31:0] bypass_bins;
  logic [15:0] term_bins;
  logic idle;

  slp_arith_dec u_dut (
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
      .res_o         (res),
      .res_valid_o   (res_valid),
      .ctx_rd_o      (ctx_rd),
      .ctx_state_i   (ctx_state_i),
      .ctx_wr_o      (ctx_wr),
      .win_bits_i    (win_bits_i),
      .win_count_i   (win_count_i),
      .win_final_i   (win_final_i),
      .win_take_o    (win_take),
      .win_bitpos_i  (win_bitpos_i),
      .stall_window_o(stall_window),
      .stall_init_o  (stall_init),
      .init_wait_o   (init_wait),
      .init_fail_o   (init_fail),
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

  // auxiliary invariant: a held group writes its second context only if it differs
  always_ff @(posedge clk_i) begin
    if (checking && u_dut.group_valid_q) begin
      for (int v = 0; v < 2; v++) begin
        if (u_dut.u_ctx.next_mode_q[v] == NextIndex) begin
          assert (u_dut.u_ctx.b_ctx_q[v] != u_dut.u_ctx.a_ctx_q);
        end
      end
    end
  end

  // a second bin on the first bin's own context comes as NextSame, never as NextIndex
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      for (int v = 0; v < 2; v++) begin
        assume (!(req_valid_i && (req_i.kind == BinRegular) && (req_i.next[s][v] == NextIndex) &&
                  (req_i.ctx_b[v] == req_i.ctx_a[s]) &&
                  ((s == 0) || (req_i.sel == SelLast) || (req_i.sel == SelAny))));
      end
    end
  end

endmodule
