module slp_port_check
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input slp_syn_req_t req_i,
    input logic hevc_i,
    input logic unit_seen_i,
    output logic bad_o,
    output logic bin_o,
    output logic [4:0] bin_total_o
);

  `include "slp_assert.svh"

  // fields that no check reads
  logic unused_fields;

  assign unused_fields = ^req_i;

  // field ranges of the operation
  always_comb begin
    bad_o = 1'b0;
    if (req_i.op > SynAbort) begin
      bad_o = 1'b1;
    end else if (req_i.op == SynResidual) begin
      bad_o = resid_out_of_range(req_i.resid, hevc_i, unit_seen_i);
    end else if (req_i.op == SynBypass) begin
      bad_o = (req_i.count == 5'd0) || (req_i.count > 5'd16);
    end else if (req_i.op == SynRaw) begin
      bad_o = (req_i.count > 5'd16);
    end else if (req_i.op == SynTerminate) begin
      bad_o = !(req_i.term inside {TermEndOfSlice, TermPcm, TermMustEnd});
    end
  end

  // engine bins of the request
  assign bin_o = req_i.op inside {SynRegular, SynBypass, SynTerminate, SynRaw};
  assign bin_total_o = (req_i.op == SynBypass) ? req_i.count : 5'd1;

  `SLP_ASSERT(result_known, valid_i |-> !$isunknown({bad_o, bin_o, bin_total_o}))

endmodule
