module fifo_props #(
    parameter int unsigned Width = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic push_valid_i,
    input logic [Width-1:0] push_data_i,
    input logic pop_ready_i,
    input logic [2:0] watch_index_i
);

  localparam int unsigned Depth = 4;

  logic push_ready;
  logic pop_valid;
  logic [Width-1:0] pop_data;
  logic [2:0] count;

  slp_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // start in reset, watched index held constant
  logic first_cycle_q = 1'b1;
  logic [2:0] watch_hold_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    watch_hold_q  <= watch_index_i;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_index_i == watch_hold_q);
    end
  end

  // push and pop counters, watched entry and its wait
  logic push;
  logic pop;
  logic [2:0] pushed_q;
  logic [2:0] popped_q;
  logic [Width-1:0] watch_data_q;
  logic watch_valid_q;
  logic watch_pending_q;
  logic [2:0] ready_run_q;

  assign push = push_valid_i && push_ready;
  assign pop = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      watch_valid_q <= 1'b0;
      watch_data_q <= '0;
      watch_pending_q <= 1'b0;
      ready_run_q <= '0;
    end else if (clear_i) begin
      pushed_q <= '0;
      popped_q <= '0;
      watch_valid_q <= 1'b0;
      watch_pending_q <= 1'b0;
      ready_run_q <= '0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (pop) begin
        popped_q <= popped_q + 1'b1;
      end

      if (push && pushed_q == watch_index_i) begin
        watch_data_q <= push_data_i;
        watch_valid_q <= 1'b1;
        watch_pending_q <= 1'b1;
      end else if (pop && popped_q == watch_index_i) begin
        watch_pending_q <= 1'b0;
      end

      if (!watch_pending_q || !pop_ready_i || (pop && popped_q == watch_index_i)) begin
        ready_run_q <= '0;
      end else if (ready_run_q != '1) begin
        ready_run_q <= ready_run_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !clear_i) begin
      // count matches the pushes not yet popped
      assert (count == pushed_q - popped_q);
      assert (count <= 3'(Depth));

      // the watched entry leaves in its turn with its data
      if (pop && popped_q == watch_index_i) begin
        assert (watch_valid_q);
        assert (pop_data == watch_data_q);
      end

      // with pop_ready_i high the watched entry leaves within Depth cycles
      if (watch_pending_q && pop_ready_i) begin
        assert (ready_run_q < 3'(Depth));
      end
    end
  end

  // reachability of the cases above
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      cover (pop && popped_q == watch_index_i && pushed_q == 3'd2 && watch_index_i == 3'd6);
      cover (watch_pending_q && pop_ready_i && ready_run_q == 3'(Depth - 1));
      cover (count == 3'(Depth) && push_valid_i && pop);
    end
  end

endmodule
