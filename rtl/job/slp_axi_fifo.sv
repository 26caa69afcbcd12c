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

  localparam int unsigned MacroLimit = 4096;

  if (Width * Depth <= MacroLimit) begin : g_flops
    slp_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready_o),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (count_o)
    );
  end else begin : g_ram
    localparam int unsigned PtrW = $clog2(Depth);
    localparam int unsigned StageDepth = 2;
    localparam int unsigned StageW = 2;

    // count_q covers every entry: in the RAM, in the read in flight and in the output stage
    logic [CountW-1:0] count_q;
    logic [CountW-1:0] ram_count_q;
    logic [PtrW-1:0] wr_ptr_q;
    logic [PtrW-1:0] rd_ptr_q;
    logic read_q;
    logic [Width-1:0] stage_q[StageDepth];
    logic [StageW-1:0] stage_count_q;
    logic [Width-1:0] ram_rdata;
    logic push;
    logic pop;
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic [StageW-1:0] stage_kept;

    assign push_ready_o = (count_q != CountW'(Depth));
    assign pop_valid_o = (stage_count_q != '0);
    assign pop_data_o = stage_q[0];
    assign count_o = count_q;
    assign push = push_valid_i && push_ready_o;
    assign pop = pop_valid_o && pop_ready_i;
    assign stage_kept = stage_count_q - StageW'(pop);

    // an entry skips the RAM when nothing older is in it, so an empty buffer adds no cycle
    assign bypass = push && (ram_count_q == '0) && !read_q && (32'(stage_kept) < StageDepth);
    assign ram_write = push && !bypass;

    // reads keep the output stage filled, so one entry can leave in every cycle
    assign ram_read = (ram_count_q != '0) && (32'(stage_kept) + 32'(read_q) < StageDepth);

    function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
      if (ptr == PtrW'(Depth - 1)) begin
        return '0;
      end
      return ptr + 1'b1;
    endfunction

    slp_ram_2p #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_write),
        .waddr_i(wr_ptr_q),
        .wdata_i(push_data_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        ram_count_q <= '0;
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        read_q <= 1'b0;
        stage_count_q <= '0;
      end else if (clear_i) begin
        count_q <= '0;
        ram_count_q <= '0;
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        read_q <= 1'b0;
        stage_count_q <= '0;
      end else begin
        count_q <= count_q + CountW'(push) - CountW'(pop);
        ram_count_q <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
        if (ram_write) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_read) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        read_q <= ram_read;
        stage_count_q <= stage_kept + StageW'(read_q) + StageW'(bypass);
      end
    end

    // output stage: shift on a pop, then append the RAM data or the bypassed entry
    always_ff @(posedge clk_i) begin
      if (pop) begin
        stage_q[0] <= stage_q[1];
      end
      if (read_q || bypass) begin
        stage_q[stage_kept[0]] <= read_q ? ram_rdata : push_data_i;
      end
    end

    `SLP_ASSERT(ram_fifo_count_range, count_q <= CountW'(Depth))
    `SLP_ASSERT(ram_fifo_count_sum,
                32'(count_q) == 32'(ram_count_q) + 32'(read_q) + 32'(stage_count_q))
    `SLP_ASSERT(ram_fifo_stage_range, stage_count_q <= StageW'(StageDepth))
    `SLP_ASSERT(ram_fifo_one_arrival, !(read_q && bypass))
  end

  `SLP_ASSERT_KNOWN(fifo_pop_valid_known, pop_valid_o)

endmodule
