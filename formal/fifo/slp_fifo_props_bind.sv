module slp_fifo_props #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic push_valid_i,
    input logic push_ready_o,
    input logic [Width-1:0] push_data_i,
    input logic pop_valid_o,
    input logic pop_ready_i,
    input logic [Width-1:0] pop_data_o,
    input logic [CountW-1:0] count_o
);

  // one slot more than the queue, so an overfull queue is seen
  localparam int unsigned Slots = Depth + 1;

  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // expected entries, oldest first, each with the ready cycles it has waited
  logic [Width-1:0] expect_q[Slots];
  int unsigned run_q[Slots];
  int unsigned head_q;
  int unsigned count_q;
  int unsigned head_run;

  assign head_run = run_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= 0;
      count_q <= 0;
    end else if (clear_i) begin
      head_q  <= 0;
      count_q <= 0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        run_q[i] <= pop_ready_i ? run_q[i] + 1 : 0;
      end
      if (push && count_q < Slots) begin
        expect_q[(head_q + count_q) % Slots] <= push_data_i;
        run_q[(head_q + count_q) % Slots] <= 0;
      end
      if (pop && count_q != 0) begin
        head_q <= (head_q + 1) % Slots;
      end
      count_q <= count_q + 32'(push && count_q < Slots) - 32'(pop && count_q != 0);
    end
  end

  // count matches the pushes not yet popped
  count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   32'(count_o) == count_q && count_q <= Depth)
  else $error("%m: count_matches");

  // every entry leaves in its turn with its data
  pop_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   pop |-> count_q != 0 && pop_data_o == expect_q[head_q])
  else $error("%m: pop_in_order");

  // with pop_ready_i high an entry leaves within Depth cycles; the oldest has waited longest
  pop_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   count_q != 0 && pop_ready_i |-> head_run < Depth)
  else $error("%m: pop_within_depth");

endmodule

`ifndef SLP_GATES
bind slp_fifo slp_fifo_props #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_props (
    .*
);
`endif
