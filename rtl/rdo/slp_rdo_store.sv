module slp_rdo_store
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  slp_rdo_rd_t        [              1:0]             rd_i,
    output logic               [              1:0][StateW-1:0] rd_state_o,
    input  slp_rdo_wr_t        [              1:0]             wr_i,
    output logic                                               claim_ready_o,
    output logic               [     OverlayW-1:0]             claim_overlay_o,
    input  logic                                               claim_i,
    output logic               [  NumOverlays-1:0]             claimed_o,
    input  slp_rdo_store_cmd_t                                 store_cmd_i,
    input  logic                                               store_cmd_valid_i,
    input  slp_rdo_base_beat_t                                 base_wr_i,
    input  logic                                               base_wr_valid_i,
    input  logic               [     SetBeatW-1:0]             base_rd_index_i,
    output logic               [StatesPerBeat-1:0][StateW-1:0] base_rd_o
);

  `include "slp_assert.svh"

  // state arrays are data only; the valid bits and claims carry the reset
  logic [NumCtx-1:0][StateW-1:0] base_q;
  logic [NumOverlays-1:0][NumCtx-1:0][StateW-1:0] overlay_q;
  logic [NumOverlays-1:0][NumCtx-1:0] valid_q;
  logic [NumOverlays-1:0] claimed_q;
  logic [1:0][StateW-1:0] rd_state_q;

  logic merge;
  logic [NumOverlays-1:0] clear;
  logic [NumOverlays-1:0] claim;
  logic [NumOverlays-1:0] merge_select;
  logic [NumCtx-1:0][StateW-1:0] merge_states;
  logic [NumCtx-1:0] merge_valid;

  assign merge = store_cmd_valid_i && store_cmd_i.merge;
  assign clear = store_cmd_valid_i ? store_cmd_i.clear : '0;

  // claims
  always_comb begin
    claim_overlay_o = '0;
    for (int o = NumOverlays - 1; o >= 0; o--) begin
      if (!claimed_q[o]) begin
        claim_overlay_o = OverlayW'(o);
      end
    end
  end

  assign claim_ready_o = !(&claimed_q);
  assign claim = (claim_i && claim_ready_o) ? (NumOverlays'(1) << claim_overlay_o) : '0;
  assign claimed_o = claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      claimed_q <= (claimed_q & ~clear) | claim;
    end
  end

  // overlay writes and clears
  for (genvar o = 0; o < NumOverlays; o++) begin : g_overlay
    logic [1:0] to_overlay;

    assign to_overlay[0] = wr_i[0].valid && (wr_i[0].overlay == OverlayW'(o));
    assign to_overlay[1] = wr_i[1].valid && (wr_i[1].overlay == OverlayW'(o));

    for (genvar e = 0; e < NumCtx; e++) begin : g_entry
      logic write_first;
      logic write_second;

      assign write_first  = to_overlay[0] && (wr_i[0].addr == CtxW'(e));
      assign write_second = to_overlay[1] && (wr_i[1].addr == CtxW'(e));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[o][e] <= 1'b0;
        end else if (clear[o]) begin
          valid_q[o][e] <= 1'b0;
        end else if (write_first || write_second) begin
          valid_q[o][e] <= 1'b1;
        end
      end

      always_ff @(posedge clk_i) begin
        if (write_second) begin
          overlay_q[o][e] <= wr_i[1].state;
        end else if (write_first) begin
          overlay_q[o][e] <= wr_i[0].state;
        end
      end
    end
  end

  // merge source
  always_comb begin
    merge_states = '0;
    merge_valid  = '0;
    for (int o = 0; o < NumOverlays; o++) begin
      merge_select[o] = (store_cmd_i.merge_overlay == OverlayW'(o));
      if (merge_select[o]) begin
        merge_states = overlay_q[o];
        merge_valid  = valid_q[o];
      end
    end
  end

  // base: beats from memory, or the merge
  for (genvar e = 0; e < NumCtx; e++) begin : g_base
    localparam int unsigned Beat = e / StatesPerBeat;
    localparam int unsigned Lane = e % StatesPerBeat;

    always_ff @(posedge clk_i) begin
      if (base_wr_valid_i && (base_wr_i.index == SetBeatW'(Beat))) begin
        base_q[e] <= base_wr_i.states[Lane];
      end else if (merge && merge_valid[e]) begin
        base_q[e] <= merge_states[e];
      end
    end
  end

  // Reads are registered, so a state is seen in the cycle after its address, as it stood
  // before the writes of the address cycle.
  for (genvar k = 0; k < 2; k++) begin : g_read
    logic [StateW-1:0] base_state;
    logic [StateW-1:0] overlay_state;
    logic overlay_valid;

    assign base_state = base_q[rd_i[k].addr];

    always_comb begin
      overlay_state = '0;
      overlay_valid = 1'b0;
      for (int o = 0; o < NumOverlays; o++) begin
        if (rd_i[k].overlay == OverlayW'(o)) begin
          overlay_state = overlay_q[o][rd_i[k].addr];
          overlay_valid = valid_q[o][rd_i[k].addr];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_i[k].valid) begin
        rd_state_q[k] <= overlay_valid ? overlay_state : base_state;
      end
    end
  end

  assign rd_state_o = rd_state_q;

  // base beats for the memory unit
  logic [SetBeats-1:0][StatesPerBeat-1:0][StateW-1:0] base_beats;

  assign base_beats = base_q;
  assign base_rd_o  = base_beats[base_rd_index_i];

  `SLP_ASSERT(claim_only_free, claim_i |-> claim_ready_o && (valid_q[claim_overlay_o] == '0))
  `SLP_ASSERT(
      write_overlay_range,
      wr_i[0].valid || wr_i[1].valid |-> (!wr_i[0].valid || (wr_i[0].overlay < OverlayW'(NumOverlays))) && (!wr_i[1].valid || (wr_i[1].overlay < OverlayW'(NumOverlays))))
  `SLP_ASSERT(write_first_claimed,
              wr_i[0].valid |-> claimed_q[wr_i[0].overlay] && !clear[wr_i[0].overlay])
  `SLP_ASSERT(write_second_claimed,
              wr_i[1].valid |-> claimed_q[wr_i[1].overlay] && !clear[wr_i[1].overlay])
  `SLP_ASSERT(
      write_one_context,
      wr_i[0].valid && wr_i[1].valid && (wr_i[0].overlay == wr_i[1].overlay) |-> wr_i[0].addr != wr_i[1].addr)
  `SLP_ASSERT(
      read_claimed_first,
      rd_i[0].valid |-> (rd_i[0].overlay < OverlayW'(NumOverlays)) && (claimed_q[rd_i[0].overlay] || (claim_i && (claim_overlay_o == rd_i[0].overlay))))
  `SLP_ASSERT(
      read_claimed_second,
      rd_i[1].valid |-> (rd_i[1].overlay < OverlayW'(NumOverlays)) && (claimed_q[rd_i[1].overlay] || (claim_i && (claim_overlay_o == rd_i[1].overlay))))
  `SLP_ASSERT(
      merge_overlay_claimed,
      merge |-> (store_cmd_i.merge_overlay < OverlayW'(NumOverlays)) && claimed_q[store_cmd_i.merge_overlay])
  `SLP_ASSERT(merge_no_access,
              merge |-> !wr_i[0].valid && !wr_i[1].valid && !rd_i[0].valid && !rd_i[1].valid)
  `SLP_ASSERT(base_write_not_in_merge, base_wr_valid_i |-> !merge)
  `SLP_ASSERT_KNOWN(claimed_known, claimed_q)

  for (genvar o = 0; o < NumOverlays; o++) begin : g_check
    `SLP_ASSERT(unclaimed_clear, !claimed_q[o] |-> (valid_q[o] == '0))
    // the next decision may claim before the merge, but its groups wait for it
    `SLP_ASSERT(merge_alone, merge && !merge_select[o] |-> (valid_q[o] == '0))
  end

endmodule
