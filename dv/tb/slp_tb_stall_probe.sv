module slp_tb_stall_probe
  import slp_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_active_i,
    input logic stall_a_i,
    input logic stall_b_i,
    input logic starved_i,
    input logic wait_mem_i,
    input logic wait_syn_i
);

  initial begin
    stall_cycles["active"] = 0;
    stall_cycles["engine stall a"] = 0;
    stall_cycles["engine stall b"] = 0;
    stall_cycles["bit window starved"] = 0;
    stall_cycles["memory wait"] = 0;
    stall_cycles["syntax port wait"] = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && job_active_i) begin
      stall_cycles["active"]++;
      if (stall_a_i) stall_cycles["engine stall a"]++;
      if (stall_b_i) stall_cycles["engine stall b"]++;
      if (starved_i) stall_cycles["bit window starved"]++;
      if (wait_mem_i) stall_cycles["memory wait"]++;
      if (wait_syn_i) stall_cycles["syntax port wait"]++;
    end
  end

endmodule
