module slp_rdo_props
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input slp_rdo_req_t req_i,
    input logic req_valid_i,
    input logic req_ready_o,
    input slp_rdo_rsp_t rsp_o,
    input logic rsp_valid_o,
    input logic rsp_ready_i,
    input slp_rdo_group_t group,
    input logic group_valid,
    input logic group_ready,
    input slp_rdo_mark_t mark,
    input logic mark_valid,
    input logic mark_ready,
    input slp_rdo_wr_t [1:0] state_wr,
    input logic claim,
    input logic [OverlayW-1:0] claim_overlay,
    input slp_rdo_store_cmd_t store_cmd,
    input logic store_cmd_valid,
    input slp_rdo_base_beat_t base_wr,
    input logic base_wr_valid,
    input logic compare_valid,
    input slp_rdo_mark_e compare_kind,
    input logic [OverlayW-1:0] compare_overlay,
    input logic best_valid,
    input logic [OverlayW-1:0] best_overlay,
    input logic row_valid,
    input slp_rdo_group_t row_group,
    input logic [1:0] row_writes,
    input logic [1:0][StateW-1:0] row_state,
    input logic cost_valid,
    input logic sum_valid
);

  localparam int unsigned OwedDepth = 64;
  localparam int unsigned OwedW = $clog2(OwedDepth);

  logic group_take;
  logic merge;
  logic in_pipe;

  assign group_take = group_valid && group_ready;
  assign merge = store_cmd_valid && store_cmd.merge;
  assign in_pipe = row_valid || cost_valid || sum_valid;

  // roles: candidates not yet compared hold their overlay, the best of the decision holds its own
  int unsigned users_q[NumOverlays];
  int unsigned in_flight_q[NumOverlays];
  int unsigned last_groups_q;
  int unsigned cand_marks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int o = 0; o < NumOverlays; o++) begin
        users_q[o] <= 0;
        in_flight_q[o] <= 0;
      end
      last_groups_q <= 0;
      cand_marks_q  <= 0;
    end else begin
      for (int o = 0; o < NumOverlays; o++) begin
        users_q[o] <= users_q[o] + 32'(claim && (claim_overlay == OverlayW'(o))) -
            32'(compare_valid && (compare_kind == MarkCandEnd) &&
                (compare_overlay == OverlayW'(o)));
        in_flight_q[o] <= in_flight_q[o] +
            32'(group_take && group.has_bins && (group.bin.kind == BinRegular) &&
                (group.overlay == OverlayW'(o))) -
            32'(state_wr[0].valid && (state_wr[0].overlay == OverlayW'(o)));
      end
      last_groups_q <= last_groups_q + 32'(group_take && group.last);
      cand_marks_q  <= cand_marks_q + 32'(mark_valid && mark_ready && (mark.kind == MarkCandEnd));
    end
  end

  for (genvar o = 0; o < NumOverlays; o++) begin : g_overlay
    overlay_one_role :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     users_q[o] + 32'(best_valid && (best_overlay == OverlayW'(o))) <= 1)
    else $error("%m: overlay_one_role");

    clear_only_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     store_cmd_valid && store_cmd.clear[o] |->
                     users_q[o] == 0 && !(best_valid && (best_overlay == OverlayW'(o))) &&
                     in_flight_q[o] == 0)
    else $error("%m: clear_only_free");

    claim_no_late_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     claim && (claim_overlay == OverlayW'(o)) |-> in_flight_q[o] == 0)
    else $error("%m: claim_no_late_write");
  end

  for (genvar k = 0; k < 2; k++) begin : g_write
    write_to_held_overlay :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state_wr[k].valid |-> users_q[state_wr[k].overlay] == 1)
    else $error("%m: write_to_held_overlay");
  end

  // the base and every overlay as the writes, clears and merges leave them
  logic [StateW-1:0] base_q[NumCtx];
  logic [NumCtx-1:0] base_known_q;
  logic [StateW-1:0] over_q[NumOverlays][NumCtx];
  logic [NumCtx-1:0] over_known_q[NumOverlays];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_known_q <= '0;
      for (int o = 0; o < NumOverlays; o++) begin
        over_known_q[o] <= '0;
      end
    end else begin
      if (base_wr_valid) begin
        for (int i = 0; i < StatesPerBeat; i++) begin
          base_q[StatesPerBeat*base_wr.index+i] <= base_wr.states[i];
          base_known_q[StatesPerBeat*base_wr.index+i] <= 1'b1;
        end
      end else if (merge) begin
        for (int e = 0; e < NumCtx; e++) begin
          if (over_known_q[store_cmd.merge_overlay][e]) begin
            base_q[e] <= over_q[store_cmd.merge_overlay][e];
          end
        end
      end
      for (int o = 0; o < NumOverlays; o++) begin
        if (store_cmd_valid && store_cmd.clear[o]) begin
          over_known_q[o] <= '0;
        end else begin
          for (int k = 0; k < 2; k++) begin
            if (state_wr[k].valid && (state_wr[k].overlay == OverlayW'(o))) begin
              over_q[o][state_wr[k].addr] <= state_wr[k].state;
              over_known_q[o][state_wr[k].addr] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // the state a group in the row stage must see: a write of this cycle, its own overlay or the base
  logic [1:0] row_known;
  logic [1:0][StateW-1:0] row_expected;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [CtxW-1:0] ctx;
      logic [OverlayW-1:0] overlay;
      ctx = row_group.bin.ctx[k];
      overlay = row_group.overlay;
      row_known[k] = base_known_q[ctx];
      row_expected[k] = base_q[ctx];
      if (over_known_q[overlay][ctx]) begin
        row_known[k] = 1'b1;
        row_expected[k] = over_q[overlay][ctx];
      end
      for (int j = 0; j < 2; j++) begin
        if (state_wr[j].valid && (state_wr[j].overlay == overlay) && (state_wr[j].addr == ctx)) begin
          row_known[k] = 1'b1;
          row_expected[k] = state_wr[j].state;
        end
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_read
    read_own_overlay_or_base :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     row_valid && row_writes[k] && row_known[k] |-> row_state[k] == row_expected[k])
    else $error("%m: read_own_overlay_or_base");
  end

  merge_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge |-> !group_take && !in_pipe)
  else $error("%m: merge_alone");

  // results owed in request order, from the framing of the interface specification
  typedef struct packed {
    slp_rdo_rsp_e kind;
    logic [DecTagW-1:0] tag;
    logic [CandIdxW-1:0] index;
  } owed_t;

  owed_t owed_q[OwedDepth];
  logic [OwedW:0] head_q;
  logic [OwedW:0] tail_q;
  logic closed_q;
  logic dec_open_q;
  logic cand_open_q;
  logic [8:0] cand_count_q;
  logic [DecTagW-1:0] tag_q;
  logic req_take;
  logic rsp_take;
  owed_t head;

  assign req_take = req_valid_i && req_ready_o;
  assign rsp_take = rsp_valid_o && rsp_ready_i;
  assign head = owed_q[head_q[OwedW-1:0]];

  // The port closes an open candidate or decision before it takes the item that closes it,
  // and a setup or save waits for those results to be taken, so the closes count from the
  // item's first cycle on the stream and its own result from its take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      closed_q <= 1'b0;
      dec_open_q <= 1'b0;
      cand_open_q <= 1'b0;
      cand_count_q <= '0;
      tag_q <= '0;
    end else begin
      logic [OwedW:0] tail;
      logic [DecTagW-1:0] tag;
      logic dec_open;
      logic cand_open;
      logic [8:0] cand_count;
      slp_rdo_dec_t dec;
      tail = tail_q;
      tag = tag_q;
      dec_open = dec_open_q;
      cand_open = cand_open_q;
      cand_count = cand_count_q;
      dec = slp_rdo_dec_t'(req_i.data);

      if (req_valid_i && !closed_q) begin
        closed_q <= 1'b1;
        if (cand_open && (req_i.op inside {ItemSetup, ItemSave, ItemDecBegin, ItemCandBegin,
                                           ItemCandEnd, ItemDecEnd})) begin
          owed_q[tail[OwedW-1:0]] <= '{RspCandidate, tag, CandIdxW'(cand_count - 1'b1)};
          tail = tail + 1'b1;
          cand_open = 1'b0;
        end
        if (dec_open && (req_i.op inside {ItemSetup, ItemSave, ItemDecBegin, ItemDecEnd})) begin
          owed_q[tail[OwedW-1:0]] <= '{RspDecision, tag, '0};
          tail = tail + 1'b1;
          dec_open = 1'b0;
        end
      end

      if (req_take) begin
        closed_q <= 1'b0;
        if (req_i.op inside {ItemSetup, ItemSave}) begin
          owed_q[tail[OwedW-1:0]] <= '{(req_i.op == ItemSave) ? RspSave : RspSetup, '0, '0};
          tail = tail + 1'b1;
        end
        if (req_i.op == ItemDecBegin) begin
          dec_open = 1'b1;
          cand_count = '0;
          tag = dec.tag;
        end
        if (req_i.op == ItemCandBegin && dec_open && (cand_count != 9'(MaxCandidates))) begin
          cand_open = 1'b1;
          cand_count = cand_count + 1'b1;
        end
      end

      tail_q <= tail;
      tag_q <= tag;
      dec_open_q <= dec_open;
      cand_open_q <= cand_open;
      cand_count_q <= cand_count;
      head_q <= head_q + (OwedW + 1)'(rsp_take);
    end
  end

  result_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> head_q != tail_q)
  else $error("%m: result_owed");

  result_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_take |-> rsp_o.kind == head.kind && rsp_o.tag == head.tag &&
                   (rsp_o.kind != RspCandidate || rsp_o.index == head.index))
  else $error("%m: result_in_order");

  owed_in_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q - head_q <= (OwedW + 1)'(OwedDepth - 3))
  else $error("%m: owed_in_depth");

  // port contracts the proof assumes
  cand_mark_before_last_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_take && group.last |->
                   cand_marks_q + 32'(mark_valid && mark_ready && (mark.kind == MarkCandEnd)) >
                   last_groups_q)
  else $error("%m: cand_mark_before_last_group");

  group_on_held_overlay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_take |-> users_q[group.overlay] == 1)
  else $error("%m: group_on_held_overlay");

  base_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) base_wr_valid |-> !group_take && !in_pipe)
  else $error("%m: base_write_alone");

