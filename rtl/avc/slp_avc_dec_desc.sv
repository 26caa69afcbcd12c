module slp_avc_dec_desc
  import slp_avc_pkg::*;
#(
    parameter  int unsigned Depth  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic push_i,
    input slp_avc_desc_t push_desc_i,
    input logic pop_i,
    output logic head_valid_o,
    output slp_avc_desc_t head_o,
    output logic [CountW-1:0] count_o,
    output logic room_o,
    output logic at_most_one_o,
    output logic exactly_two_o
);

  `include "slp_assert.svh"

  logic head_valid_q;
  slp_avc_desc_t head_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic at_most_one_q;
  logic exactly_two_q;

  logic body_push;
  logic body_room;
  logic body_valid;
  slp_avc_desc_t body_head;
  logic [CountW-1:0] body_count;

  // The head descriptor sits in a register ahead of the queue, and the occupancy that the
  // anchor check needs is kept as flags, because both steer the next request and neither the
  // queue's read mux nor the count compare fit in front of the context read.
  assign body_push = push_i && head_valid_q && !(pop_i && !body_valid);
  assign count_d   = count_q + CountW'(push_i) - CountW'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
      count_q <= '0;
      at_most_one_q <= 1'b1;
      exactly_two_q <= 1'b0;
    end else if (clear_i) begin
      head_valid_q <= 1'b0;
      count_q <= '0;
      at_most_one_q <= 1'b1;
      exactly_two_q <= 1'b0;
    end else begin
      count_q <= count_d;
      at_most_one_q <= (count_d <= CountW'(1));
      exactly_two_q <= (count_d == CountW'(2));
      if (pop_i || !head_valid_q) begin
        head_valid_q <= body_valid || push_i;
        head_q <= body_valid ? body_head : push_desc_i;
      end
    end
  end

  // the body keeps one spare entry to stay a power of two deep
  slp_fifo #(
      .PushUnchecked(1'b1),
      .Width($bits(slp_avc_desc_t)),
      .Depth(Depth)
  ) u_body (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(body_push),
      .push_ready_o(body_room),
      .push_data_i (push_desc_i),
      .pop_valid_o (body_valid),
      .pop_ready_i (pop_i && body_valid),
      .pop_data_o  (body_head),
      .count_o     (body_count)
  );

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;
  assign count_o = count_q;
  assign room_o = (count_q != CountW'(Depth));
  assign at_most_one_o = at_most_one_q;
  assign exactly_two_o = exactly_two_q;

  // checks
  `SLP_ASSERT(desc_push_room, push_i |-> room_o)
  `SLP_ASSERT(desc_pop_head, pop_i |-> head_valid_q)
  `SLP_ASSERT(desc_head_first, !head_valid_q |-> !body_valid)
  `SLP_ASSERT(desc_count_sum, count_q == CountW'(head_valid_q) + body_count)
  `SLP_ASSERT(desc_body_room, body_push |-> body_room)
  `SLP_ASSERT(desc_few_count, at_most_one_q == (count_q <= CountW'(1)))
  `SLP_ASSERT(desc_two_count, exactly_two_q == (count_q == CountW'(2)))

endmodule
