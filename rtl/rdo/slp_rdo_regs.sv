module slp_rdo_regs
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pslverr_o,
    output logic [AddrW-1:0] table_base_o,
    output logic [31:0] bus_timeout_o,
    output logic tbl_load_o,
    input logic busy_i,
    input logic tables_valid_i,
    input logic loading_i,
    input logic base_valid_i,
    input logic bus_hang_i,
    input logic tbl_done_i,
    input logic tbl_error_i,
    input slp_rdo_err_ev_t mem_err_i,
    input slp_rdo_err_ev_t port_err_i,
    input slp_rdo_err_ev_t pick_err_i,
    input logic decision_i,
    input logic candidate_i,
    input slp_rdo_bins_t bins_i,
    output logic irq_o
);

  `include "slp_assert.svh"

  localparam int unsigned BaseHiW = AddrW - 32;
  localparam int unsigned CountW = 32;
  localparam int unsigned EventW = 3;

  logic ready_q;
  logic hang_seen_q;
  logic [RdoIrqW-1:0] irq_status_q;
  logic [RdoIrqW-1:0] irq_enable_q;
  logic [31:4] table_base_lo_q;
  logic [BaseHiW-1:0] table_base_hi_q;
  logic [CountW-1:0] bus_timeout_q;
  logic first_valid_q;
  slp_rdo_err_e first_code_q;
  logic [DecTagW-1:0] first_tag_q;
  logic [CountW-1:0] error_count_q;
  logic [CountW-1:0] decision_count_q;
  logic [CountW-1:0] candidate_count_q;
  logic [CountW-1:0] regular_count_q;
  logic [CountW-1:0] bypass_count_q;
  logic [CountW-1:0] term_count_q;
  logic tbl_done_q;
  logic tbl_error_q;
  logic load_refused_q;
  slp_rdo_err_ev_t mem_err_q;
  slp_rdo_err_ev_t port_err_q;
  slp_rdo_err_ev_t pick_err_q;
  logic decision_q;
  logic candidate_q;
  slp_rdo_bins_t bins_q;
  logic count_clear_q;

  logic access;
  logic write;
  logic mapped;
  logic [ApbDataW-1:0] rdata;
  logic ctrl_write;
  logic load_request;
  logic load_refused;
  logic count_clear;
  logic first_clear;
  logic [RdoIrqW-1:0] irq_set;
  logic [RdoIrqW-1:0] irq_clear;
  slp_rdo_err_ev_t table_event;
  slp_rdo_err_ev_t first_event;
  logic [EventW-1:0] error_events;

  // access phase, no wait states
  assign pready_o = ready_q;
  assign access = psel_i && penable_i && ready_q;
  assign write = access && pwrite_i && mapped;

  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    case (paddr_i)
      RdoRegId: rdata = RdoIdValue;
      RdoRegCtrl: rdata = '0;
      RdoRegStatus: begin
        rdata[RdoStatusBusy] = busy_i;
        rdata[RdoStatusTablesValid] = tables_valid_i;
        rdata[RdoStatusTableLoading] = loading_i;
        rdata[RdoStatusBaseValid] = base_valid_i;
        rdata[RdoStatusBusHang] = bus_hang_i;
      end
      RdoRegIrqStatus: rdata = ApbDataW'(irq_status_q);
      RdoRegIrqEnable: rdata = ApbDataW'(irq_enable_q);
      RdoRegTableBaseLo: rdata = {table_base_lo_q, 4'b0};
      RdoRegTableBaseHi: rdata = ApbDataW'(table_base_hi_q);
      RdoRegBusTimeout: rdata = bus_timeout_q;
      RdoRegFirstError: begin
        rdata[7:0] = first_code_q;
        rdata[RdoFirstErrorValid] = first_valid_q;
        rdata[RdoFirstErrorTagLsb+:DecTagW] = first_tag_q;
      end
      RdoRegErrorCount: rdata = error_count_q;
      RdoRegDecisionCount: rdata = decision_count_q;
      RdoRegCandidateCount: rdata = candidate_count_q;
      RdoRegRegularCount: rdata = regular_count_q;
      RdoRegBypassCount: rdata = bypass_count_q;
      RdoRegTermCount: rdata = term_count_q;
      default: mapped = 1'b0;
    endcase
  end

  assign prdata_o = (access && !pwrite_i) ? rdata : '0;
  assign pslverr_o = access && !mapped;

  // commands
  assign ctrl_write = write && (paddr_i == RdoRegCtrl);
  assign load_request = ctrl_write && pwdata_i[RdoCtrlTableLoad];
  assign load_refused = load_request && (busy_i || loading_i || bus_hang_i);
  assign tbl_load_o = load_request && !load_refused;
  assign count_clear = ctrl_write && pwdata_i[RdoCtrlCountClear];
  assign first_clear = write && (paddr_i == RdoRegFirstError) && pwdata_i[RdoFirstErrorValid];

  // events and the counter clear are registered first, so no input path reaches the capture or
  // the counter adders. both move by one cycle and keep their order to each other.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_done_q <= 1'b0;
      tbl_error_q <= 1'b0;
      load_refused_q <= 1'b0;
      mem_err_q <= '0;
      port_err_q <= '0;
      pick_err_q <= '0;
      decision_q <= 1'b0;
      candidate_q <= 1'b0;
      bins_q <= '0;
      count_clear_q <= 1'b0;
    end else begin
      tbl_done_q <= tbl_done_i;
      tbl_error_q <= tbl_error_i;
      load_refused_q <= load_refused;
      mem_err_q <= mem_err_i;
      port_err_q <= port_err_i;
      pick_err_q <= pick_err_i;
      decision_q <= decision_i;
      candidate_q <= candidate_i;
      bins_q <= bins_i;
      count_clear_q <= count_clear;
    end
  end

  // interrupt causes; a set in the cycle of its clear wins
  assign table_event.valid = tbl_error_q || load_refused_q;
  assign table_event.code  = RdoErrTableLoad;
  assign table_event.tag   = '0;

  always_comb begin
    irq_set = '0;
    irq_set[RdoIrqTableDone] = tbl_done_q;
    irq_set[RdoIrqTableError] = table_event.valid;
    irq_set[RdoIrqError] = table_event.valid || mem_err_q.valid || port_err_q.valid ||
        pick_err_q.valid;
    irq_set[RdoIrqBusHang] = bus_hang_i && !hang_seen_q;
  end

  assign irq_clear = (write && (paddr_i == RdoRegIrqStatus)) ? pwdata_i[RdoIrqW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      hang_seen_q <= 1'b0;
      irq_status_q <= '0;
    end else begin
      ready_q <= 1'b1;
      hang_seen_q <= bus_hang_i;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  // writable fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      table_base_lo_q <= '0;
      table_base_hi_q <= '0;
      bus_timeout_q <= BusTimeoutReset;
    end else if (write) begin
      case (paddr_i)
        RdoRegIrqEnable: irq_enable_q <= pwdata_i[RdoIrqW-1:0];
        RdoRegTableBaseLo: table_base_lo_q <= pwdata_i[31:4];
        RdoRegTableBaseHi: table_base_hi_q <= pwdata_i[BaseHiW-1:0];
        RdoRegBusTimeout: bus_timeout_q <= pwdata_i;
        default: ;
      endcase
    end
  end

  // first error, in the order table, memory unit, port, pick
  always_comb begin
    first_event = pick_err_q;
    if (port_err_q.valid) begin
      first_event = port_err_q;
    end
    if (mem_err_q.valid) begin
      first_event = mem_err_q;
    end
    if (table_event.valid) begin
      first_event = table_event;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_code_q  <= RdoOk;
      first_tag_q   <= '0;
    end else if (first_event.valid && (!first_valid_q || first_clear)) begin
      first_valid_q <= 1'b1;
      first_code_q  <= first_event.code;
      first_tag_q   <= first_event.tag;
    end else if (first_clear) begin
      first_valid_q <= 1'b0;
      first_code_q  <= RdoOk;
      first_tag_q   <= '0;
    end
  end

  // counters saturate, and events in the cycle of a clear count after it
  function automatic logic [CountW-1:0] count_next(
      input logic [CountW-1:0] count, input logic clear, input logic [CountW-1:0] increment);
    logic [CountW:0] sum;
    sum = {1'b0, clear ? '0 : count} + {1'b0, increment};
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  assign error_events = EventW'(tbl_error_q) + EventW'(load_refused_q) + EventW'(mem_err_q.valid) +
      EventW'(port_err_q.valid) + EventW'(pick_err_q.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_count_q <= '0;
      decision_count_q <= '0;
      candidate_count_q <= '0;
      regular_count_q <= '0;
      bypass_count_q <= '0;
      term_count_q <= '0;
    end else begin
      error_count_q <= count_next(error_count_q, count_clear_q, CountW'(error_events));
      decision_count_q <= count_next(decision_count_q, count_clear_q, CountW'(decision_q));
      candidate_count_q <= count_next(candidate_count_q, count_clear_q, CountW'(candidate_q));
      regular_count_q <= count_next(regular_count_q, count_clear_q, CountW'(bins_q.regular));
      bypass_count_q <= count_next(bypass_count_q, count_clear_q, CountW'(bins_q.bypass));
      term_count_q <= count_next(term_count_q, count_clear_q, CountW'(bins_q.terminate));
    end
  end

  assign table_base_o = {table_base_hi_q, table_base_lo_q, 4'b0};
  assign bus_timeout_o = bus_timeout_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

  logic [3:0] unused_strb;
  logic [2:0] unused_prot;
  assign unused_strb = pstrb_i;
  assign unused_prot = pprot_i;

  `SLP_ASSERT(no_access_before_ready, !ready_q |-> !write)
  `SLP_ASSERT(load_only_idle, tbl_load_o |-> !busy_i && !loading_i && !bus_hang_i)
  `SLP_ASSERT(hang_sticky, hang_seen_q |-> bus_hang_i)
  `SLP_ASSERT(regular_bins_range, bins_i.regular <= 2'd2)
  `SLP_ASSERT(bypass_bins_range, bins_i.bypass <= 5'(MaxBypassItem))
  `SLP_ASSERT_KNOWN(pready_known, pready_o)
  `SLP_ASSERT_KNOWN(irq_known, irq_o)

endmodule