endmodule

`ifndef SLP_GATES
bind slp_rdo slp_rdo_props u_rdo_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .req_i          (req_i),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready_o),
    .rsp_o          (rsp_o),
    .rsp_valid_o    (rsp_valid_o),
    .rsp_ready_i    (rsp_ready_i),
    .group          (group),
    .group_valid    (group_valid),
    .group_ready    (group_ready),
    .mark           (mark),
    .mark_valid     (mark_valid),
    .mark_ready     (mark_ready),
    .state_wr       (state_wr),
    .claim          (claim),
    .claim_overlay  (claim_overlay),
    .store_cmd      (store_cmd),
    .store_cmd_valid(store_cmd_valid),
    .base_wr        (base_wr),
    .base_wr_valid  (base_wr_valid),
    .compare_valid  (u_pick.cost_valid_q),
    .compare_kind   (u_pick.cost_q.item.kind),
    .compare_overlay(u_pick.cost_q.item.overlay),
    .best_valid     (u_pick.best_valid_q),
    .best_overlay   (u_pick.best_overlay_q),
    .row_valid      (u_cost.row_valid_q),
    .row_group      (u_cost.row_group_q),
    .row_writes     (u_cost.row_writes_q),
    .row_state      (u_cost.row_state),
    .cost_valid     (u_cost.cost_valid_q),
    .sum_valid      (u_cost.sum_valid_q)
);
`endif
