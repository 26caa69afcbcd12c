module slp_job_regs
  import slp_pkg::*;
#(
    parameter bit Encoder = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    output logic pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pslverr_o,
    output logic enable_o,
    output logic [AddrW-1:0] desc_base_o,
    output logic [AddrW-1:0] cmpl_base_o,
    output logic [AddrW-1:0] table_base_o,
    output logic [RingPtrW-1:0] desc_tail_o,
    output logic [RingPtrW-1:0] cmpl_tail_o,
    output logic [31:0] wdog_base_o,
    output logic [31:0] wdog_per_byte_o,
    output logic [31:0] wdog_per_block_o,
    output logic [31:0] bus_timeout_o,
    output logic soft_reset_o,
    output logic abort_o,
    output logic table_load_o,
    output logic cmpl_err_clear_o,
    input logic soft_reset_busy_i,
    input logic [RingPtrW-1:0] desc_head_i,
    input logic [RingPtrW-1:0] cmpl_head_i,
    input logic [31:0] job_count_i,
    input logic [ApbDataW-1:0] status_i,
    input logic [IrqW-1:0] irq_set_i,
    output logic irq_o
);

  `include "slp_assert.svh"

  localparam int unsigned BaseHiW = AddrW - 32;

  logic ready_q;
  logic enable_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [31:6] desc_base_lo_q;
  logic [BaseHiW-1:0] desc_base_hi_q;
  logic [RingPtrW-1:0] desc_tail_q;
  logic [31:5] cmpl_base_lo_q;
  logic [BaseHiW-1:0] cmpl_base_hi_q;
  logic [RingPtrW-1:0] cmpl_tail_q;
  logic [31:4] table_base_lo_q;
  logic [BaseHiW-1:0] table_base_hi_q;
  logic [31:0] wdog_base_q;
  logic [31:0] wdog_per_byte_q;
  logic [31:0] wdog_per_block_q;
  logic [31:0] bus_timeout_q;

  logic access;
  logic write;
  logic mapped;
  logic [31:0] wdata;
  logic [31:0] rdata;
  logic [RingPtrW-1:0] desc_depth;
  logic [RingPtrW-1:0] cmpl_depth;
  logic [IrqW-1:0] irq_clear;

  // access phase
  assign pready_o = ready_q;
  assign access = psel_i && penable_i && ready_q;
  assign write = access && pwrite_i && mapped;

  assign wdata = pwdata_i;

  // ring depth checks on tail writes
  assign desc_depth = wdata[RingPtrW-1:0] - desc_head_i;
  assign cmpl_depth = cmpl_head_i - wdata[RingPtrW-1:0];

  // read mux
  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    case (paddr_i)
      RegId: rdata = Encoder ? IdValueEnc : IdValueDec;
      RegCtrl: begin
        rdata[CtrlEnable] = enable_q;
        rdata[CtrlSoftReset] = soft_reset_busy_i;
      end
      RegStatus: rdata = status_i;
      RegIrqStatus: rdata = 32'(irq_status_q);
      RegIrqEnable: rdata = 32'(irq_enable_q);
      RegDescBaseLo: rdata = {desc_base_lo_q, 6'b0};
      RegDescBaseHi: rdata = 32'(desc_base_hi_q);
      RegDescTail: rdata = 32'(desc_tail_q);
      RegDescHead: rdata = 32'(desc_head_i);
      RegCmplBaseLo: rdata = {cmpl_base_lo_q, 5'b0};
      RegCmplBaseHi: rdata = 32'(cmpl_base_hi_q);
      RegCmplHead: rdata = 32'(cmpl_head_i);
      RegCmplTail: rdata = 32'(cmpl_tail_q);
      RegTableBaseLo: rdata = {table_base_lo_q, 4'b0};
      RegTableBaseHi: rdata = 32'(table_base_hi_q);
      RegWdogBase: rdata = wdog_base_q;
      RegWdogPerByte: rdata = wdog_per_byte_q;
      RegWdogPerBlock: rdata = wdog_per_block_q;
      RegBusTimeout: rdata = bus_timeout_q;
      RegJobCount: rdata = job_count_i;
      default: mapped = 1'b0;
    endcase
  end

  assign prdata_o = (access && !pwrite_i) ? rdata : '0;
  assign pslverr_o = access && !mapped;

  // commands
  assign soft_reset_o = write && (paddr_i == RegCtrl) && wdata[CtrlSoftReset];
  assign abort_o = write && (paddr_i == RegCtrl) && wdata[CtrlAbort];
  assign table_load_o = write && (paddr_i == RegCtrl) && wdata[CtrlTableLoad];
  assign cmpl_err_clear_o = write && (paddr_i == RegCtrl) && wdata[CtrlCmplErrClear];

  // a set in the cycle of its clear wins
  assign irq_clear = (write && (paddr_i == RegIrqStatus)) ? wdata[IrqW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      irq_status_q <= '0;
    end else begin
      ready_q <= 1'b1;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set_i;
    end
  end

  // writable fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_enable_q <= '0;
      desc_base_lo_q <= '0;
      desc_base_hi_q <= '0;
      desc_tail_q <= '0;
      cmpl_base_lo_q <= '0;
      cmpl_base_hi_q <= '0;
      cmpl_tail_q <= '0;
      table_base_lo_q <= '0;
      table_base_hi_q <= '0;
      wdog_base_q <= WdogBaseReset;
      wdog_per_byte_q <= WdogPerByteReset;
      wdog_per_block_q <= WdogPerBlockReset;
      bus_timeout_q <= BusTimeoutReset;
    end else if (write) begin
      case (paddr_i)
        RegCtrl: enable_q <= wdata[CtrlEnable];
        RegIrqEnable: irq_enable_q <= wdata[IrqW-1:0];
        RegDescBaseLo: desc_base_lo_q <= wdata[31:6];
        RegDescBaseHi: desc_base_hi_q <= wdata[BaseHiW-1:0];
        RegDescTail: begin
          if (desc_depth <= RingPtrW'(JobRing)) begin
            desc_tail_q <= wdata[RingPtrW-1:0];
          end
        end
        RegCmplBaseLo: cmpl_base_lo_q <= wdata[31:5];
        RegCmplBaseHi: cmpl_base_hi_q <= wdata[BaseHiW-1:0];
        RegCmplTail: begin
          if (cmpl_depth <= RingPtrW'(JobRing)) begin
            cmpl_tail_q <= wdata[RingPtrW-1:0];
          end
        end
        RegTableBaseLo: table_base_lo_q <= wdata[31:4];
        RegTableBaseHi: table_base_hi_q <= wdata[BaseHiW-1:0];
        RegWdogBase: wdog_base_q <= wdata;
        RegWdogPerByte: wdog_per_byte_q <= wdata;
        RegWdogPerBlock: wdog_per_block_q <= wdata;
        RegBusTimeout: bus_timeout_q <= wdata;
        default: ;
      endcase
    end
  end

  assign enable_o = enable_q;
  assign desc_base_o = {desc_base_hi_q, desc_base_lo_q, 6'b0};
  assign cmpl_base_o = {cmpl_base_hi_q, cmpl_base_lo_q, 5'b0};
  assign table_base_o = {table_base_hi_q, table_base_lo_q, 4'b0};
  assign desc_tail_o = desc_tail_q;
  assign cmpl_tail_o = cmpl_tail_q;
  assign wdog_base_o = wdog_base_q;
  assign wdog_per_byte_o = wdog_per_byte_q;
  assign wdog_per_block_o = wdog_per_block_q;
  assign bus_timeout_o = bus_timeout_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

  `SLP_ASSERT(no_ready_before_reset_release, !ready_q |-> !write)
  `SLP_ASSERT(desc_ring_depth, (desc_tail_q - desc_head_i) <= RingPtrW'(JobRing))
  `SLP_ASSERT(cmpl_ring_depth, (cmpl_head_i - cmpl_tail_q) <= RingPtrW'(JobRing))
  `SLP_ASSERT_KNOWN(pready_known, pready_o)
  `SLP_ASSERT_KNOWN(irq_known, irq_o)

endmodule
