module slp_axi_queue #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Depth = 4,
    localparam int unsigned IdxW  = $clog2(Depth),
    localparam int unsigned PtrW  = IdxW + 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    input  logic             pop_i,
    output logic [Width-1:0] head_o,
    output logic             valid_o,
    output logic             full_o,
    output logic [Width-1:0] entry_o      [Depth],
    output logic [Depth-1:0] entry_valid_o
);

  `include "slp_assert.svh"

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] count;

  assign count   = wr_ptr_q - rd_ptr_q;
  assign valid_o = (count != '0);
  assign full_o  = (count == PtrW'(Depth));
  assign head_o  = mem_q[rd_ptr_q[IdxW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q[IdxW-1:0]] <= push_data_i;
    end
  end

  // entry i is valid when its distance from the read pointer is below the count
  always_comb begin
    logic [IdxW-1:0] offset;
    for (int unsigned i = 0; i < Depth; i++) begin
      offset = IdxW'(i) - rd_ptr_q[IdxW-1:0];
      entry_o[i] = mem_q[i];
      entry_valid_o[i] = {1'b0, offset} < count;
    end
  end

  `SLP_ASSERT(queue_no_overflow, push_i && !clear_i |-> !full_o)
  `SLP_ASSERT(queue_no_underflow, pop_i && !clear_i |-> valid_o)

endmodule
