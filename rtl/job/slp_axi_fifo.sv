module slp_axi_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [CountW-1:0] count_o
);

  `include "slp_assert.svh"

  // wide buffers are cut into lanes of at most 4,096 bits, each its own slp_fifo, because
  // synthesis refuses a larger flop array and the single-port macro can't read and write
  // in one cycle
  localparam int unsigned MaxBits = 4096;
  localparam int unsigned LaneW = (MaxBits / Depth < Width) ? MaxBits / Depth : Width;
  localparam int unsigned Lanes = (Width + LaneW - 1) / LaneW;

  logic [Lanes-1:0] lane_push_ready;
  logic [Lanes-1:0] lane_pop_valid;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    localparam int unsigned Lo = l * LaneW;
    localparam int unsigned W = (Lo + LaneW <= Width) ? LaneW : Width - Lo;
    logic [CountW-1:0] lane_count;

    slp_fifo #(
        .Width(W),
        .Depth(Depth)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .push_valid_i(push_valid_i),
        .push_ready_o(lane_push_ready[l]),
        .push_data_i (push_data_i[Lo+:W]),
        .pop_valid_o (lane_pop_valid[l]),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o[Lo+:W]),
        .count_o     (lane_count)
    );

    if (l == 0) begin : g_count
      assign count_o = lane_count;
    end else begin : g_check
      `SLP_ASSERT(lanes_in_step, lane_count == count_o)
    end
  end

  assign push_ready_o = lane_push_ready[0];
  assign pop_valid_o  = lane_pop_valid[0];

  `SLP_ASSERT(lanes_agree,
              (&lane_push_ready || !(|lane_push_ready)) && (&lane_pop_valid || !(|lane_pop_valid)))

endmodule
