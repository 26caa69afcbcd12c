module slp_avc_dec
  import slp_pkg::*;
  import slp_avc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input slp_job_cfg_t job_cfg_i,
    input logic abort_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    input slp_unit_t unit_i,
    input logic unit_valid_i,
    output logic unit_ready_o,
    output slp_nbr_req_t nbr_req_o,
    input logic nbr_ready_i,
    input logic nbr_rsp_valid_i,
    input logic [NbrFlagsW-1:0] nbr_rsp_i,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input slp_bin_res_t bin_res_i,
    input logic bin_res_valid_i,
    output logic done_valid_o,
    output logic done_cbf_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output slp_rec_beat_t rec_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned DescDepth = 8;
  localparam int unsigned DescCountW = $clog2(DescDepth + 1);
  localparam int unsigned MagW = 17;
  localparam int unsigned PrefixGroups = 7;
  localparam int unsigned UnaryGroups = 4;

  typedef enum logic [1:0] {
    OutIdle,
    OutLow,
    OutHigh,
    OutHeader
  } rec_state_e;

  // block and issue state
  slp_avc_walk_e state_q;
  slp_avc_walk_e issue_state;
  slp_avc_walk_e state_d;
  slp_resid_t block_q;
  logic field_q;
  idx_t last_idx_q;
  idx_t pos_q;
  idx_t pos_d;
  logic [15:0] sig_map_q;
  idx_t level_idx_q;
  idx_t level_idx_d;
  logic map_ended_q;
  idx_t map_end_idx_q;
  logic [2:0] group_q;
  logic [2:0] issue_group;
  logic [2:0] group_d;
  logic [4:0] suffix_left_q;
  logic [4:0] issue_suffix_left;
  logic [4:0] suffix_left_d;
  logic [CtxW-1:0] sig_base_q;
  logic [CtxW-1:0] last_base_q;
  logic [CtxW-1:0] abs_base_q;
  logic [CtxW-1:0] prefix_ctx_q;
  logic prefix_odd_q;
  logic issue_prefix_odd;
  logic prefix_odd_d;
  logic req_held_q;
  logic halt_q;
  logic fail_q;

  // result state
  logic cbf_q;
  logic [3:0] prefix_q;
  logic prefix_ended_q;
  logic [3:0] suffix_k_q;
  logic unary_ended_q;
  logic [14:0] suffix_q;
  logic [2:0] eq1_count_q;
  logic [2:0] gt1_count_q;
  logic [15:0][CoefW-1:0] coef_q;
  slp_err_ev_t err_q;

  // record output
  rec_state_e rec_state_q;
  logic [15:0][CoefW-1:0] rec_coef_q;
  slp_rec_hdr_t rec_hdr_q;

  // descriptors
  logic desc_push;
  slp_avc_desc_t desc_in;
  logic desc_valid;
  slp_avc_desc_t desc_head;
  logic [DescCountW-1:0] desc_count;
  logic desc_room;
  logic desc_clear;
  logic desc_at_most_one;
  logic desc_exactly_two;

  logic take_block;
  logic accept;
  logic result_take;
  logic sig_result;
  logic prefix_result;
  logic map_ends;
  logic anchor_known;
  logic anchor_ended;
  logic cbf_zero;
  logic prefix_end;
  logic [3:0] prefix_total;
  logic unary_end;
  logic [3:0] suffix_k_next;
  logic [4:0] suffix_left_next;
  logic prefix_full;
  logic err_now;
  slp_err_e err_code;
  logic done;
  logic [1:0] cbf_inc;
  logic cbf_ready;
  logic cbf_idle;
  logic store_cbf;
  logic [15:0] levels_left;
  logic [2:0] group_bins;
  logic [2:0] gt1_cap;
  logic [2:0] eq1_inc;
  logic unused_inputs;
  logic level_done;
  logic [14:0] suffix_next;
  logic [CoefW-1:0] level_value;
  logic req_valid;
  logic range_wait;
  logic block_end;
  logic no_room;
  logic [LenW-1:0] room_q;

  // coded_block_flag contexts and units
  slp_avc_cbf u_cbf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start_i),
      .abort_i         (abort_i),
      .unit_i          (unit_i),
      .unit_valid_i    (unit_valid_i),
      .unit_ready_o    (unit_ready_o),
      .nbr_i           ('0),
      .between_blocks_i(state_q == WalkIdle && !halt_q),
      .nbr_req_o       (nbr_req_o),
      .nbr_ready_i     (nbr_ready_i),
      .nbr_rsp_valid_i (nbr_rsp_valid_i),
      .nbr_rsp_i       (nbr_rsp_i),
      .cat_i           (block_q.cat),
      .blk_idx_i       (block_q.blk_idx),
      .c_idx_i         (block_q.c_idx),
      .ctx_inc_o       (cbf_inc),
      .store_i         (store_cbf),
      .store_cbf_i     (bin_res_i.value[0]),
      .ready_o         (cbf_ready),
      .idle_o          (cbf_idle)
  );

  // results

  assign result_take = bin_res_valid_i && desc_valid && !halt_q && !abort_i;

  // a significance request that follows the end of the map carried the first prefix bin
  assign sig_result = result_take && desc_head.kind == DescSig && !map_ended_q;
  assign prefix_result = result_take && !bin_res_i.dropped &&
      (desc_head.kind == DescPrefix || (desc_head.kind == DescSig && map_ended_q));
  assign map_ends = sig_result && !bin_res_i.dropped &&
      ((bin_res_i.count == 3'd2 && bin_res_i.value[1]) || desc_head.slot + 4'd1 == last_idx_q);

  // the full prefix is found from the registered count, to keep the adder off the request path
  always_comb begin
    logic two_bins;
    logic last_bin;
    logic [2:0] ones_onehot;
    two_bins = (bin_res_i.count == 3'd2);
    last_bin = two_bins ? bin_res_i.value[1] : bin_res_i.value[0];
    ones_onehot[2] = two_bins && bin_res_i.value[1];
    ones_onehot[1] = bin_res_i.value[0] && !ones_onehot[2];
    ones_onehot[0] = !bin_res_i.value[0];
    prefix_total = prefix_q + 4'(bin_res_i.value[0]) + 4'(ones_onehot[2]);
    prefix_full = (prefix_q == 4'(AvcPrefixMax - 2) && ones_onehot[2]) ||
        (prefix_q == 4'(AvcPrefixMax - 1) && ones_onehot[1]) ||
        (prefix_q == 4'(AvcPrefixMax) && ones_onehot[0]);
    prefix_end = prefix_result && (!last_bin || prefix_full);
  end

  // a unary group commits up to and including its first 0
  always_comb begin
    logic [2:0] count;
    logic ended;
    count = bin_res_i.count;
    ended = (count != 3'd0) && !bin_res_i.value[4'(count)-4'd1];
    suffix_k_next = suffix_k_q + 4'(ended ? count - 3'd1 : count);
    suffix_left_next = 5'(suffix_k_q) + 5'(count);
    unary_end = result_take && desc_head.kind == DescUnary && !bin_res_i.dropped && ended;
  end

  assign store_cbf = result_take && desc_head.kind == DescCbf;

  // coefficient completion at its sign
  always_comb begin
    logic [14:0] suffix;
    logic sign;
    logic finish;
    logic [MagW-1:0] magnitude;

    suffix = suffix_q;
    sign = bin_res_i.value[0];
    finish = 1'b0;
    err_now = 1'b0;
    err_code = ErrNone;
    if (result_take && !bin_res_i.dropped && state_q != WalkFail && !fail_q) begin
      if (desc_head.kind == DescSuffix) begin
        for (int j = 0; j < 4; j++) begin
          if (j < int'(desc_head.width)) begin
            if (desc_head.sign && j == int'(desc_head.width) - 1) begin
              sign = bin_res_i.value[j];
            end else begin
              suffix = {suffix[13:0], bin_res_i.value[j]};
            end
          end
        end
        finish = desc_head.sign;
      end else if (desc_head.kind == DescSign) begin
        finish = 1'b1;
      end else if (desc_head.kind == DescUnary && !unary_end && desc_head.group == 2'd3) begin
        err_now  = 1'b1;
        err_code = ErrEgkPrefix;
      end
    end
    if (prefix_q == 4'(AvcPrefixMax)) begin
      magnitude = MagW'(AvcPrefixMax) + MagW'((1 << suffix_k_q) - 1) + MagW'(suffix) + MagW'(1);
    end else begin
      magnitude = MagW'(prefix_q) + MagW'(1);
    end
    if (finish && (magnitude > MagW'(32768) || (magnitude == MagW'(32768) && !sign))) begin
      err_now  = 1'b1;
      err_code = ErrLevelRange;
    end
    level_done  = finish;
    suffix_next = suffix;
    level_value = sign ? CoefW'(-magnitude) : CoefW'(magnitude);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbf_q <= 1'b0;
      prefix_q <= '0;
      prefix_ended_q <= 1'b0;
      suffix_k_q <= '0;
      unary_ended_q <= 1'b0;
      suffix_q <= '0;
      eq1_count_q <= '0;
      gt1_count_q <= '0;
      coef_q <= '0;
      err_q <= '0;
    end else begin
      err_q <= '{
          valid: (err_now || no_room) && !abort_i,
          code: no_room ? ErrRecordOverflow : err_code
      };
      if (job_start_i || take_block) begin
        cbf_q <= 1'b0;
        prefix_q <= '0;
        prefix_ended_q <= 1'b0;
        suffix_k_q <= '0;
        unary_ended_q <= 1'b0;
        suffix_q <= '0;
        eq1_count_q <= '0;
        gt1_count_q <= '0;
        coef_q <= '0;
      end else begin
        if (accept && issue_state == WalkPrefix0) begin
          prefix_ended_q <= 1'b0;
          unary_ended_q  <= 1'b0;
        end
        if (store_cbf) begin
          cbf_q <= bin_res_i.value[0];
        end
        if (prefix_result) begin
          prefix_q <= prefix_total;
        end
        if (prefix_end) begin
          prefix_ended_q <= 1'b1;
          if (prefix_total == 4'd0) begin
            eq1_count_q <= (eq1_count_q == 3'd4) ? eq1_count_q : eq1_count_q + 3'd1;
          end else begin
            gt1_count_q <= (gt1_count_q == 3'd4) ? gt1_count_q : gt1_count_q + 3'd1;
          end
        end
        if (result_take && desc_head.kind == DescUnary && !bin_res_i.dropped) begin
          suffix_k_q <= suffix_k_next;
        end
        if (unary_end) begin
          unary_ended_q <= 1'b1;
        end
        if (result_take && desc_head.kind == DescSuffix) begin
          suffix_q <= suffix_next;
        end
        if (level_done) begin
          coef_q[desc_head.slot] <= level_value;
          prefix_q <= '0;
          suffix_k_q <= '0;
          suffix_q <= '0;
        end
        if (done) begin
          coef_q <= '0;
        end
      end
    end
  end

  // issue

  assign levels_left = sig_map_q & ((16'd1 << level_idx_q) - 16'd1);

  // numDecodAbsLevelEq1 and numDecodAbsLevelGt1 as the prefix contexts see them
  assign eq1_inc = (gt1_count_q != 3'd0) ? 3'd0 : (eq1_count_q >= 3'd3) ? 3'd4 : eq1_count_q + 3'd1;

  always_comb begin
    logic [2:0] limit;
    limit   = (block_q.cat == 3'd3) ? 3'd3 : 3'd4;
    gt1_cap = (gt1_count_q > limit) ? limit : gt1_count_q;
  end

  // The request for list index pos_q is sent once the result two requests back is in
  // (the flag for pos_q 1). Only the previous request may then be in flight.
  assign anchor_known = desc_at_most_one || (desc_exactly_two && result_take);
  assign cbf_zero = (pos_q == 4'd1) && (store_cbf ? !bin_res_i.value[0] : !cbf_q);

  always_comb begin
    idx_t source;
    source = map_ends ? desc_head.slot : map_end_idx_q;
    anchor_ended = (map_ended_q || map_ends) && (source == pos_q - 4'd2);
  end

  // decisions that wait for a result take it in the cycle it arrives
  always_comb begin
    issue_state = state_q;
    issue_group = group_q;
    issue_suffix_left = suffix_left_q;
    issue_prefix_odd = prefix_odd_q;
    unique case (state_q)
      WalkSig: begin
        if (anchor_known) begin
          if (cbf_zero) begin
            issue_state = WalkDone;
          end else if (anchor_ended) begin
            issue_state = WalkPrefix;
            issue_group = 3'd1;
            issue_prefix_odd = 1'b1;
          end else if (pos_q == last_idx_q) begin
            issue_state = WalkPrefix0;
          end
        end
      end
      WalkPrefix: begin
        // a group on offer is kept until taken, then the end is followed
        if (req_held_q) begin
        end else if (prefix_ended_q) begin
          issue_state = (prefix_q == 4'(AvcPrefixMax)) ? WalkUnary : WalkSign;
          issue_group = '0;
        end else if (prefix_end) begin
          issue_state = prefix_full ? WalkUnary : WalkSign;
          issue_group = '0;
        end
      end
      WalkUnary: begin
        if (req_held_q) begin
        end else if ((prefix_ended_q && prefix_q != 4'(AvcPrefixMax)) ||
                     (prefix_end && !prefix_full)) begin
          issue_state = WalkSign;
        end else if (unary_ended_q) begin
          issue_state = WalkSuffix;
          issue_suffix_left = 5'(suffix_k_q) + 5'd1;
        end else if (unary_end) begin
          issue_state = WalkSuffix;
          issue_suffix_left = suffix_left_next;
        end
      end
      default: begin
      end
    endcase
    // An error stops the walk from the next cycle, which keeps the level check off the request
    // path. A request already on offer stays valid until the engine takes it or the abort comes.
    if ((err_q.valid || fail_q) && !req_held_q) begin
      issue_state = WalkFail;
    end
  end

  // engine request
  slp_avc_dec_req #(
      .PrefixGroups(PrefixGroups),
      .UnaryGroups (UnaryGroups)
  ) u_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (issue_state),
      .group_i        (issue_group),
      .suffix_left_i  (issue_suffix_left),
      .prefix_odd_i   (issue_prefix_odd),
      .cat_i          (block_q.cat),
      .field_i        (field_q),
      .pos_i          (pos_q),
      .level_idx_i    (level_idx_q),
      .sig_base_i     (sig_base_q),
      .last_base_i    (last_base_q),
      .abs_base_i     (abs_base_q),
      .prefix_ctx_i   (prefix_ctx_q),
      .eq1_inc_i      (eq1_inc),
      .gt1_cap_i      (gt1_cap),
      .cbf_inc_i      (cbf_inc),
      .anchor_known_i (anchor_known),
      .desc_room_i    (desc_room),
      .halt_i         (halt_q),
      .abort_i        (abort_i),
      .bin_req_o      (bin_req_o),
      .bin_req_valid_o(req_valid),
      .desc_o         (desc_in),
      .group_bins_o   (group_bins)
  );

  // A level whose EG0 prefix has the most ones allowed may be out of range, which its sign
  // decides. The next coefficient waits for that result, so that the range error comes before
  // any error of a later bin. No such request can be on offer when the wait begins, because the
  // suffix groups come first.
  assign range_wait = (suffix_k_q == 4'(AvcEg0PrefixMax)) && (issue_state == WalkPrefix0) &&
      !req_held_q;
  assign bin_req_valid_o = req_valid && !range_wait;
  assign accept = bin_req_valid_o && bin_req_ready_i;
  assign desc_push = accept;

  // next state
  always_comb begin
    state_d = issue_state;
    pos_d = pos_q;
    level_idx_d = level_idx_q;
    group_d = issue_group;
    suffix_left_d = issue_suffix_left;
    prefix_odd_d = issue_prefix_odd;
    if (accept) begin
      unique case (issue_state)
        WalkCbf:   state_d = WalkSig0;
        WalkSig0: begin
          state_d = WalkSig;
          pos_d   = pos_q + 4'd1;
        end
        WalkSig:   pos_d = pos_q + 4'd1;
        WalkPrefix0: begin
          state_d = WalkPrefix;
          group_d = 3'd1;
          prefix_odd_d = 1'b0;
        end
        // the EG0 prefix goes on from the last group, dropped when the level ended sooner
        WalkPrefix: begin
          group_d = issue_group + 3'd1;
          if (issue_group == 3'(PrefixGroups) - 3'(!issue_prefix_odd)) begin
            state_d = WalkUnary;
            group_d = '0;
          end
        end
        WalkUnary: group_d = issue_group + 3'd1;
        WalkSuffix: begin
          suffix_left_d = issue_suffix_left - 5'(group_bins);
        end
        default: begin
        end
      endcase
      if (issue_state == WalkSign || (issue_state == WalkSuffix && issue_suffix_left <= 5'd4)) begin
        if (levels_left != '0) begin
          level_idx_d = top_bit(levels_left);
          state_d = WalkPrefix0;
        end else begin
          state_d = WalkDone;
        end
      end
    end
    if (done) begin
      state_d = WalkIdle;
    end
  end

  // The block's records are judged against the room left at its end, so an overflow comes
  // before any error of a later block.
  assign block_end = (state_q == WalkDone) && (desc_count == '0) && (rec_state_q == OutIdle) &&
      !halt_q && !abort_i && !err_q.valid && !fail_q;
  assign no_room = block_end && (room_q < block_record_bytes(SbCountW'(cbf_q)));
  assign done = block_end && !no_room;
  assign take_block = resid_valid_i && resid_ready_o;
  assign resid_ready_o = (state_q == WalkIdle || done) && cbf_ready && !halt_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      block_q <= '0;
      field_q <= 1'b0;
      last_idx_q <= '0;
      pos_q <= '0;
      sig_map_q <= '0;
      level_idx_q <= '0;
      group_q <= '0;
      suffix_left_q <= '0;
      sig_base_q <= '0;
      last_base_q <= '0;
      abs_base_q <= '0;
      prefix_ctx_q <= '0;
      map_ended_q <= 1'b0;
      map_end_idx_q <= '0;
      prefix_odd_q <= 1'b0;
      req_held_q <= 1'b0;
      halt_q <= 1'b0;
      fail_q <= 1'b0;
    end else if (job_start_i) begin
      state_q <= WalkIdle;
      req_held_q <= 1'b0;
      halt_q <= 1'b0;
      fail_q <= 1'b0;
    end else if (abort_i || halt_q) begin
      state_q <= WalkIdle;
      req_held_q <= 1'b0;
      halt_q <= 1'b1;
      fail_q <= 1'b0;
    end else if (take_block) begin
      state_q <= WalkCbf;
      block_q <= resid_i;
      field_q <= job_cfg_i.field_pic;
      last_idx_q <= last_index(resid_i.cat);
      pos_q <= '0;
      sig_map_q <= '0;
      level_idx_q <= '0;
      group_q <= '0;
      suffix_left_q <= '0;
      sig_base_q <= CtxW'(job_cfg_i.field_pic ? AvcSigFieldOffset : AvcSigFrameOffset) + sig_offset(
          resid_i.cat
      );
      last_base_q <= CtxW'(job_cfg_i.field_pic ? AvcLastFieldOffset : AvcLastFrameOffset) +
          sig_offset(
          resid_i.cat
      );
      abs_base_q <= CtxW'(AvcAbsOffset) + abs_offset(resid_i.cat);
      prefix_ctx_q <= CtxW'(AvcAbsOffset) + abs_offset(resid_i.cat) + CtxW'(5);
      map_ended_q <= 1'b0;
      map_end_idx_q <= '0;
      prefix_odd_q <= 1'b0;
      req_held_q <= 1'b0;
    end else begin
      // prefix bins 1 to 13 keep the context of their coefficient's first group
      if (accept && issue_state == WalkPrefix0) begin
        prefix_ctx_q <= bin_req_o.ctx_b[1];
      end

      // significance results, in list order
      if (sig_result && !bin_res_i.dropped) begin
        sig_map_q[desc_head.slot] <= (bin_res_i.count == 3'd2);
      end
      if (map_ends) begin
        map_ended_q   <= 1'b1;
        map_end_idx_q <= desc_head.slot;
        if (bin_res_i.count == 3'd2 && bin_res_i.value[1]) begin
          level_idx_q <= desc_head.slot;
        end else begin
          sig_map_q[last_idx_q] <= 1'b1;
          level_idx_q <= last_idx_q;
        end
      end else begin
        level_idx_q <= level_idx_d;
      end

      state_q <= state_d;
      pos_q <= pos_d;
      group_q <= group_d;
      suffix_left_q <= suffix_left_d;
      prefix_odd_q <= prefix_odd_d;
      req_held_q <= bin_req_valid_o && !bin_req_ready_i;
      fail_q <= fail_q || err_q.valid;
    end
  end

  // requests in flight
  assign desc_clear = job_start_i || abort_i || halt_q;

  slp_avc_dec_desc #(
      .Depth(DescDepth)
  ) u_desc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (desc_clear),
      .push_i       (desc_push),
      .push_desc_i  (desc_in),
      .pop_i        (result_take),
      .head_valid_o (desc_valid),
      .head_o       (desc_head),
      .count_o      (desc_count),
      .room_o       (desc_room),
      .at_most_one_o(desc_at_most_one),
      .exactly_two_o(desc_exactly_two)
  );

  // records

  // record room left to the job, taken by each block at its done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else if (job_start_i) begin
      room_q <= job_cfg_i.record_len;
    end else if (done) begin
      room_q <= room_q - block_record_bytes(SbCountW'(cbf_q));
    end
  end

  // A block's beats are loaded at its done pulse, and an abort lets them drain, because the port
  // answers the block once its header has passed the writer's capacity check. The job closes once
  // they are written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_state_q <= OutIdle;
      rec_coef_q  <= '0;
      rec_hdr_q   <= '0;
    end else if (job_start_i) begin
      rec_state_q <= OutIdle;
    end else if (done) begin
      rec_state_q <= cbf_q ? OutLow : OutHeader;
      rec_coef_q <= coef_q;
      rec_hdr_q <= '0;
      rec_hdr_q.magic <= RecordMagic;
      rec_hdr_q.standard <= 1'b0;
      rec_hdr_q.cbf <= cbf_q;
      rec_hdr_q.size_or_cat <= block_q.cat;
      rec_hdr_q.blk_idx <= block_q.blk_idx;
      rec_hdr_q.c_idx <= block_q.c_idx;
      rec_hdr_q.sb_count <= SbCountW'(cbf_q);
      rec_hdr_q.blk_tag <= block_q.blk_tag;
      rec_hdr_q.bitmap <= 64'(cbf_q);
    end else if (rec_ready_i) begin
      unique case (rec_state_q)
        OutLow: rec_state_q <= OutHigh;
        OutHigh: rec_state_q <= OutHeader;
        OutHeader: rec_state_q <= OutIdle;
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    rec_o.hdr = (rec_state_q == OutHeader);
    unique case (rec_state_q)
      OutLow:  rec_o.data = rec_coef_q[7:0];
      OutHigh: rec_o.data = rec_coef_q[15:8];
      default: rec_o.data = rec_hdr_q;
    endcase
  end

  assign rec_valid_o = (rec_state_q != OutIdle);

  assign unused_inputs = ^{job_cfg_i, block_q.log2_size, block_q.scan_idx, block_q.tq_bypass};

  assign done_valid_o = done;
  assign done_cbf_o = cbf_q;
  assign done_sb_count_o = SbCountW'(cbf_q);
  assign err_o = err_q;
  assign idle_o = (state_q == WalkIdle) && (desc_count == '0) && (rec_state_q == OutIdle) &&
      cbf_idle;

  // checks
  `SLP_ASSERT(rec_hold, rec_valid_o && !rec_ready_i && !abort_i |=> rec_valid_o || abort_i)
  `SLP_ASSERT(rec_stable, rec_valid_o && !rec_ready_i && !abort_i |=> $stable(rec_o) || abort_i)
  `SLP_ASSERT(req_hold,
              bin_req_valid_o && !bin_req_ready_i && !abort_i |=> bin_req_valid_o || abort_i)
  `SLP_ASSERT(req_stable, bin_req_valid_o && !bin_req_ready_i && !abort_i |=> $stable(bin_req_o)
                          || abort_i)
  `SLP_ASSERT(quiet_after_error, fail_q |-> !bin_req_valid_o || req_held_q)
  `SLP_ASSERT(range_wait_not_offered,
              req_held_q && state_q == WalkPrefix0 |-> suffix_k_q != 4'(AvcEg0PrefixMax))
  `SLP_ASSERT(
      unary_after_full_prefix,
      result_take && desc_head.kind == DescUnary && !bin_res_i.dropped |-> prefix_q == 4'(AvcPrefixMax))
  `SLP_ASSERT(one_map_end, map_ends |-> !map_ended_q)
  `SLP_ASSERT(map_in_list, sig_result |-> desc_head.slot < last_idx_q)
  `SLP_ASSERT(block_in_idle, take_block |-> state_q == WalkIdle || done)
  `SLP_ASSERT_KNOWN(rec_valid_known, rec_valid_o)

endmodule
