module slp_hevc_dec_res
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic sign_hiding_i,
    input logic [LenW-1:0] room_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the descriptor also carries fields that only the request side reads
    input slp_hevc_desc_t head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic take_i,
    input slp_bin_res_t bin_res_i,
    output slp_hevc_decoded_t decoded_o,
    output logic sub_block_valid_o,
    output slp_hevc_sb_t sub_block_o,
    output slp_rem_raw_t [15:0] sub_block_rem_o,
    output logic hdr_valid_o,
    output slp_rec_hdr_t hdr_o,
    output logic hdr_blk_id_o,
    output logic range_risk_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned RemStateW = $bits(slp_rem_state_t);

  typedef struct packed {
    logic active;
    logic blk_id;
    slp_resid_t blk;
    logic [3:0] x_prefix;
    logic [3:0] y_prefix;
    logic x_done;
    logic y_done;
    logic [5:0] suffix_bits;
    logic [2:0] suffix_count;
    logic last_ready;
    logic [SbIdxW-1:0] last_sb;
    logic [3:0] last_pos;
    logic [63:0] csbf;
    logic [63:0] listed;
    logic [SbCountW-1:0] sb_count;
    logic [SbIdxW-1:0] sub_block;
    logic in_sub_block;
    logic [15:0] sig;
    logic [4:0] sig_count;
    logic [3:0] sig_first;
    logic [3:0] sig_last;
    logic sig_done;
    logic [7:0] gt1;
    logic [3:0] gt1_count;
    logic [3:0] gt1_ones;
    logic [2:0] gt2_rank;
    logic gt2;
    logic gt2_seen;
    logic [15:0] sign;
    logic [4:0] sign_count;
    logic rem_started;
    slp_rem_state_t rem;
    slp_rem_raw_t [15:0] rem_raw;
    logic range_risk;
  } state_t;

  state_t state_q;
  state_t state_d;
  logic err_q;
  slp_err_e err_code;
  logic err_now;

  logic [2:0] log2_size;
  logic [1:0] log2_sb_width;
  logic [3:0] cmax;
  logic [2:0] result_count;
  logic [3:0] result_bins;
  logic [3:0] result_pattern;
  slp_rem_state_t rem_state;
  slp_rem_fast_t rem_fast;
  logic rem_done_fast;
  logic rem_err_fast;
  /* verilator lint_off UNUSEDSIGNAL */
  // for checks only: the group's end state in one piece
  slp_rem_state_t rem_whole;
  /* verilator lint_on UNUSEDSIGNAL */
  slp_rem_plan_t plan_q;
  slp_rem_plan_t plan_d;
  logic hidden_q;
  logic gt_done_q;
  logic gt_done_d;
  logic hidden_d;
  logic complete;
  logic fits_listed;
  logic fits_unlisted;
  logic no_room;
  /* verilator lint_off UNUSEDSIGNAL */
  // the closing state, of which the sub-block fields go out
  state_t closing;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [4:0] last_coord(input logic [3:0] prefix, input logic [2:0] length,
                                            input logic [2:0] suffix);
    if (prefix <= 4'd3) begin
      return 5'(prefix);
    end
    return ((5'd2 + 5'(prefix[0])) << length) + 5'(suffix);
  endfunction

  function automatic slp_rem_plan_t make_plan(input logic [3:0] gt1_ones, input logic gt2,
                                              input logic [4:0] sig_count);
    slp_rem_plan_t plan;
    plan.has3  = (gt1_ones != '0) && gt2;
    plan.twos  = (gt1_ones != '0) ? gt1_ones - 4'd1 : 4'd0;
    plan.count = 5'(plan.has3) + 5'(plan.twos) + ((sig_count > 5'd8) ? sig_count - 5'd8 : 5'd0);
    return plan;
  endfunction

  // every greater1 flag and the greater2 flag that the significance map calls for are in
  function automatic logic gt_ready(input logic sig_done, input logic [4:0] sig_count,
                                    input logic [3:0] gt1_count, input logic [3:0] gt1_ones,
                                    input logic gt2_seen);
    logic [3:0] gt1_needed;
    gt1_needed = (sig_count > 5'd8) ? 4'd8 : sig_count[3:0];
    return sig_done && (gt1_count == gt1_needed) && (gt1_ones == '0 || gt2_seen);
  endfunction

  function automatic state_t clear_sub_block(input state_t state);
    state_t cleared;
    cleared = state;
    cleared.sig = '0;
    cleared.sig_count = '0;
    cleared.sig_first = '0;
    cleared.sig_last = '0;
    cleared.sig_done = 1'b0;
    cleared.gt1 = '0;
    cleared.gt1_count = '0;
    cleared.gt1_ones = '0;
    cleared.gt2_rank = '0;
    cleared.gt2 = 1'b0;
    cleared.gt2_seen = 1'b0;
    cleared.sign = '0;
    cleared.sign_count = '0;
    cleared.rem_started = 1'b0;
    cleared.rem = '0;
    cleared.range_risk = 1'b0;
    return cleared;
  endfunction

  function automatic state_t add_sig(input state_t state, input logic [3:0] pos, input logic value);
    state_t added;
    added = state;
    if (value) begin
      added.sig[pos]  = 1'b1;
      added.sig_count = state.sig_count + 5'd1;
      added.sig_first = pos;
      if (state.sig_count == '0) begin
        added.sig_last = pos;
      end
    end
    return added;
  endfunction

  assign log2_size = state_q.blk.log2_size;
  assign log2_sb_width = 2'(log2_size - 3'd2);
  assign cmax = {log2_size, 1'b0} - 4'd1;
  assign result_count = bin_res_i.count;
  assign result_bins = bin_res_i.value[3:0];
  // The parse state is zero but for its done flag until the first remaining-level bin of
  // a sub-block, as rem_start gives it, so only that flag needs the plan. This keeps
  // the select off the other bits, which lead into the request's commit tables.
  always_comb begin
    rem_state = state_q.rem;
    rem_state.done = state_q.rem_started ? state_q.rem.done : (plan_q.count == '0);
  end
  // the end of a group decides from the flags that the request side formed by pattern, so
  // that the close of the sub-block does not wait for the parse
  always_comb begin
    rem_done_fast = rem_state.done;
    rem_err_fast  = rem_state.err;
    if (head_i.kind == DescRem && result_count > head_i.skip && !rem_state.done) begin
      rem_done_fast = head_i.done_mask[result_pattern];
      rem_err_fast  = head_i.err_mask[result_pattern];
    end
  end

  assign rem_whole = rem_pair(
      rem_pair(
          rem_state, plan_q, head_i.skip, 3'd0, result_pattern[1:0]
      ),
      plan_q,
      head_i.skip,
      3'd2,
      result_pattern[3:2]
  );

  always_comb begin
    case (result_count)
      3'd0: result_pattern = 4'h0;
      3'd1: result_pattern = {3'b0, result_bins[0]};
      3'd2: result_pattern = {2'b0, result_bins[1:0]};
      3'd3: result_pattern = {1'b0, result_bins[2:0]};
      default: result_pattern = result_bins;
    endcase
  end

  always_comb begin
    logic [4:0] last_x;
    logic [4:0] last_y;
    logic [2:0] x_suffix_length;
    logic [2:0] y_suffix_length;
    logic [4:0] swap;
    logic [2:0] x_suffix;
    logic [2:0] y_suffix;
    logic [5:0] pos;
    logic finished;
    slp_rem_raw_t raw;
    logic [3:0] rem_index;
    logic alt_is_csbf;

    state_d = state_q;
    hdr_o = '0;
    hdr_o.magic = RecordMagic;
    hdr_o.standard = 1'b1;
    hdr_o.cbf = 1'b1;
    hdr_o.tq_bypass = state_q.blk.tq_bypass;
    hdr_o.size_or_cat = state_q.blk.log2_size;
    hdr_o.c_idx = state_q.blk.c_idx;
    hdr_o.scan_idx = state_q.blk.scan_idx;
    hdr_o.blk_tag = state_q.blk.blk_tag;
    err_now = 1'b0;
    err_code = ErrNone;
    complete = 1'b0;
    last_x = '0;
    last_y = '0;
    swap = '0;
    x_suffix = '0;
    y_suffix = '0;
    pos = '0;
    x_suffix_length = '0;
    y_suffix_length = '0;
    finished = 1'b0;
    raw = '0;
    rem_index = '0;
    rem_fast = '0;
    alt_is_csbf = !state_q.in_sub_block;

    if (take_i && !err_q && !bin_res_i.dropped) begin
      if (head_i.start) begin
        state_d = clear_sub_block(state_q);
        state_d.active = 1'b1;
        state_d.blk_id = head_i.blk_id;
        state_d.blk = head_i.resid;
        state_d.x_prefix = '0;
        state_d.y_prefix = '0;
        state_d.x_done = 1'b0;
        state_d.y_done = 1'b0;
        state_d.suffix_bits = '0;
        state_d.suffix_count = '0;
        state_d.last_ready = 1'b0;
        state_d.csbf = '0;
        state_d.listed = '0;
        state_d.sb_count = '0;
        state_d.in_sub_block = 1'b0;
      end

      case (head_i.kind)
        DescLastX, DescLastY: begin
          // prefix bins are ones up to a terminating zero or cMax
          for (int b = 0; b < 2; b++) begin
            if (3'(b) < result_count && result_bins[b]) begin
              if (head_i.kind == DescLastX) begin
                state_d.x_prefix = state_d.x_prefix + 4'd1;
              end else begin
                state_d.y_prefix = state_d.y_prefix + 4'd1;
              end
            end
          end
          if (head_i.kind == DescLastX) begin
            state_d.x_done = (state_d.x_prefix != {head_i.pos[2:0], 1'b0} + 4'(result_count)) ||
                (state_d.x_prefix == cmax);
          end else begin
            state_d.y_done = (state_d.y_prefix != {head_i.pos[2:0], 1'b0} + 4'(result_count)) ||
                (state_d.y_prefix == cmax);
          end
        end
        DescSuffix: begin
          for (int b = 0; b < 4; b++) begin
            if (3'(b) < result_count) begin
              state_d.suffix_bits = {state_d.suffix_bits[4:0], result_bins[b]};
            end
          end
          state_d.suffix_count = state_q.suffix_count + result_count;
        end
        DescCsbf, DescAlt: begin
          if (head_i.kind == DescCsbf || alt_is_csbf) begin
            if (result_bins[0]) begin
              pos = scan_pos(log2_sb_width, state_q.blk.scan_idx, state_q.sub_block);
              state_d.csbf[map_bit(log2_sb_width, pos[2:0], pos[5:3])] = 1'b1;
              state_d.in_sub_block = 1'b1;
            end else begin
              // an empty sub-block; the next one has csbf unless it is sub-block 0
              state_d.sub_block = state_q.sub_block - 1'b1;
              state_d.in_sub_block = (state_q.sub_block == SbIdxW'(1));
            end
          end else begin
            state_d = add_sig(state_d, 4'd15, result_bins[0]);
            if (result_count == 3'd2) begin
              state_d = add_sig(state_d, 4'd14, result_bins[1]);
            end
          end
        end
        DescSig: begin
          state_d = add_sig(state_d, head_i.pos, result_bins[0]);
          if (result_count == 3'd2) begin
            state_d = add_sig(state_d, head_i.pos - 4'd1, result_bins[1]);
          end else if (head_i.infer_dc && !result_bins[0]) begin
            state_d = add_sig(state_d, 4'd0, 1'b1);
          end
          state_d.sig_done = (head_i.pos <= 4'd1);
        end
        DescGt1: begin
          for (int b = 0; b < 2; b++) begin
            if (3'(b) < result_count) begin
              state_d.gt1[{head_i.pos[1:0], 1'(b)}] = result_bins[b];
              if (result_bins[b]) begin
                if (state_d.gt1_ones == '0) begin
                  state_d.gt2_rank = {head_i.pos[1:0], 1'(b)};
                end
                state_d.gt1_ones = state_d.gt1_ones + 4'd1;
              end
            end
          end
          state_d.gt1_count = state_q.gt1_count + 4'(result_count);
        end
        DescGt2: begin
          state_d.gt2 = result_bins[0];
          state_d.gt2_seen = 1'b1;
        end
        DescSign, DescRem: begin
          state_d.rem = rem_state;
          for (int b = 0; b < 4; b++) begin
            if (3'(b) < result_count && (head_i.kind == DescSign || 3'(b) < head_i.skip)) begin
              state_d.sign[state_d.sign_count[3:0]] = result_bins[b];
              state_d.sign_count = state_d.sign_count + 5'd1;
            end
          end

          // levels in two halves of two bins: the first from the registered state, the
          // second from the request's state after the first two bins of this pattern
          if (head_i.kind == DescRem) begin
            rem_fast = rem_fast_in(rem_state, plan_q);
            for (int b = 0; b < 4; b++) begin
              if (b == 2) begin
                rem_fast = rem_fast_in(head_i.group_mid[result_pattern[1:0]], plan_q);
              end
              if (3'(b) < result_count && 3'(b) >= head_i.skip && !rem_fast.state.done) begin
                rem_index = rem_fast.state.idx[3:0];
                rem_fast = rem_fast_step(rem_fast, plan_q, result_bins[b], finished, raw);
                state_d.rem_started = 1'b1;
                if (finished) begin
                  state_d.rem_raw[rem_index] = raw;
                  if (rem_range_risk(raw.ones, raw.rice)) begin
                    state_d.range_risk = 1'b1;
                  end
                end
              end
            end
            state_d.rem = rem_fast.state;
            if (rem_range_risk(state_d.rem.ones, state_d.rem.rice)) begin
              state_d.range_risk = 1'b1;
            end
          end
          if (rem_err_fast) begin
            err_now  = 1'b1;
            err_code = ErrEgkPrefix;
          end
        end
        default: ;
      endcase

      // last position once both prefixes and their suffixes are in
      x_suffix_length = last_suffix_length(state_d.x_prefix);
      y_suffix_length = last_suffix_length(state_d.y_prefix);
      if (state_d.active && !state_d.last_ready && state_d.x_done && state_d.y_done &&
          state_d.suffix_count == x_suffix_length + y_suffix_length) begin
        y_suffix = 3'(state_d.suffix_bits & ((6'd1 << y_suffix_length) - 6'd1));
        x_suffix = 3'(state_d.suffix_bits >> y_suffix_length);
        last_x   = last_coord(state_d.x_prefix, x_suffix_length, x_suffix);
        last_y   = last_coord(state_d.y_prefix, y_suffix_length, y_suffix);
        if (state_d.blk.scan_idx == 2'd2) begin
          swap   = last_x;
          last_x = last_y;
          last_y = swap;
        end
        if ({1'b0, last_x} >= (6'd1 << state_d.blk.log2_size) ||
            {1'b0, last_y} >= (6'd1 << state_d.blk.log2_size)) begin
          err_now  = 1'b1;
          err_code = ErrLastPos;
        end
        state_d.last_sb = scan_index(2'(state_d.blk.log2_size - 3'd2), state_d.blk.scan_idx,
                                     last_x[4:2], last_y[4:2]);
        state_d.last_pos =
            scan_index(2'd2, state_d.blk.scan_idx, {1'b0, last_x[1:0]}, {1'b0, last_y[1:0]}) [3:0];
        state_d.last_ready = 1'b1;
        state_d.sub_block = state_d.last_sb;
        state_d.in_sub_block = 1'b1;
        state_d.csbf[map_bit(2'(state_d.blk.log2_size-3'd2), last_x[4:2], last_y[4:2])] = 1'b1;
        state_d = add_sig(state_d, state_d.last_pos, 1'b1);
        state_d.sig_done = (state_d.last_pos == 4'd0);
      end
    end

    // sub-block end: every syntax element that the decoded flags call for is in
    plan_d = make_plan(state_d.gt1_ones, state_d.gt2, state_d.sig_count);
    gt_done_d = gt_ready(state_d.sig_done, state_d.sig_count, state_d.gt1_count, state_d.gt1_ones,
                         state_d.gt2_seen);
    hidden_d = sign_hiding_i && !state_d.blk.tq_bypass &&
        (state_d.sig_last - state_d.sig_first > 4'd3);
    if (take_i && !err_q && !err_now && state_d.active && state_d.in_sub_block &&
        state_d.sig_done) begin
      if (state_d.sig_count == '0) begin
        complete = 1'b1;
      end else if (gt_done_d && state_d.sign_count == state_d.sig_count - 5'(hidden_d) &&
                   (plan_d.count == '0 || (state_d.rem_started && rem_done_fast))) begin
        complete = 1'b1;
      end
    end
    closing = state_d;
    if (complete) begin
      if (state_d.sig_count != '0) begin
        pos = scan_pos(log2_sb_width, state_d.blk.scan_idx, state_d.sub_block);
        state_d.listed[map_bit(log2_sb_width, pos[2:0], pos[5:3])] = 1'b1;
        state_d.sb_count = state_d.sb_count + 1'b1;
      end
      hdr_o.bitmap = state_d.listed;
      hdr_o.sb_count = state_d.sb_count;
      state_d = clear_sub_block(state_d);
      if (state_d.sub_block == '0) begin
        state_d.active = 1'b0;
        state_d.last_ready = 1'b0;
        state_d.in_sub_block = 1'b0;
      end else begin
        state_d.sub_block = state_d.sub_block - 1'b1;
        state_d.in_sub_block = (state_d.sub_block == '0);
      end
    end
  end

  // sub-block and header out on the cycle the block's state closes
  assign hdr_blk_id_o = state_q.blk_id;
  // The block's records are judged against the room left when its last sub-block closes, so an
  // overflow comes before any error of a later block. Both outcomes of the closing sub-block
  // are compared from registers. A flagged sub-block is judged after its range check instead.
  assign fits_unlisted = (room_i >= block_record_bytes(state_q.sb_count));
  assign fits_listed = (room_i >= block_record_bytes(state_q.sb_count + 1'b1));
  assign no_room = complete && (closing.sub_block == '0) && !closing.range_risk &&
      !((closing.sig_count != '0) ? fits_listed : fits_unlisted);

  assign sub_block_valid_o = complete && !no_room && (closing.sig_count != '0);
  assign hdr_valid_o = complete && !no_room && (closing.sub_block == '0);
  assign sub_block_o.sig = closing.sig;
  assign sub_block_o.sig_count = closing.sig_count;
  assign sub_block_o.gt1 = closing.gt1;
  assign sub_block_o.gt2_rank = closing.gt2_rank;
  assign sub_block_o.gt2 = closing.gt2 && (closing.gt1_ones != '0);
  assign sub_block_o.sign = closing.sign;
  assign sub_block_o.hidden = hidden_d;
  assign sub_block_o.scan_idx = closing.blk.scan_idx;
  assign sub_block_o.range_risk = closing.range_risk;
  assign sub_block_rem_o = closing.rem_raw;

  // the open sub-block may hold a level out of range, so later bins wait for its check
  assign range_risk_o = state_q.in_sub_block && state_q.range_risk;

  assign decoded_o.blk_id = state_q.blk_id;
  assign decoded_o.prefix_done = state_q.x_done && state_q.y_done;
  assign decoded_o.x_prefix = state_q.x_prefix;
  assign decoded_o.y_prefix = state_q.y_prefix;
  assign decoded_o.last_ready = state_q.last_ready;
  assign decoded_o.last_sb = state_q.last_sb;
  assign decoded_o.last_pos = state_q.last_pos;
  assign decoded_o.csbf = state_q.csbf;
  assign decoded_o.sub_block = state_q.sub_block;
  assign decoded_o.sig_done = state_q.in_sub_block && state_q.sig_done;
  assign decoded_o.sig_count = state_q.sig_count;
  assign decoded_o.hidden = hidden_q;
  assign decoded_o.gt_done = state_q.in_sub_block && gt_done_q;
  assign decoded_o.plan = plan_q;
  assign decoded_o.rem = rem_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      err_q <= 1'b0;
      plan_q <= '0;
      gt_done_q <= 1'b0;
      hidden_q <= 1'b0;
    end else if (flush_i) begin
      state_q.active <= 1'b0;
      state_q.in_sub_block <= 1'b0;
      state_q.last_ready <= 1'b0;
      state_q.x_done <= 1'b0;
      state_q.y_done <= 1'b0;
      err_q <= 1'b0;
      gt_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      plan_q <= complete ? '0 : plan_d;
      gt_done_q <= complete ? 1'b0 : gt_done_d;
      hidden_q <= complete ? 1'b0 : hidden_d;
      if (err_now || no_room) begin
        err_q <= 1'b1;
      end
    end
  end

  assign err_o.valid = (err_now || no_room) && !err_q;

  `SLP_ASSERT(rem_zero_before_use,
              !state_q.rem_started |-> {1'b0, state_q.rem[RemStateW-2:0]} == '0)

  // the request side formed the group from the state that its result finds here
  `SLP_ASSERT(
      rem_group_source,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> head_i.group_source == rem_state && head_i.group_plan == plan_q)
  `SLP_ASSERT(
      rem_group_has_level_bin,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> result_count > head_i.skip || rem_state.done)
  `SLP_ASSERT(
      rem_flags_by_pattern,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> rem_done_fast == rem_fast.state.done && rem_err_fast == rem_fast.state.err)
  `SLP_ASSERT(
      rem_group_whole,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> rem_fast.state == rem_whole)
  assign err_o.code = no_room ? ErrRecordOverflow : err_code;
  assign idle_o = !state_q.active;

endmodule
