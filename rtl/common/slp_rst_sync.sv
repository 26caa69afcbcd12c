module slp_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    output logic rst_no
);

  `include "slp_assert.svh"

  logic [Stages-1:0] sync_q;

  // asserts asynchronously on the pin, or on the clock for a requested clear;
  // releases on the clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else if (clear_i) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  `SLP_ASSERT_KNOWN(clear_known, clear_i)
  `SLP_ASSERT_KNOWN(rst_known, rst_no)
  `SLP_ASSERT(clear_resets, clear_i |=> !rst_no)

endmodule
