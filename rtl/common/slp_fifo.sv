module slp_fifo #(
    parameter  int unsigned Width         = 8,
    parameter  int unsigned Depth         = 4,
    // set where the writer pushes without looking at push_ready_o
    parameter  bit          PushUnchecked = 1'b0,
    // set where the reader pops without looking at pop_valid_o
    parameter  bit          PopUnchecked  = 1'b0,
    localparam int unsigned PtrW          = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW        = $clog2(Depth + 1)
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

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage is data only, so it is not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  `SLP_ASSERT(count_in_range, count_q <= CountW'(Depth))
  `SLP_ASSERT_KNOWN(pop_valid_known, pop_valid_o)

  // a clear drops the push and the pop of its cycle
  if (PushUnchecked) begin : g_push_check
    `SLP_ASSERT(push_has_room, push_valid_i && !clear_i |-> push_ready_o)
  end
  if (PopUnchecked) begin : g_pop_check
    `SLP_ASSERT(pop_has_entry, pop_ready_i && !clear_i |-> pop_valid_o)
  end

endmodule
