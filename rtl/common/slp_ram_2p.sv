module slp_ram_2p #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 128,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  `include "slp_assert.svh"

  localparam int unsigned Bits = Width * Depth;
  localparam int unsigned MacroLimit = 4096;

  // register-file shapes of the platform, picked by depth
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : 128;
  localparam int unsigned MacroW = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

  // a remainder of up to a quarter column stays in flops rather than taking a whole macro
  localparam int unsigned FullColumns = Width / MacroW;
  localparam int unsigned RestW = Width - FullColumns * MacroW;
  localparam bit RestInFlops = (RestW != 0) && (RestW <= MacroW / 4) && (RestW * Depth <= MacroLimit);
  localparam int unsigned Columns = (RestW == 0 || RestInFlops) ? FullColumns : FullColumns + 1;

  localparam bit AllFlops = (Bits <= MacroLimit);
  localparam int unsigned FlopW = AllFlops ? Width : RestInFlops ? RestW : 0;
  localparam int unsigned MacroPartW = Width - FlopW;

  if (FlopW != 0) begin : g_flops
    logic [FlopW-1:0] mem_q[Depth];
    logic [FlopW-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i[Width-1-:FlopW];
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o[Width-1-:FlopW] = rdata_q;
  end

  if (MacroPartW != 0) begin : g_macro
    logic [Columns*MacroW-1:0] wide_wdata;
    logic [Columns*MacroW-1:0] wide_rdata;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;

    assign wide_wdata = (Columns * MacroW)'(wdata_i[MacroPartW-1:0]);
    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);
    assign rdata_o[MacroPartW-1:0] = wide_rdata[MacroPartW-1:0];

    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (MacroDepth == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[c*MacroW+:MacroW]),
            .wmask_in ('1),
            .rclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[c*MacroW+:MacroW])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[c*MacroW+:MacroW]),
            .wmask_in ('1),
            .rclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[c*MacroW+:MacroW])
        );
      end
    end

    if (Columns * MacroW > MacroPartW) begin : g_pad
      logic [Columns*MacroW-MacroPartW-1:0] unused_pad;
      assign unused_pad = wide_rdata[Columns*MacroW-1:MacroPartW];
    end

    if (Depth > 128) begin : g_unsupported
      $error("slp_ram_2p: no register-file macro is deep enough");
    end
  end

  // the macros leave a read of the word being written undefined
  `SLP_ASSERT(ram_no_read_of_write, re_i && we_i |-> raddr_i != waddr_i)
  `SLP_ASSERT(ram_waddr_in_range, we_i |-> 32'(waddr_i) < Depth)
  `SLP_ASSERT(ram_raddr_in_range, re_i |-> 32'(raddr_i) < Depth)

endmodule
