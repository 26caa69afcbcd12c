module slp_rdo_mem_age #(
    parameter  int unsigned Depth = 4,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        push_i,
    input  logic        pop_i,
    input  logic [31:0] timeout_i,
    output logic        full_o,
    output logic        empty_o,
    output logic        expired_o
);

  `include "slp_assert.svh"

  logic [Depth-1:0] busy_q;
  logic [Depth-1:0][31:0] age_q;
  logic [Depth-1:0][31:0] age_d;
  logic [Depth-1:0] over_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [Depth-1:0] hit;

  // one age per burst, in issue order
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      age_d[i] = age_q[i];
      if (push_i && (wr_ptr_q == PtrW'(i))) begin
        age_d[i] = '0;
      end else if (pop_i && (rd_ptr_q == PtrW'(i))) begin
        age_d[i] = age_q[i];
      end else if (busy_q[i] && (age_q[i] != '1)) begin
        age_d[i] = age_q[i] + 1'b1;
      end
    end
  end

  // The limit compare is made on the next age and registered, so the timeout register's
  // path ends at a flop instead of running on into the hang and issue logic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      age_q    <= '0;
      over_q   <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      age_q <= age_d;
      for (int i = 0; i < Depth; i++) begin
        over_q[i] <= (timeout_i != '0) && (age_d[i] >= timeout_i);
        if (push_i && (wr_ptr_q == PtrW'(i))) begin
          busy_q[i] <= 1'b1;
        end else if (pop_i && (rd_ptr_q == PtrW'(i))) begin
          busy_q[i] <= 1'b0;
        end
      end
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // a burst that completes in the cycle it reaches the limit has not timed out
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      hit[i] = busy_q[i] && !(pop_i && (rd_ptr_q == PtrW'(i))) && over_q[i];
    end
  end

  // a limit of 0 turns the check off, through over_q
  assign expired_o = (hit != '0);
  assign full_o = busy_q[wr_ptr_q];
  assign empty_o = (busy_q == '0);

  `SLP_ASSERT(age_push_not_full, push_i |-> !full_o)
  `SLP_ASSERT(age_pop_not_empty, pop_i |-> busy_q[rd_ptr_q])
  `SLP_ASSERT(age_in_order, (busy_q != '0) |-> busy_q[rd_ptr_q])

endmodule
