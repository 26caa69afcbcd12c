`include "slp_tb_dut.svh"

module slp_tb_cov_bind;

`ifndef SLP_GATES
  bind `SLP_TB_DUT slp_tb_cov_probe u_cov_probe (
      .clk_i       (clk_i),
      .pin_rst_ni  (rst_ni),
      .rst_ni      (eng_rst_n),
      .job_start_i (job_start),
      .job_active_i(job_active),
      .job_cfg_i   (job_cfg),
      .ctx_wr_i    (ctx_wr),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .pready_i    (pready_o),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .bvalid_i    (axi_bvalid_i),
      .bready_i    (axi_bready_o),
      .bid_i       (axi_bid_i),
      .bresp_i     (axi_bresp_i)
  );

  bind `SLP_TB_DUT slp_tb_stall_probe u_stall_probe (
      .clk_i        (clk_i),
      .rst_ni       (eng_rst_n),
      .job_active_i (job_active),
      .stall_cause_i(stall_cause)
  );
`endif

endmodule
