module slp_arith_code_enc
  import slp_pkg::*;
#(
    localparam int unsigned LowW = RangeW + 1,
    localparam int unsigned SymN = 8
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 check_i,
    input  slp_bin_kind_e                        kind_i,
    input  logic          [       4:0]           count_i,
    input  logic          [       3:0]           value_i,
    input  logic          [RangeW-1:0]           range_i,
    input  logic          [  LowW-1:0]           low_i,
    input  logic          [       3:0][LpsW-1:0] a_lps_ranges_i,
    input  logic                                 a_mps_i,
    input  logic          [       3:0][LpsW-1:0] b_lps_ranges_i,
    input  logic                                 b_mps_i,
    output logic          [RangeW-1:0]           range_o,
    output logic          [  LowW-1:0]           low_o,
    output logic          [  SymN-1:0][     1:0] a_symbols_o,
    output logic          [       3:0]           a_symbol_len_o,
    output logic          [  SymN-1:0][     1:0] b_symbols_o,
    output logic          [       3:0]           b_symbol_len_o,
    output logic          [       1:0]           flush_tail_o
);

  `include "slp_assert.svh"

  // symbol codes {resolved, value}: outstanding, resolved 0, resolved 1
  localparam logic [1:0] SymPend = 2'b00;
  localparam logic [1:0] SymZero = 2'b10;
  localparam logic [1:0] SymOne = 2'b11;

  localparam logic [RangeW-1:0] FlushRange = 9'd2;

  function automatic logic [3:0] lps_shift(logic [LpsW-1:0] lps_range);
    logic [3:0] shift;
    shift = 4'd8;
    for (int i = 0; i < LpsW; i++) begin
      if (lps_range[i]) begin
        shift = 4'(8 - i);
      end
    end
    return shift;
  endfunction

  // Step k of a renormalization emits 1 while low bits 9 down to 10-k are all ones,
  // else holds an outstanding bit if bit 9-k is one, else emits 0.
  function automatic logic [SymN-1:0][1:0] renorm_symbols(logic [LowW-1:0] low);
    logic [SymN-1:0][1:0] symbols;
    logic ones;
    ones = 1'b1;
    for (int k = 1; k <= SymN; k++) begin
      ones = ones && low[LowW-k];
      symbols[k-1] = ones ? SymOne : (low[LowW-1-k] ? SymPend : SymZero);
    end
    return symbols;
  endfunction

  // low after n steps: bit 9 keeps the run of ones, the rest shifts up
  function automatic logic [LowW-1:0] renorm_low(logic [LowW-1:0] low, logic [3:0] shift);
    logic [LowW-1:0] shifted;
    logic ones;
    ones = low[LowW-1];
    for (int k = 1; k <= SymN; k++) begin
      if (4'(k) <= shift) begin
        ones = ones && low[LowW-1-k];
      end
    end
    shifted = low << shift;
    shifted[LowW-1] = ones;
    return shifted;
  endfunction

  // one regular bin
  typedef struct packed {
    logic [RangeW-1:0] range;
    logic [LowW-1:0] low;
    logic [SymN-1:0][1:0] symbols;
    logic [3:0] len;
  } step_t;

  function automatic step_t regular_bin(logic [RangeW-1:0] range, logic [LowW-1:0] low,
                                        logic [3:0][LpsW-1:0] lps_ranges, logic mps, logic bin);
    step_t step;
    logic [LpsW-1:0] lps_range;
    logic [RangeW-1:0] mps_range;
    logic [LowW-1:0] coded_low;
    logic [RangeW-1:0] coded_range;
    lps_range = lps_ranges[range[7:6]];
    mps_range = range - RangeW'(lps_range);
    if (bin != mps) begin
      coded_low = low + LowW'(mps_range);
      coded_range = RangeW'(lps_range);
      step.len = lps_shift(lps_range);
    end else begin
      coded_low = low;
      coded_range = mps_range;
      step.len = {3'b000, !mps_range[RangeW-1]};
    end
    step.range = coded_range << step.len;
    step.low = renorm_low(coded_low, step.len);
    step.symbols = renorm_symbols(coded_low);
    return step;
  endfunction

  step_t step_a;
  step_t step_b;

  assign step_a = regular_bin(range_i, low_i, a_lps_ranges_i, a_mps_i, value_i[0]);
  assign step_b = regular_bin(step_a.range, step_a.low, b_lps_ranges_i, b_mps_i, value_i[1]);

  // Bypass bins use partial sums s(i) = low * 2^i + range * (first i bins); with
  // q(i) = s(i) / 512 the removed multiples t(i) = min(q(i), 2 t(i-1) + 2) give
  // each step's symbol as t(i) - 2 t(i-1), so the four steps need no serial adds.
  localparam int unsigned SumW = LowW + 4;
  localparam int unsigned QuotW = SumW - 9;

  logic [4:1][SumW-1:0] bypass_sum;
  logic [4:0][QuotW-1:0] bypass_removed;
  logic [3:0][1:0] bypass_symbols;
  logic [LowW-1:0] bypass_low;

  assign bypass_removed[0] = '0;

  for (genvar i = 1; i <= 4; i++) begin : g_bypass
    logic [3:0] prefix;
    logic [QuotW-1:0] quotient;
    logic [QuotW-1:0] cap;
    logic [QuotW-1:0] symbol_code;

    for (genvar j = 0; j < 4; j++) begin : g_prefix
      if (j < i) begin : g_bin
        assign prefix[j] = value_i[i-1-j];
      end else begin : g_none
        assign prefix[j] = 1'b0;
      end
    end

    assign bypass_sum[i] = (SumW'(low_i) << i) + SumW'(range_i) * SumW'(prefix);
    assign quotient = QuotW'(bypass_sum[i] >> 9);
    assign cap = (bypass_removed[i-1] << 1) + QuotW'(2);
    assign bypass_removed[i] = (quotient < cap) ? quotient : cap;
    assign symbol_code = bypass_removed[i] - (bypass_removed[i-1] << 1);
    assign bypass_symbols[i-1] = (symbol_code == '0) ? SymZero :
        (symbol_code == QuotW'(1)) ? SymPend : SymOne;
  end

  always_comb begin
    bypass_low = '0;
    for (int i = 1; i <= 4; i++) begin
      if (count_i == 5'(i)) begin
        bypass_low = LowW'(bypass_sum[i] - (SumW'(bypass_removed[i]) << 9));
      end
    end
  end

  // terminate bin, with the flush when it is 1
  logic [RangeW-1:0] term_range;
  logic [LowW-1:0] flush_low;
  logic [LowW-1:0] flush_renorm;
  logic term_shift;

  assign term_range = range_i - FlushRange;
  assign term_shift = !term_range[RangeW-1];
  assign flush_low = low_i + LowW'(term_range);
  assign flush_renorm = renorm_low(flush_low, 4'd7);

  // outcome per kind
  always_comb begin
    range_o = range_i;
    low_o = low_i;
    a_symbols_o = '0;
    a_symbol_len_o = '0;
    b_symbols_o = '0;
    b_symbol_len_o = '0;
    flush_tail_o = '0;
    case (kind_i)
      BinRegular: begin
        range_o = step_a.range;
        low_o = step_a.low;
        a_symbols_o = step_a.symbols;
        a_symbol_len_o = step_a.len;
        if (count_i == 5'd2) begin
          range_o = step_b.range;
          low_o = step_b.low;
          b_symbols_o = step_b.symbols;
          b_symbol_len_o = step_b.len;
        end
      end
      BinBypass: begin
        low_o = bypass_low;
        a_symbols_o[3:0] = bypass_symbols;
        a_symbol_len_o = count_i[3:0];
      end
      BinTerminate: begin
        if (value_i[0]) begin
          // range 2 renormalizes in seven steps, then PutBit and two written bits
          range_o = FlushRange << 7;
          low_o = '0;
          a_symbols_o = renorm_symbols(flush_low);
          a_symbols_o[SymN-1] = flush_renorm[LowW-1] ? SymOne : SymZero;
          a_symbol_len_o = 4'd8;
          flush_tail_o = {flush_renorm[LowW-2], 1'b1};
        end else begin
          range_o = term_shift ? {term_range[RangeW-2:0], 1'b0} : term_range;
          low_o = renorm_low(low_i, {3'b000, term_shift});
          a_symbols_o = renorm_symbols(low_i);
          a_symbol_len_o = {3'b000, term_shift};
        end
      end
      default: ;
    endcase
  end

  `SLP_ASSERT(code_low_bound,
              check_i && (kind_i != BinRaw) |-> 32'(low_i) + 32'(range_i) <= 32'd1024)
  `SLP_ASSERT(code_bypass_count,
              check_i && (kind_i == BinBypass) |-> (count_i >= 5'd1) && (count_i <= 5'd4))
  `SLP_ASSERT(code_regular_count,
              check_i && (kind_i == BinRegular) |-> (count_i == 5'd1) || (count_i == 5'd2))

endmodule
