`include "slp_tb_dut.svh"

module slp_tb_bind;

  // probes reach into the RTL hierarchy, which a netlist does not have
`ifndef SLP_GATES
  bind `SLP_TB_DUT slp_tb_ctx_probe u_ctx_probe (
      .clk_i       (clk_i),
      .rst_ni      (eng_rst_n),
      .job_start_i (job_start),
      .job_active_i(job_active),
      .job_cfg_i   (job_cfg),
      .ctx_rd_i    (ctx_rd),
      .ctx_state_i (ctx_state),
      .ctx_wr_i    (ctx_wr),
      .avc_done_i  (avc_done_valid),
      .hevc_done_i (hevc_done_valid)
  );

`endif

endmodule
