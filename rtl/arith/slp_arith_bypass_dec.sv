module slp_arith_bypass_dec
  import slp_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   check_i,
    input  logic [RangeW-1:0]      range_i,
    input  logic [RangeW-1:0]      offset_i,
    input  logic [       3:0]      bits_i,
    input  logic [       2:0]      count_i,
    input  logic [      15:0][2:0] commit_i,
    output logic [       3:0]      bins_o,
    output logic [       2:0]      commit_o,
    output logic [RangeW-1:0]      offset_o
);

  `include "slp_assert.svh"

  localparam int unsigned ValueW = RangeW + 4;
  localparam int unsigned DiffW = ValueW + 1;

  // Four bins are the top four quotient bits of (offset, next four bits) / range,
  // so every multiple of the range is compared at once instead of four serial steps.
  logic [ValueW-1:0] dividend;
  logic [15:0][DiffW-1:0] diff;
  logic [15:0] fits;
  logic [3:0] quotient;
  logic [3:0] count_mask;
  logic [3:0] pattern;
  logic [4:1][RangeW-1:0] remainder;

  assign dividend = {offset_i, bits_i};

  for (genvar j = 0; j < 16; j++) begin : g_multiple
    assign diff[j] = {1'b0, dividend} - DiffW'(j * range_i);
    assign fits[j] = !diff[j][DiffW-1];
  end

  // binary search over the monotone fits vector
  always_comb begin
    quotient = '0;
    quotient[3] = fits[8];
    quotient[2] = fits[{quotient[3], 3'b100}];
    quotient[1] = fits[{quotient[3:2], 2'b10}];
    quotient[0] = fits[{quotient[3:1], 1'b1}];
  end

  assign bins_o = {quotient[0], quotient[1], quotient[2], quotient[3]};

  always_comb begin
    count_mask = '0;
    for (int j = 0; j < 4; j++) begin
      count_mask[j] = (3'(j) < count_i);
    end
  end

  assign pattern  = bins_o & count_mask;
  assign commit_o = commit_i[pattern];

  // remainder after k bins, from the difference of the k-bin quotient
  for (genvar k = 1; k <= 4; k++) begin : g_remainder
    logic [3:0] index;
    assign index = quotient & ~4'((1 << (4 - k)) - 1);
    assign remainder[k] = RangeW'(diff[index] >> (4 - k));
  end

  always_comb begin
    case (commit_o)
      3'd1: offset_o = remainder[1];
      3'd2: offset_o = remainder[2];
      3'd3: offset_o = remainder[3];
      3'd4: offset_o = remainder[4];
      default: offset_o = offset_i;
    endcase
  end

  `SLP_ASSERT(bypass_count_range, check_i |-> (count_i >= 3'd1) && (count_i <= 3'd4))
  `SLP_ASSERT(bypass_commit_range, check_i |-> (commit_o >= 3'd1) && (commit_o <= count_i))

endmodule
