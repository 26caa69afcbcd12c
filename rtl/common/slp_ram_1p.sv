module slp_ram_1p #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "slp_assert.svh"

  localparam int unsigned Bits = Width * Depth;
  localparam int unsigned MacroLimit = 4096;

  // arrays above the macro limit map to the ASAP7 fakeram; read data one cycle after req
  if (Bits > MacroLimit) begin : g_macro
    if (Width == 32 && Depth == 256) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk(clk_i),
          .ce_in(req_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end else begin : g_unsupported
      $error("slp_ram_1p: no macro for this shape");
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `SLP_ASSERT_KNOWN(ram_req_known, req_i)
  `SLP_ASSERT(ram_access_known, req_i |-> !$isunknown({we_i, addr_i}))
  `SLP_ASSERT(ram_addr_in_range, req_i |-> 32'(addr_i) < Depth)

endmodule
