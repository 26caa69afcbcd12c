module slp_ctx_bank
  import slp_pkg::*;
#(
    localparam int unsigned Groups = NumCtx / InitStatesPerCycle,
    localparam int unsigned GroupW = $clog2(Groups)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  slp_ctx_wr_t [                   1:0]             wr_i,
    input  logic                                             group_valid_i,
    input  logic        [            GroupW-1:0]             group_i,
    input  logic        [InitStatesPerCycle-1:0][StateW-1:0] group_states_i,
    input  logic                                             load_i,
    input  logic        [            NumCtx-1:0][StateW-1:0] load_states_i,
    output logic        [            NumCtx-1:0][StateW-1:0] states_o
);

  `include "slp_assert.svh"

  logic [NumCtx-1:0][StateW-1:0] states_q;
  logic [NumCtx-1:0][StateW-1:0] states_d;

  // per-entry write select, a whole-bank load overrides every write
  for (genvar e = 0; e < NumCtx; e++) begin : g_entry
    localparam int unsigned Group = e / InitStatesPerCycle;
    localparam int unsigned Lane = e % InitStatesPerCycle;

    always_comb begin
      states_d[e] = states_q[e];
      if (load_i) begin
        states_d[e] = load_states_i[e];
      end else if (wr_i[1].valid && (wr_i[1].addr == CtxW'(e))) begin
        states_d[e] = wr_i[1].state;
      end else if (wr_i[0].valid && (wr_i[0].addr == CtxW'(e))) begin
        states_d[e] = wr_i[0].state;
      end else if (group_valid_i && (group_i == GroupW'(Group))) begin
        states_d[e] = group_states_i[Lane];
      end
    end
  end

  // state storage is data only, so it is not reset
  always_ff @(posedge clk_i) begin
    states_q <= states_d;
  end

  assign states_o = states_q;

  `SLP_ASSERT(no_group_write_with_load, !(load_i && group_valid_i))

endmodule
