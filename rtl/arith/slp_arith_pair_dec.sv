module slp_arith_pair_dec
  import slp_pkg::*;
#(
    localparam int unsigned ViewW = 16,
    localparam int unsigned UsedW = 5
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  check_i,
    input  logic [RangeW-1:0]                     range_i,
    input  logic [RangeW-1:0]                     offset_i,
    input  logic [ ViewW-1:0]                     bits_i,
    input  logic [       3:0][LpsW-1:0]           a_lps_ranges_i,
    input  logic [       1:0][     3:0][LpsW-1:0] b_lps_ranges_i,
    input  logic [       1:0]                     has_b_i,
    output logic                                  a_is_lps_o,
    output logic                                  b_is_lps_o,
    output logic                                  two_bins_o,
    output logic [RangeW-1:0]                     range_o,
    output logic [RangeW-1:0]                     offset_o,
    output logic [ UsedW-1:0]                     used_o
);

  `include "slp_assert.svh"

  // shifts that bring an LPS range back to 256 or more
  function automatic logic [3:0] lps_shift(logic [LpsW-1:0] lps);
    logic [3:0] shift;
    shift = 4'd8;
    for (int i = 0; i < LpsW; i++) begin
      if (lps[i]) begin
        shift = 4'(8 - i);
      end
    end
    return shift;
  endfunction

  // bin A
  logic [LpsW-1:0] a_lps_range;
  logic [RangeW-1:0] a_mps_range;
  logic [RangeW:0] a_diff;
  logic a_is_lps;
  logic a_mps_shift;
  logic [3:0] a_lps_shift;

  // state after bin A, per outcome (0 MPS, 1 LPS)
  logic [1:0][RangeW-1:0] mid_range;
  logic [1:0][RangeW-1:0] mid_offset;
  logic [1:0][3:0] mid_used;
  logic [1:0][ViewW-1:0] mid_bits;

  // bin B on each outcome of bin A
  logic [1:0][LpsW-1:0] b_lps_range;
  logic [1:0][RangeW-1:0] b_mps_range;
  logic [1:0][RangeW:0] b_diff;
  logic [1:0] b_is_lps;
  logic [1:0][RangeW-1:0] b_range;
  logic [1:0][RangeW-1:0] b_offset;
  logic [1:0][UsedW-1:0] b_used;

  assign a_lps_range = a_lps_ranges_i[range_i[7:6]];
  assign a_mps_range = range_i - RangeW'(a_lps_range);
  assign a_diff = {1'b0, offset_i} - {1'b0, a_mps_range};
  assign a_is_lps = !a_diff[RangeW];
  assign a_mps_shift = !a_mps_range[RangeW-1];
  assign a_lps_shift = lps_shift(a_lps_range);

  always_comb begin
    mid_range[0]  = a_mps_shift ? {a_mps_range[RangeW-2:0], 1'b0} : a_mps_range;
    mid_offset[0] = a_mps_shift ? {offset_i[RangeW-2:0], bits_i[ViewW-1]} : offset_i;
    mid_used[0]   = {3'b000, a_mps_shift};
    mid_range[1]  = RangeW'({1'b0, a_lps_range} << a_lps_shift);
    mid_offset[1] = RangeW'(({a_diff[RangeW-1:0], bits_i} << a_lps_shift) >> ViewW);
    mid_used[1]   = a_lps_shift;
    for (int o = 0; o < 2; o++) begin
      mid_bits[o] = bits_i << mid_used[o];
    end
  end

  for (genvar o = 0; o < 2; o++) begin : g_b
    logic b_mps_shift;
    logic [3:0] b_lps_shift;

    assign b_lps_range[o] = b_lps_ranges_i[o][mid_range[o][7:6]];
    assign b_mps_range[o] = mid_range[o] - RangeW'(b_lps_range[o]);
    assign b_diff[o] = {1'b0, mid_offset[o]} - {1'b0, b_mps_range[o]};
    assign b_is_lps[o] = !b_diff[o][RangeW];
    assign b_mps_shift = !b_mps_range[o][RangeW-1];
    assign b_lps_shift = lps_shift(b_lps_range[o]);

    always_comb begin
      if (b_is_lps[o]) begin
        b_range[o]  = RangeW'({1'b0, b_lps_range[o]} << b_lps_shift);
        b_offset[o] = RangeW'(({b_diff[o][RangeW-1:0], mid_bits[o]} << b_lps_shift) >> ViewW);
        b_used[o]   = UsedW'(mid_used[o]) + UsedW'(b_lps_shift);
      end else begin
        b_range[o] = b_mps_shift ? {b_mps_range[o][RangeW-2:0], 1'b0} : b_mps_range[o];
        b_offset[o] = b_mps_shift ? {mid_offset[o][RangeW-2:0], mid_bits[o][ViewW-1]} :
            mid_offset[o];
        b_used[o] = UsedW'(mid_used[o]) + UsedW'(b_mps_shift);
      end
    end
  end

  // outcome select
  always_comb begin
    a_is_lps_o = a_is_lps;
    two_bins_o = has_b_i[a_is_lps];
    b_is_lps_o = b_is_lps[a_is_lps];
    if (two_bins_o) begin
      range_o  = b_range[a_is_lps];
      offset_o = b_offset[a_is_lps];
      used_o   = b_used[a_is_lps];
    end else begin
      range_o  = mid_range[a_is_lps];
      offset_o = mid_offset[a_is_lps];
      used_o   = UsedW'(mid_used[a_is_lps]);
    end
  end

  `SLP_ASSERT(pair_used_bound, check_i |-> used_o <= UsedW'(ViewW))
  `SLP_ASSERT_KNOWN(pair_decision_known, check_i ? a_is_lps_o : 1'b0)

endmodule
