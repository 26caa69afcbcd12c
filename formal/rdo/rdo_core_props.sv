module rdo_core_props
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] action_i,
    input slp_enc_bin_t bin_i,
    input logic has_bins_i,
    input logic [DecTagW-1:0] tag_i,
    input logic [LambdaW-1:0] lambda_i,
    input logic commit_i,
    input logic [DistW-1:0] distortion_i,
    input slp_rdo_err_e status_i,
    input logic save_i,
    input slp_rdo_rsp_t mem_rsp_i,
    input logic mem_answer_i,
    input slp_rdo_base_beat_t base_wr_i,
    input logic base_wr_valid_i,
    input logic rsp_ready_i,
    input logic [CtxW-1:0] watch_ctx_i,
    input logic [3:0] watch_num_i
);

  localparam int unsigned MarkDepth = 2;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned MaxDecisions = 2;

  typedef enum logic [2:0] {
    ActNone,
    ActDecBegin,
    ActCandBegin,
    ActGroup,
    ActCandEnd,
    ActDecEnd,
    ActCommand
  } action_e;

  // units
  slp_rdo_group_t group;
  logic group_valid;
  logic group_ready;
  slp_rdo_rd_t [1:0] state_rd;
  logic [1:0][StateW-1:0] state_rd_data;
  slp_rdo_wr_t [1:0] state_wr;
  slp_rdo_rate_t rate;
  logic rate_valid;
  logic rate_ready;
  slp_rdo_bins_t costed_bins;
  logic cost_idle;
  logic tables_valid;
  logic tbl_busy;
  logic claim_ready;
  logic [OverlayW-1:0] claim_overlay;
  logic claim;
  logic [NumOverlays-1:0] claimed;
  slp_rdo_store_cmd_t store_cmd;
  logic store_cmd_valid;
  logic [StatesPerBeat-1:0][StateW-1:0] base_rd;
  slp_rdo_mark_t mark;
  logic mark_valid;
  logic mark_ready;
  logic dec_done;
  slp_rdo_rsp_t mem_rsp;
  logic mem_rsp_valid;
  logic mem_rsp_ready;
  logic mem_pending;
  slp_rdo_rsp_t rsp;
  logic rsp_valid;
  slp_rdo_err_ev_t pick_err;
  logic cand_sent;
  logic dec_sent;
  logic pick_idle;
  logic base_write;

  slp_rdo_cost u_cost (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tbl_start_i     (1'b0),
      .tbl_beat_i      ('0),
      .tbl_beat_valid_i(1'b0),
      .tbl_end_i       (1'b0),
      .tbl_ok_i        (1'b0),
      .tables_valid_o  (tables_valid),
      .tbl_busy_o      (tbl_busy),
      .group_i         (group),
      .group_valid_i   (group_valid),
      .group_ready_o   (group_ready),
      .rd_o            (state_rd),
      .rd_state_i      (state_rd_data),
      .wr_o            (state_wr),
      .rate_o          (rate),
      .rate_valid_o    (rate_valid),
      .rate_ready_i    (rate_ready),
      .bins_o          (costed_bins),
      .idle_o          (cost_idle)
  );

  slp_rdo_store u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_i             (state_rd),
      .rd_state_o       (state_rd_data),
      .wr_i             (state_wr),
      .claim_ready_o    (claim_ready),
      .claim_overlay_o  (claim_overlay),
      .claim_i          (claim),
      .claimed_o        (claimed),
      .store_cmd_i      (store_cmd),
      .store_cmd_valid_i(store_cmd_valid),
      .base_wr_i        (base_wr_i),
      .base_wr_valid_i  (base_write),
      .base_rd_index_i  ('0),
      .base_rd_o        (base_rd)
  );

  slp_rdo_pick #(
      .MarkDepth(MarkDepth),
      .OutDepth (OutDepth)
  ) u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mark_i           (mark),
      .mark_valid_i     (mark_valid),
      .mark_ready_o     (mark_ready),
      .rate_i           (rate),
      .rate_valid_i     (rate_valid),
      .rate_ready_o     (rate_ready),
      .store_cmd_o      (store_cmd),
      .store_cmd_valid_o(store_cmd_valid),
      .dec_done_o       (dec_done),
      .mem_rsp_i        (mem_rsp),
      .mem_rsp_valid_i  (mem_rsp_valid),
      .mem_rsp_ready_o  (mem_rsp_ready),
      .mem_rsp_pending_i(mem_pending),
      .rsp_o            (rsp),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready_i),
      .err_o            (pick_err),
      .cand_sent_o      (cand_sent),
      .dec_sent_o       (dec_sent),
      .idle_o           (pick_idle)
  );

  // start in reset; the watched context and result number stay constant
  logic first_cycle_q = 1'b1;
  logic [CtxW-1:0] watch_ctx_q;
  logic [3:0] watch_num_q;

  // The read check uses contexts 0 and 1 only, so the store's other entries drop out of the
  // proof. Every entry is built from the same generate body, so the result holds for any pair.
`ifdef RDO_READS
  logic [CtxW-1:0] watch_ctx;

  assign watch_ctx = CtxW'(watch_ctx_i[0]);
`else
  logic [CtxW-1:0] watch_ctx;

  assign watch_ctx = watch_ctx_i;
`endif

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    watch_ctx_q   <= watch_ctx;
    watch_num_q   <= watch_num_i;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_ctx == watch_ctx_q);
      assume (watch_num_i == watch_num_q);
    end
  end

  // abstract request port: framing, claims, groups and marks as the port contract gives them
  logic dec_open_q;
  logic cand_open_q;
  logic last_pending_q;
  logic [OverlayW-1:0] last_overlay_q;
  logic first_group_q;
  logic dec_commit_q;
  logic [DecTagW-1:0] dec_tag_q;
  logic [CandIdxW-1:0] cand_index_q;
  logic [OverlayW-1:0] cand_overlay_q;
  logic group_valid_q;
  slp_rdo_group_t group_q;
  logic mark_valid_q;
  slp_rdo_mark_t mark_q;
  logic [1:0] dec_owed_q;
  logic [MaxDecisions-1:0] dec_commit_fifo_q;
  logic mem_pending_q;
  logic mem_setup_q;
  logic mem_rsp_valid_q;
  slp_rdo_rsp_t mem_rsp_q;
  logic [3:0] pushed_q;
  logic [3:0] popped_q;

  action_e action;
  logic group_take;
  logic mark_take;
  logic rsp_take;
  logic own_take;
  logic commit_owed;
  logic do_dec_begin;
  logic do_cand_begin;
  logic do_group;
  logic do_last_group;
  logic do_cand_end;
  logic do_dec_end;
  logic do_command;
  logic group_free;
  logic mark_free;

  assign action = action_e'(action_i);
  assign group_take = group_valid && group_ready;
  assign mark_take = mark_valid && mark_ready;
  assign rsp_take = rsp_valid && rsp_ready_i;
  assign own_take = rsp_take && !mem_rsp_valid;

  // a committing decision whose store commands are not yet applied holds the next first group
  always_comb begin
    commit_owed = 1'b0;
    for (int d = 0; d < MaxDecisions; d++) begin
      if (32'(dec_owed_q) > d && dec_commit_fifo_q[d]) begin
        commit_owed = 1'b1;
      end
    end
  end

  // A candidate end leaves the candidate's last group owed, and the next candidate may claim
  // its overlay meanwhile. The last group is offered once the end mark is taken, and the next
  // candidate's first group may follow it in the next cycle.
  assign group_free = !group_valid_q || group_take;
  assign mark_free = !mark_valid_q || mark_take;
  assign do_dec_begin = (action == ActDecBegin) && !dec_open_q && mark_free && !group_valid_q &&
      !(mem_pending_q && mem_setup_q);
  assign do_cand_begin = (action == ActCandBegin) && dec_open_q && !cand_open_q && claim_ready;
  assign do_group = (action == ActGroup) && cand_open_q && !last_pending_q && group_free &&
      !(first_group_q && commit_owed);
  assign do_last_group = last_pending_q && mark_free && group_free &&
      !(first_group_q && commit_owed);
  assign do_cand_end = (action == ActCandEnd) && cand_open_q && !last_pending_q && mark_free;
  assign do_dec_end = (action == ActDecEnd) && dec_open_q && !cand_open_q && !last_pending_q &&
      mark_free && (32'(dec_owed_q) < MaxDecisions);
  assign do_command = (action == ActCommand) && !dec_open_q && !mem_pending_q && !mark_valid_q &&
      (pushed_q == popped_q) && cost_idle;
  assign base_write = base_wr_valid_i && mem_pending_q && mem_setup_q && !mem_rsp_valid_q;

  assign claim = do_cand_begin;
  assign group = group_q;
  assign group_valid = group_valid_q;
  assign mark = mark_q;
  assign mark_valid = mark_valid_q;
  assign mem_rsp = mem_rsp_q;
  assign mem_rsp_valid = mem_rsp_valid_q;
  assign mem_pending = mem_pending_q;

  always_comb begin
    if (rst_ni && !first_cycle_q) begin
      assume (bin_i.kind != BinRaw);
      assume ((bin_i.kind != BinRegular) || (bin_i.count == 5'd1) || (bin_i.count == 5'd2));
      assume ((bin_i.kind != BinBypass) || ((bin_i.count != '0) && (bin_i.count <= 5'd16)));
      assume (!has_bins_i || tables_valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_open_q <= 1'b0;
      cand_open_q <= 1'b0;
      last_pending_q <= 1'b0;
      last_overlay_q <= '0;
      first_group_q <= 1'b0;
      dec_commit_q <= 1'b0;
      dec_tag_q <= '0;
      cand_index_q <= '0;
      cand_overlay_q <= '0;
      group_valid_q <= 1'b0;
      group_q <= '0;
      mark_valid_q <= 1'b0;
      mark_q <= '0;
      dec_owed_q <= '0;
      dec_commit_fifo_q <= '0;
      mem_pending_q <= 1'b0;
      mem_setup_q <= 1'b0;
      mem_rsp_valid_q <= 1'b0;
      mem_rsp_q <= '0;
    end else begin
      if (group_take) begin
        group_valid_q <= 1'b0;
        first_group_q <= 1'b0;
      end
      if (mark_take) begin
        mark_valid_q <= 1'b0;
      end

      if (do_dec_begin) begin
        dec_open_q <= 1'b1;
        first_group_q <= 1'b1;
        dec_commit_q <= commit_i;
        dec_tag_q <= tag_i;
        cand_index_q <= '0;
        mark_valid_q <= 1'b1;
        mark_q <= '0;
        mark_q.kind <= MarkDecBegin;
        mark_q.tag <= tag_i;
        mark_q.lambda <= lambda_i;
        mark_q.commit <= commit_i;
      end
      if (do_cand_begin) begin
        cand_open_q <= 1'b1;
        cand_overlay_q <= claim_overlay;
      end
      if (do_group || do_last_group) begin
        group_valid_q <= 1'b1;
        group_q.bin <= bin_i;
`ifdef RDO_READS
        group_q.bin.ctx[0] <= CtxW'(bin_i.ctx[0][0]);
        group_q.bin.ctx[1] <= CtxW'(bin_i.ctx[1][0]);
`endif
        group_q.has_bins <= has_bins_i || do_group;
        group_q.last <= do_last_group;
        group_q.overlay <= do_last_group ? last_overlay_q : cand_overlay_q;
      end
      if (do_last_group) begin
        last_pending_q <= 1'b0;
      end
      if (do_cand_end) begin
        cand_open_q <= 1'b0;
        last_pending_q <= 1'b1;
        last_overlay_q <= cand_overlay_q;
        cand_index_q <= cand_index_q + 1'b1;
        mark_valid_q <= 1'b1;
        mark_q <= '0;
        mark_q.kind <= MarkCandEnd;
        mark_q.distortion <= distortion_i;
        mark_q.index <= cand_index_q;
        mark_q.overlay <= cand_overlay_q;
        mark_q.status <= status_i;
      end
      if (do_dec_end) begin
        dec_open_q <= 1'b0;
        mark_valid_q <= 1'b1;
        mark_q <= '0;
        mark_q.kind <= MarkDecEnd;
        mark_q.status <= status_i;
      end

      // decisions whose store commands are owed, oldest first
      if (dec_done) begin
        dec_commit_fifo_q <= dec_commit_fifo_q >> 1;
      end
      if (do_dec_end) begin
        if (dec_done) begin
          dec_commit_fifo_q[dec_owed_q-1'b1] <= dec_commit_q;
        end else begin
          dec_commit_fifo_q[dec_owed_q] <= dec_commit_q;
        end
      end
      dec_owed_q <= dec_owed_q + 2'(do_dec_end) - 2'(dec_done);

      // memory unit: a setup writes the base before its result, a save lets decisions run
      if (do_command) begin
        mem_pending_q <= 1'b1;
        mem_setup_q <= !save_i;
      end
      if (mem_pending_q && !mem_rsp_valid_q && mem_answer_i) begin
        mem_rsp_valid_q <= 1'b1;
        mem_rsp_q <= mem_rsp_i;
        mem_rsp_q.kind <= mem_setup_q ? RspSetup : RspSave;
      end
      if (mem_rsp_valid_q && mem_rsp_ready) begin
        mem_rsp_valid_q <= 1'b0;
        mem_pending_q <= 1'b0;
      end
    end
  end

  // results numbered in request order, one of them watched
  logic push_result;
  logic watch_set_q;
  slp_rdo_rsp_e watch_kind_q;
  logic [DecTagW-1:0] watch_tag_q;
  logic [CandIdxW-1:0] watch_index_q;

  assign push_result = (mark_take && (mark_q.kind != MarkDecBegin)) || do_command;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      watch_set_q <= 1'b0;
      watch_kind_q <= RspSetup;
      watch_tag_q <= '0;
      watch_index_q <= '0;
    end else begin
      pushed_q <= pushed_q + 4'(push_result);
      popped_q <= popped_q + 4'(rsp_take);
      if (push_result && (pushed_q == watch_num_q)) begin
        watch_set_q <= 1'b1;
        watch_tag_q <= dec_tag_q;
        watch_index_q <= mark_q.index;
        if (do_command) begin
          watch_kind_q <= save_i ? RspSave : RspSetup;
        end else begin
          watch_kind_q <= (mark_q.kind == MarkCandEnd) ? RspCandidate : RspDecision;
        end
      end else if (rsp_take && (popped_q == watch_num_q)) begin
        watch_set_q <= 1'b0;
      end
    end
  end

  // roles: candidates not yet compared hold their overlay, the best of the decision holds its own
  logic [NumOverlays-1:0][1:0] users_q;
  logic [NumOverlays-1:0][3:0] in_flight_q;
  logic compare_cand;
  logic merge;

  assign compare_cand = u_pick.cost_valid_q && (u_pick.cost_q.item.kind == MarkCandEnd);
  assign merge = store_cmd_valid && store_cmd.merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      users_q <= '0;
      in_flight_q <= '0;
    end else begin
      for (int o = 0; o < NumOverlays; o++) begin
        users_q[o] <= users_q[o] + 2'(claim && (claim_overlay == OverlayW'(o))) -
            2'(compare_cand && (u_pick.cost_q.item.overlay == OverlayW'(o)));
        in_flight_q[o] <= in_flight_q[o] +
            4'(group_take && group_q.has_bins && (group_q.bin.kind == BinRegular) &&
               (group_q.overlay == OverlayW'(o))) -
            4'(state_wr[0].valid && (state_wr[0].overlay == OverlayW'(o)));
      end
    end
  end

  // The watched context in the base and in each overlay, as the writes leave it. The base is
  // data and keeps its value through reset, so its state after reset is any value.
  logic base_known_q;
  logic [StateW-1:0] base_state_q;
  logic [NumOverlays-1:0] over_known_q;
  logic [NumOverlays-1:0][StateW-1:0] over_state_q;
  logic [NumOverlays-1:0] write_now;
  logic [NumOverlays-1:0][StateW-1:0] write_state;

  always_comb begin
    write_now   = '0;
    write_state = over_state_q;
    for (int k = 0; k < 2; k++) begin
      if (state_wr[k].valid && (state_wr[k].addr == watch_ctx_q)) begin
        write_now[state_wr[k].overlay]   = 1'b1;
        write_state[state_wr[k].overlay] = state_wr[k].state;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_known_q <= 1'b1;
      base_state_q <= u_store.base_q[watch_ctx];
      over_known_q <= '0;
      over_state_q <= '0;
    end else begin
      if (base_write && (base_wr_i.index == watch_ctx_q[CtxW-1:4])) begin
        base_known_q <= 1'b1;
        base_state_q <= base_wr_i.states[watch_ctx_q[3:0]];
      end else if (merge && over_known_q[store_cmd.merge_overlay]) begin
        base_state_q <= over_state_q[store_cmd.merge_overlay];
      end
      for (int o = 0; o < NumOverlays; o++) begin
        if (store_cmd_valid && store_cmd.clear[o]) begin
          over_known_q[o] <= 1'b0;
        end else if (write_now[o]) begin
          over_known_q[o] <= 1'b1;
          over_state_q[o] <= write_state[o];
        end
      end
    end
  end

  // the state that a group of overlay o must see for the watched context in the row stage
  function automatic logic [StateW:0] expected(input logic [OverlayW-1:0] overlay);
    if (write_now[overlay]) begin
      return {1'b1, write_state[overlay]};
    end
    if (over_known_q[overlay]) begin
      return {1'b1, over_state_q[overlay]};
    end
    return {base_known_q, base_state_q};
  endfunction

  logic [1:0] row_watch;
  logic [StateW:0] row_expected;

  for (genvar k = 0; k < 2; k++) begin : g_row
    assign row_watch[k] = u_cost.row_valid_q && u_cost.row_writes_q[k] &&
        (u_cost.row_group_q.bin.ctx[k] == watch_ctx_q);
  end

  assign row_expected = expected(u_cost.row_group_q.overlay);

  logic checking;
  logic in_pipe;

  assign checking = rst_ni && !first_cycle_q;
  assign in_pipe = u_cost.row_valid_q || u_cost.cost_valid_q || u_cost.sum_valid_q;

  always_ff @(posedge clk_i) begin
    if (checking) begin
      // no two roles share an overlay, and neither is cleared while it is held
      for (int o = 0; o < NumOverlays; o++) begin
        assert (32'(users_q[o]) + 32'(u_pick.best_valid_q && (u_pick.best_overlay_q == o)) <= 1);
        if (store_cmd_valid && store_cmd.clear[o]) begin
          assert (users_q[o] == '0);
          assert (!(u_pick.best_valid_q && (u_pick.best_overlay_q == o)));
          assert (in_flight_q[o] == '0);
        end
        if (claim && (claim_overlay == o)) begin
          assert (in_flight_q[o] == '0);
        end
      end

      // a write goes only to an overlay held by a candidate not yet compared
      for (int k = 0; k < 2; k++) begin
        if (state_wr[k].valid) begin
          assert (users_q[state_wr[k].overlay] == 2'd1);
        end
      end

`ifdef RDO_READS
      // a group reads the watched context from its own overlay or the base
      for (int k = 0; k < 2; k++) begin
        if (row_watch[k] && row_expected[StateW]) begin
          assert (u_cost.row_state[k] == row_expected[StateW-1:0]);
        end
      end
`endif

      // a merge never meets a running candidate
      if (merge) begin
        assert (!group_take && !in_pipe);
      end

      // every result-bearing request gets its result, in request order
      if (rsp_valid) begin
        assert (pushed_q != popped_q);
      end
      if (rsp_take && (popped_q == watch_num_q)) begin
        assert (watch_set_q);
        assert (rsp.kind == watch_kind_q);
        if (watch_kind_q == RspCandidate) begin
          assert (rsp.index == watch_index_q);
        end
        if ((watch_kind_q == RspCandidate) || (watch_kind_q == RspDecision)) begin
          assert (rsp.tag == watch_tag_q);
        end
      end
    end
  end

  // reachability of the cases above
  logic last_in_cost;

  assign last_in_cost = u_cost.cost_valid_q && u_cost.cost_group_q.last;

  always_ff @(posedge clk_i) begin
    if (checking) begin
      cover (claimed == '1);
      cover (claim && (users_q == '0) && u_pick.best_valid_q && (pushed_q >= 4'd3));
      cover (row_watch[0] && u_cost.row_hit_cost_q[0][0]);
      cover (row_watch[0] && last_in_cost &&
             (u_cost.cost_group_q.bin.ctx[0] == watch_ctx_q) &&
             (u_cost.cost_group_q.overlay != u_cost.row_group_q.overlay) && base_known_q);
      cover (merge && over_known_q[store_cmd.merge_overlay]);
      cover (row_watch[0] && !over_known_q[u_cost.row_group_q.overlay] && base_known_q &&
             (base_state_q != '0) && (dec_owed_q == '0) && (pushed_q >= 4'd3));
      cover (rsp_take && (popped_q == watch_num_q) && (watch_kind_q == RspDecision) &&
             rsp.committed);
      cover (u_pick.own_valid && mem_pending_q && !mem_setup_q);
    end
  end

endmodule
