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

`ifdef SLP_ENC
  bind slp_cabac_enc slp_tb_stall_probe u_stall_probe (
      .clk_i       (clk_i),
      .rst_ni      (eng_rst_n),
      .job_active_i(job_active),
      .stall_a_i   (stall_run),
      .stall_b_i   (1'b0),
      .starved_i   (1'b0),
      .wait_mem_i  (wait_mem),
      .wait_syn_i  (wait_syn)
  );
`else
  bind slp_cabac_dec slp_tb_stall_probe u_stall_probe (
      .clk_i       (clk_i),
      .rst_ni      (eng_rst_n),
      .job_active_i(job_active),
      .stall_a_i   (stall_window),
      .stall_b_i   (stall_forward),
      .starved_i   (bits_starved),
      .wait_mem_i  (wait_mem),
      .wait_syn_i  (wait_syn)
  );
`endif
`endif

endmodule
