module slp_tb_stall_probe
  import slp_pkg::*;
  import slp_tb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       job_active_i,
    input slp_stall_t stall_cause_i
);

  initial begin
    stall_cycles["issue"] = 0;
    stall_cycles["window"] = 0;
    stall_cycles["forward"] = 0;
    stall_cycles["memory"] = 0;
    stall_cycles["init"] = 0;
    stall_cycles["walk"] = 0;
    stall_cycles["syntax"] = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && job_active_i) begin
      if (stall_cause_i.issue) stall_cycles["issue"]++;
      if (stall_cause_i.window) stall_cycles["window"]++;
      if (stall_cause_i.forward) stall_cycles["forward"]++;
      if (stall_cause_i.memory) stall_cycles["memory"]++;
      if (stall_cause_i.init) stall_cycles["init"]++;
      if (stall_cause_i.walk) stall_cycles["walk"]++;
      if (stall_cause_i.syntax) stall_cycles["syntax"]++;
    end
  end

  a_one_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {job_active_i, stall_cause_i}
  ) && (job_active_i ? $onehot(
      stall_cause_i
  ) : stall_cause_i == '0))
  else
    fail($sformatf(
         "stall causes %b with the job %0s", stall_cause_i, job_active_i ? "active" : "idle"));

endmodule
