module arith_wr_check
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input slp_ctx_wr_t [1:0] ctx_wr_i,
    output logic checking_o
);

  // start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

  assign checking_o = rst_ni && !first_cycle_q;

  // the two write ports never name one context, and both do write in one cycle
  logic both_write;

  assign both_write = ctx_wr_i[0].valid && ctx_wr_i[1].valid;

  always_ff @(posedge clk_i) begin
    if (checking_o) begin
      if (both_write) begin
        assert (ctx_wr_i[0].addr != ctx_wr_i[1].addr);
      end
      cover (both_write);
    end
  end

endmodule
