module slp_job_srst
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic eng_ready_i,
    input logic soft_reset_i,
    input logic axi_idle_i,
    input logic port_idle_i,
    input logic [31:0] bus_timeout_i,
    input logic timeout_i,
    output logic drain_o,
    output logic eng_rst_req_o,
    output logic active_o,
    output logic bus_hang_o,
    output logic hang_irq_o,
    output logic done_o
);

  `include "slp_assert.svh"

  typedef enum logic [2:0] {
    SrIdle,
    SrDrain,
    SrReset,
    SrRelease,
    SrHang
  } sr_state_e;

  localparam int unsigned ResetCycles = 4;

  sr_state_e state_q;
  logic [31:0] count_q;
  logic bus_hang_q;
  logic timeout_q;
  logic req_q;
  logic drain_timeout;

  assign drain_timeout = (state_q == SrDrain) && !(axi_idle_i && port_idle_i) &&
      (bus_timeout_i != '0) && (count_q >= bus_timeout_i);

  // These flops sit on the pin reset so that the sequence survives the engine reset it requests.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SrIdle;
      count_q <= '0;
      bus_hang_q <= 1'b0;
      timeout_q <= 1'b0;
      req_q <= 1'b0;
    end else begin
      timeout_q <= timeout_i;
      if ((timeout_i && !timeout_q) || drain_timeout) begin
        bus_hang_q <= 1'b1;
      end
      case (state_q)
        SrIdle: begin
          count_q <= '0;
          if (soft_reset_i) begin
            state_q <= SrDrain;
          end
        end
        SrDrain: begin
          count_q <= count_q + 1'b1;
          if (axi_idle_i && port_idle_i) begin
            state_q <= SrReset;
            count_q <= '0;
            req_q   <= 1'b1;
          end else if (drain_timeout) begin
            state_q <= SrHang;
          end
        end
        SrReset: begin
          count_q <= count_q + 1'b1;
          if (count_q == 32'(ResetCycles - 1)) begin
            state_q <= SrRelease;
            req_q   <= 1'b0;
          end
        end
        SrRelease: begin
          if (eng_ready_i) begin
            state_q <= SrIdle;
          end
        end
        SrHang:  ;
        default: state_q <= SrIdle;
      endcase
    end
  end

  assign drain_o = (state_q != SrIdle);
  // the request feeds an asynchronous reset, so it comes straight from a flop
  assign eng_rst_req_o = req_q;
  assign active_o = (state_q != SrIdle);
  assign bus_hang_o = bus_hang_q;
  assign hang_irq_o = (timeout_i && !timeout_q) || drain_timeout;
  assign done_o = (state_q == SrRelease) && eng_ready_i;

  `SLP_ASSERT(reset_only_after_drain, eng_rst_req_o |-> $past(drain_o))
  `SLP_ASSERT(request_in_reset_state, req_q == (state_q == SrReset))
  `SLP_ASSERT(engine_in_reset_on_release, (state_q == SrRelease) && $past(state_q == SrReset)
                                          |-> !eng_ready_i)
  `SLP_ASSERT(hang_is_sticky, bus_hang_q |=> bus_hang_q)

endmodule
