module slp_hevc_dec_req
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter int unsigned RecSlots = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic halt_i,
    input logic range_hold_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input slp_bin_res_t bin_res_i,
    input logic bin_res_valid_i,
    output slp_hevc_desc_t head_o,
    output logic take_o,
    input slp_hevc_decoded_t decoded_i,
    input logic [5:0] rec_used_i,
    output logic [1:0] busy_blk_o,
    output logic bad_req_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned Candidates = 4;

  slp_hevc_walk_t state_q;
  slp_hevc_walk_t state_d;
  slp_hevc_walk_t resolved;
  slp_hevc_walk_t issue_state;
  slp_hevc_known_reset_t resolved_reset;
  slp_hevc_known_reset_t issue_reset;
  slp_hevc_known_reset_t apply_reset;

  // state changes of this cycle: the one that needs no result, and up to three that
  // a result picks, all formed from registers
  slp_hevc_walk_t [Candidates-1:0] candidate;
  slp_hevc_known_reset_t [Candidates-1:0] candidate_reset;
  logic [Candidates-1:0] candidate_start;
  slp_hevc_pick_e pick;
  logic [2:0][1:0] candidate_table;
  slp_hevc_ctx_t [2:0] candidate_ctx;
  slp_hevc_blk_ctx_t block_ctx;
  logic [2:0] candidate_ctx_ok;
  logic ctx_ok;
  logic want_ok;

  // contexts of the current sub-block and the three before it, and of the last
  // position's sub-block, formed a cycle before they are read
  slp_hevc_sb_ctx_t [3:0] table_q;
  logic [SbIdxW-1:0] table_sub_block_q;
  logic table_blk_id_q;
  logic table_valid_q;
  slp_hevc_sb_ctx_t last_table_q;
  logic [SbIdxW-1:0] last_table_sub_block_q;
  logic last_table_valid_q;
  logic table_same;
  logic table_next;
  logic last_table_same;
  slp_hevc_sb_ctx_t [3:0] table_by_offset;
  logic [3:0] table_by_offset_ok;
  slp_hevc_ctx_t ctx;

  slp_resid_t pending_q;
  slp_hevc_walk_t start_state;
  slp_hevc_ctx_t start_ctx_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // for checks only: the first contexts of the pending block, and those of the resolved
  // state, formed live
  slp_hevc_walk_t pending_state;
  slp_hevc_ctx_t start_ctx_live;
  slp_hevc_ctx_t live_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pending_valid_q;
  logic pending_start;

  slp_hevc_desc_t [1:0] desc_q;
  logic [1:0] outstanding_q;
  logic [1:0] outstanding_left;
  logic result_now;
  slp_hevc_desc_t head;
  slp_hevc_desc_e newest_kind;
  logic newest_infer_dc;
  slp_hevc_desc_t push_desc;
  slp_hevc_desc_t desc;

  // done mask of the newest rem group, from the states after its first two bins
  logic mask_fill_q;
  logic mask_fill_entry_q;
  logic mask_fill_entry;
  slp_rem_state_t [3:0] group_mid;
  logic [15:0] mask_done;
  logic [15:0] mask_err;
  slp_rem_state_t [15:0] group_end;
  slp_hevc_desc_t push_entry;

  logic hold_q;
  slp_bin_req_t hold_req_q;
  slp_hevc_walk_t hold_state_q;
  slp_hevc_desc_t hold_desc_q;
  slp_hevc_known_reset_t hold_reset_q;

  slp_bin_req_t req;
  logic want;
  logic can_go;
  logic present;
  logic accept;

  // what the results have shown, for the request that is formed now
  logic x_prefix_ended_q;
  logic y_prefix_ended_q;
  logic csbf_value_q;
  logic [4:0] sig_count_q;
  logic gt1_one_seen_q;
  logic x_prefix_ended;
  logic y_prefix_ended;
  logic csbf_result;
  logic sig_result;
  logic dc_inferred;
  logic [4:0] sig_count;
  logic gt1_one_seen;

  logic [2:0] result_count;
  logic [3:0] result_bins;
  logic result_dropped;
  logic pair_has_zero;
  logic pair_has_one;
  logic [1:0] pair_ones;
  logic [3:0] result_pattern;
  logic rem_result;
  logic rem_outcome;
  logic rem_held_q;
  logic rem_held_done_q;
  logic rem_held_ones_q;
  logic rem_done_now;
  logic rem_ones_now;

  logic [3:0] prefix_cmax;
  logic same_block;
  logic pending_sig;
  logic pending_gt1;
  logic [3:0] gt1_needed;

  assign prefix_cmax = {state_q.blk.log2_size, 1'b0} - 4'd1;

  // result of the oldest request
  assign result_now = bin_res_valid_i && (outstanding_q != 2'd0);
  assign outstanding_left = outstanding_q - {1'b0, result_now};
  assign head = desc_q[0];
  assign newest_kind = (outstanding_q == 2'd2) ? desc_q[1].kind : desc_q[0].kind;
  assign newest_infer_dc = (outstanding_q == 2'd2) ? desc_q[1].infer_dc : desc_q[0].infer_dc;
  assign take_o = result_now;
  assign head_o = head;

  assign result_count = bin_res_i.count;
  assign result_bins = bin_res_i.value[3:0];
  assign result_dropped = bin_res_i.dropped;
  assign pair_has_zero = ((result_count >= 3'd1) && !result_bins[0]) ||
      ((result_count >= 3'd2) && !result_bins[1]);
  assign pair_has_one = ((result_count >= 3'd1) && result_bins[0]) ||
      ((result_count >= 3'd2) && result_bins[1]);
  assign pair_ones = {1'b0, (result_count >= 3'd1) && result_bins[0]} +
      {1'b0, (result_count >= 3'd2) && result_bins[1]};

  always_comb begin
    case (result_count)
      3'd0: result_pattern = 4'h0;
      3'd1: result_pattern = {3'b0, result_bins[0]};
      3'd2: result_pattern = {2'b0, result_bins[1:0]};
      3'd3: result_pattern = {1'b0, result_bins[2:0]};
      default: result_pattern = result_bins;
    endcase
  end

  // dropped rem groups are continuations behind a group that ended otherwise
  // an outcome that arrives while a request is held waits here for the resolution
  assign rem_result = result_now && !result_dropped && (head.kind == DescRem);
  assign rem_outcome = rem_result || rem_held_q;
  assign rem_done_now = rem_result ? head.done_mask[result_pattern] : rem_held_q && rem_held_done_q;
  assign rem_ones_now =
      rem_result ? (result_count == 3'd4) && (result_bins == 4'hf) : rem_held_q && rem_held_ones_q;

  assign x_prefix_ended = x_prefix_ended_q ||
      (result_now && !result_dropped && head.kind == DescLastX &&
       (pair_has_zero || ({head.pos[2:0], 1'b0} + 4'(result_count) == prefix_cmax)));
  assign y_prefix_ended = y_prefix_ended_q ||
      (result_now && !result_dropped && head.kind == DescLastY &&
       (pair_has_zero || ({head.pos[2:0], 1'b0} + 4'(result_count) == prefix_cmax)));

  // an alt group is csbf of the next sub-block when the previous csbf was 0
  assign csbf_result = result_now && !result_dropped &&
      ((head.kind == DescCsbf) ||
       (head.kind == DescAlt && !csbf_value_q && head.sub_block != SbIdxW'(1)));
  assign sig_result = result_now && !result_dropped &&
      ((head.kind == DescSig) ||
       (head.kind == DescAlt && (csbf_value_q || head.sub_block == SbIdxW'(1))));
  assign dc_inferred = sig_result && head.kind == DescSig && head.infer_dc &&
      result_count == 3'd1 && !result_bins[0];
  assign sig_count = sig_count_q + (sig_result ? 5'(pair_ones) : 5'd0) + 5'(dc_inferred);
  assign gt1_one_seen = gt1_one_seen_q ||
      (result_now && !result_dropped && head.kind == DescGt1 && pair_has_one);

  assign same_block = (decoded_i.blk_id == state_q.blk_id);
  assign pending_sig = (outstanding_left == 2'd1) && (newest_kind == DescSig);
  assign pending_gt1 = (outstanding_left == 2'd1) && (newest_kind == DescGt1);
  assign gt1_needed = (sig_count > 5'd8) ? 4'd8 : sig_count[3:0];

  // state changes that need no request, each from registers alone, so that its contexts
  // are ready before the result that picks it
  slp_hevc_dec_candidate #(
      .Candidates(Candidates)
  ) u_candidate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state_q),
      .decoded_i      (decoded_i),
      .pending_i      (pending_q),
      .pending_valid_i(pending_valid_q),
      .gt1_one_seen_i (gt1_one_seen_q),
      .candidate_o    (candidate),
      .reset_o        (candidate_reset),
      .start_o        (candidate_start),
      .table_o        (candidate_table)
  );

  // the result picks one of them, late
  always_comb begin
    pick = PickBase;
    case (state_q.phase)
      PhLastX: begin
        if (x_prefix_ended || state_q.issued == 5'(state_q.blk.log2_size)) begin
          pick = PickFirst;
        end
      end
      PhLastY: begin
        if (y_prefix_ended || state_q.issued == 5'(state_q.blk.log2_size)) begin
          pick = PickFirst;
        end
      end
      PhAltRes: begin
        if (outstanding_left <= 2'd1) begin
          pick = ((outstanding_q == 2'd2) ? bin_res_i.value[0] : csbf_value_q) ?
              PickFirst : PickSecond;
        end
      end
      PhGt1: begin
        if (outstanding_left > 2'd1) begin
          pick = PickBase;
        end else if (state_q.issued == '0) begin
          if (!pending_sig && sig_count == '0) begin
            pick = PickFirst;
          end
        end else if ({state_q.issued[3:0], 1'b0} >= {1'b0, gt1_needed}) begin
          pick = PickFirst;
        end
      end
      PhGt2: begin
        if (outstanding_left <= 2'd1 && !gt1_one_seen && !pending_gt1) begin
          pick = PickFirst;
        end
      end
      PhRemWait: begin
        if (rem_done_now) begin
          pick = PickFirst;
        end else if (rem_ones_now) begin
          pick = PickSecond;
        end else if (rem_outcome) begin
          pick = PickThird;
        end
      end
      default: ;
    endcase
  end

  assign resolved = candidate[pick];
  assign resolved_reset = candidate_reset[pick];
  assign pending_start = candidate_start[pick];

  // sub-block tables. They are formed every cycle from the registered sub-block index,
  // so a table read in cycle t saw the coded_sub_block_flag map of cycle t - 1. A flag
  // decoded in between is 0 wherever a table that depends on it is read, because the
  // alternative group reads the neighbours of the next sub-block before its own flag is
  // known; the live_contexts assertion checks every issued request against the live map.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= 1'b0;
      table_sub_block_q <= '0;
      table_blk_id_q <= 1'b0;
      last_table_valid_q <= 1'b0;
      last_table_sub_block_q <= '0;
    end else if (flush_i) begin
      table_valid_q <= 1'b0;
      last_table_valid_q <= 1'b0;
    end else begin
      table_valid_q <= 1'b1;
      table_sub_block_q <= state_q.sub_block;
      table_blk_id_q <= state_q.blk_id;
      last_table_valid_q <= same_block && decoded_i.last_ready;
      last_table_sub_block_q <= decoded_i.last_sb;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 4; i++) begin
      table_q[i] <= sb_contexts(
          state_q.blk.log2_size,
          state_q.blk.c_idx,
          state_q.blk.scan_idx,
          decoded_i.csbf,
          state_q.sub_block - SbIdxW'(i)
      );
    end
    last_table_q <= sb_contexts(
        state_q.blk.log2_size,
        state_q.blk.c_idx,
        state_q.blk.scan_idx,
        decoded_i.csbf,
        decoded_i.last_sb
    );
  end

  // tables of the current sub-block, the next two and the last position's; the walk moves
  // down at most one sub-block a cycle
  assign table_same = table_valid_q && (table_blk_id_q == state_q.blk_id) &&
      (state_q.sub_block == table_sub_block_q);
  assign table_next = table_valid_q && (table_blk_id_q == state_q.blk_id) &&
      (state_q.sub_block == table_sub_block_q - SbIdxW'(1));
  assign last_table_same = last_table_valid_q && same_block &&
      (decoded_i.last_sb == last_table_sub_block_q);

  always_comb begin
    table_by_offset[0] = table_same ? table_q[0] : table_next ? table_q[1] : last_table_q;
    table_by_offset_ok[0] = table_same || table_next ||
        (last_table_same && state_q.sub_block == last_table_sub_block_q);
    table_by_offset[1] = table_same ? table_q[1] : table_q[2];
    table_by_offset_ok[1] = table_same || table_next;
    table_by_offset[2] = table_same ? table_q[2] : table_q[3];
    table_by_offset_ok[2] = table_same || table_next;
    table_by_offset[3] = last_table_q;
    table_by_offset_ok[3] = last_table_same;
  end

  // contexts that depend on the current block alone, from its registered geometry
  assign block_ctx = block_contexts(state_q.blk.log2_size, state_q.blk.c_idx);

  // contexts of each candidate but the third, which is a bypass phase
  for (genvar c = 0; c < 3; c++) begin : g_ctx
    logic [1:0] prev_table;

    assign prev_table = (candidate_table[c] == 2'd3) ? 2'd3 : candidate_table[c] + 2'd1;

    slp_hevc_dec_ctx u_ctx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .state_i        (candidate[c]),
        .start_i        (candidate_start[c]),
        .start_ctx_i    (start_ctx_q),
        .block_i        (block_ctx),
        .table_i        (table_by_offset[candidate_table[c]]),
        .table_ok_i     (table_by_offset_ok[candidate_table[c]]),
        .prev_table_i   (table_by_offset[prev_table]),
        .prev_table_ok_i(table_by_offset_ok[prev_table]),
        .ctx_o          (candidate_ctx[c]),
        .ready_o        (candidate_ctx_ok[c])
    );
  end

  // the third candidate takes the contexts of the base one, which it never reads
  always_comb begin
    case (pick)
      PickFirst: begin
        ctx = candidate_ctx[PickFirst];
        ctx_ok = candidate_ctx_ok[PickFirst];
      end
      PickSecond: begin
        ctx = candidate_ctx[PickSecond];
        ctx_ok = candidate_ctx_ok[PickSecond];
      end
      PickThird: begin
        ctx = candidate_ctx[PickBase];
        ctx_ok = 1'b1;
      end
      default: begin
        ctx = candidate_ctx[PickBase];
        ctx_ok = candidate_ctx_ok[PickBase];
      end
    endcase
  end
  assign want_ok = want && ctx_ok;

  // A request is formed for every candidate and the pick selects among finished
  // requests, so that the contexts reach the engine without the formation after the pick.
  slp_hevc_ctx_t [Candidates-1:0] form_ctx;
  logic [Candidates-1:0] form_want;
  slp_bin_req_t [Candidates-1:0] form_req;
  slp_hevc_walk_t [Candidates-1:0] form_issue_state;
  slp_hevc_known_reset_t [Candidates-1:0] form_issue_reset;
  slp_hevc_desc_t [Candidates-1:0] form_desc;

  assign form_ctx = {
    candidate_ctx[PickBase],
    candidate_ctx[PickSecond],
    candidate_ctx[PickFirst],
    candidate_ctx[PickBase]
  };

  for (genvar c = 0; c < Candidates; c++) begin : g_form
    slp_hevc_dec_form u_form (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .active_i            (pick == slp_hevc_pick_e'(c)),
        .state_i             (state_q),
        .resolved_i          (candidate[c]),
        .resolved_reset_i    (candidate_reset[c]),
        .ctx_i               (form_ctx[c]),
        .decoded_i           (decoded_i),
        .sig_count_i         (sig_count),
        .gt1_one_seen_i      (gt1_one_seen),
        .gt1_one_registered_i(gt1_one_seen_q),
        .rem_held_i          (rem_held_q),
        .rem_held_ones_i     (rem_held_ones_q),
        .pending_sig_i       (pending_sig),
        .pending_gt1_i       (pending_gt1),
        .newest_infer_dc_i   (newest_infer_dc),
        .outstanding_i       (outstanding_q),
        .want_o              (form_want[c]),
        .req_o               (form_req[c]),
        .issue_state_o       (form_issue_state[c]),
        .issue_reset_o       (form_issue_reset[c]),
        .desc_o              (form_desc[c])
    );
  end

  assign want = form_want[pick] && (!range_hold_i || form_desc[pick].kind == DescRem);
  assign req = form_req[pick];
  assign issue_state = form_issue_state[pick];
  assign issue_reset = form_issue_reset[pick];
  assign desc = form_desc[pick];

  // each outstanding result may close one sub-block of at most three beats
  assign can_go = !halt_i && (outstanding_left <= 2'd1) &&
      (7'(rec_used_i) + 7'd3 * 7'(outstanding_left + 2'd1) <= 7'(RecSlots));
  assign present = hold_q || (want_ok && can_go);
  assign accept = present && bin_req_ready_i;
  assign bin_req_valid_o = present;
  assign bin_req_o = hold_q ? hold_req_q : req;
  assign push_desc = hold_q ? hold_desc_q : desc;

  always_comb begin
    state_d = state_q;
    apply_reset = '0;
    if (hold_q) begin
      if (bin_req_ready_i) begin
        state_d = hold_state_q;
        apply_reset = hold_reset_q;
      end
    end else begin
      state_d = resolved;
      apply_reset = resolved_reset;
      if (want_ok && can_go && bin_req_ready_i) begin
        state_d = issue_state;
        apply_reset = resolved_reset | issue_reset;
      end
    end
  end

  // pending residual request, with the contexts of its first request, so that a block
  // start needs no context adders behind the choice of the candidate
  always_comb begin
    start_state = '0;
    start_state.phase = PhLastX;
    start_state.blk = resid_i;
    pending_state = '0;
    pending_state.phase = PhLastX;
    pending_state.blk = pending_q;
  end

  assign live_ctx = state_contexts(
      resolved,
      sb_contexts(
          resolved.blk.log2_size,
          resolved.blk.c_idx,
          resolved.blk.scan_idx,
          decoded_i.csbf,
          resolved.sub_block
      ),
      sb_contexts(
          resolved.blk.log2_size,
          resolved.blk.c_idx,
          resolved.blk.scan_idx,
          decoded_i.csbf,
          resolved.sub_block - 1'b1
      ),
      block_contexts(
          resolved.blk.log2_size, resolved.blk.c_idx)
  );
  assign start_ctx_live = state_contexts(
      pending_state, '0, '0, block_contexts(pending_q.log2_size, pending_q.c_idx)
  );

  assign resid_ready_o = !pending_valid_q && !halt_i;
  assign bad_req_o = resid_valid_i && resid_ready_o &&
      (resid_i.log2_size < 3'd2 || resid_i.log2_size > 3'd5 || resid_i.c_idx == 2'd3 ||
       resid_i.scan_idx == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_q <= '0;
      start_ctx_q <= '0;
    end else if (flush_i) begin
      pending_valid_q <= 1'b0;
    end else begin
      if (resid_valid_i && resid_ready_o && !bad_req_o) begin
        pending_valid_q <= 1'b1;
        pending_q <= resid_i;
        start_ctx_q <= state_contexts(
            start_state, '0, '0, block_contexts(resid_i.log2_size, resid_i.c_idx)
        );
      end else if (pending_start && !hold_q) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      hold_q <= 1'b0;
      hold_req_q <= '0;
      hold_state_q <= '0;
      hold_desc_q <= '0;
      hold_reset_q <= '0;
    end else if (flush_i) begin
      state_q.phase <= PhIdle;
      state_q.continued <= 1'b0;
      state_q.doomed <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (!hold_q && want_ok && can_go && !bin_req_ready_i) begin
        hold_q <= 1'b1;
        hold_req_q <= req;
        hold_state_q <= issue_state;
        hold_desc_q <= desc;
        hold_reset_q <= issue_reset;
      end else if (hold_q && bin_req_ready_i) begin
        hold_q <= 1'b0;
      end
    end
  end

  // The done mask of a rem group is formed in two halves of two bins each: the states
  // after the first two bins are stored with the issue, and the mask follows from them
  // in the next cycle. The group's result comes a cycle later at the earliest.
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      group_mid[q] =
          rem_pair(push_desc.group_source, push_desc.group_plan, push_desc.group_skip, 3'd0, 2'(q));
    end
    push_entry = push_desc;
    push_entry.group_mid = group_mid;
    for (int p = 0; p < 16; p++) begin
      group_end[p] = rem_pair(
        desc_q[mask_fill_entry_q].group_mid[p%4],
        desc_q[mask_fill_entry_q].group_plan,
        desc_q[mask_fill_entry_q].group_skip,
        3'd2,
        2'(p / 4)
      );
      mask_done[p] = group_end[p].done;
      mask_err[p] = group_end[p].err;
    end
  end

  assign mask_fill_entry = mask_fill_entry_q && !result_now;

  // outstanding requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      desc_q <= '0;
      mask_fill_q <= 1'b0;
      mask_fill_entry_q <= 1'b0;
    end else if (flush_i) begin
      outstanding_q <= '0;
      mask_fill_q   <= 1'b0;
    end else begin
      if (result_now) begin
        desc_q[0] <= desc_q[1];
      end
      if (mask_fill_q) begin
        desc_q[mask_fill_entry].done_mask <= mask_done;
        desc_q[mask_fill_entry].err_mask  <= mask_err;
      end
      if (accept) begin
        desc_q[outstanding_left[0]] <= push_entry;
      end
      outstanding_q <= outstanding_left + {1'b0, accept};
      mask_fill_q <= accept && (push_desc.kind == DescRem);
      mask_fill_entry_q <= outstanding_left[0];
    end
  end

  // what the results have shown so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_prefix_ended_q <= 1'b0;
      y_prefix_ended_q <= 1'b0;
      rem_held_q <= 1'b0;
      rem_held_done_q <= 1'b0;
      rem_held_ones_q <= 1'b0;
      csbf_value_q <= 1'b0;
      sig_count_q <= '0;
      gt1_one_seen_q <= 1'b0;
    end else if (flush_i) begin
      x_prefix_ended_q <= 1'b0;
      y_prefix_ended_q <= 1'b0;
      rem_held_q <= 1'b0;
      gt1_one_seen_q <= 1'b0;
    end else begin
      if (hold_q) begin
        if (rem_result) begin
          rem_held_q <= 1'b1;
          rem_held_done_q <= rem_done_now;
          rem_held_ones_q <= rem_ones_now;
        end
      end else begin
        rem_held_q <= 1'b0;
      end
      x_prefix_ended_q <= x_prefix_ended && !apply_reset.prefix_end_clear;
      y_prefix_ended_q <= y_prefix_ended && !apply_reset.prefix_end_clear;
      if (csbf_result) begin
        csbf_value_q <= bin_res_i.value[0];
      end
      sig_count_q <= apply_reset.sig_count_load ? 5'(apply_reset.sig_count_one) : sig_count;
      gt1_one_seen_q <= gt1_one_seen && !apply_reset.gt1_one_clear;
    end
  end

  // blocks, by their one-bit id, that still have a request without its result
  always_comb begin
    busy_blk_o = '0;
    if (outstanding_q != 2'd0) begin
      busy_blk_o[desc_q[0].blk_id] = 1'b1;
    end
    if (outstanding_q == 2'd2) begin
      busy_blk_o[desc_q[1].blk_id] = 1'b1;
    end
  end

  assign idle_o =
      (state_q.phase == PhIdle) && !pending_valid_q && (outstanding_q == 2'd0) && !hold_q;

  `SLP_ASSERT(out_bounded, outstanding_q <= 2'd2)
  `SLP_ASSERT(range_hold_rem_only, present && range_hold_i |-> push_desc.kind == DescRem)
  `SLP_ASSERT(start_contexts, pending_valid_q |-> start_ctx_q == start_ctx_live)
  `SLP_ASSERT(live_contexts, want_ok && can_go && !hold_q |-> ctx == live_ctx)
  `SLP_ASSERT(fill_before_result, mask_fill_q |-> !(result_now && mask_fill_entry_q == 1'b0))
  `SLP_ASSERT(rem_skip_agrees,
              accept && push_desc.kind == DescRem |-> push_desc.skip == push_desc.group_skip)
  `SLP_ASSERT(fill_whole_group, mask_fill_q |-> mask_done == rem_done_mask(
                                desc_q[mask_fill_entry_q].group_source,
                                desc_q[mask_fill_entry_q].group_plan,
                                desc_q[mask_fill_entry_q].group_skip))
  `SLP_ASSERT(rem_outcome_used, rem_outcome && !hold_q |-> state_q.phase == PhRemWait)
  `SLP_ASSERT(one_rem_outcome_held, hold_q && rem_held_q |-> !rem_result)
  `SLP_ASSERT(req_hold, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> bin_req_valid_o)
  `SLP_ASSERT(req_stable, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> $stable(bin_req_o))
  `SLP_ASSERT(no_sig_at_reset, apply_reset.sig_count_load |-> !sig_result)
  `SLP_ASSERT(alt_resolves_early,
              state_q.phase == PhAltRes |-> !(result_now && outstanding_q == 2'd1))
  `SLP_ASSERT(gt1_after_sig, state_q.phase == PhGt1 && state_q.issued != '0 |-> !pending_sig)
  `SLP_ASSERT(
      commit_nonzero,
      accept && bin_req_o.kind == BinBypass |-> bin_req_o.commit[0] != '0 && bin_req_o.commit[15] != '0)

endmodule
