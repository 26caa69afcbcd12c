module slp_hevc_dec_res
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic sign_hiding_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the descriptor also carries fields that only the request side reads
    input slp_hevc_desc_t head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic take_i,
    input slp_bin_res_t bin_res_i,
    output slp_hevc_rs_t rs_o,
    output logic sb_valid_o,
    output slp_hevc_sb_t sb_o,
    output slp_rem_raw_t [15:0] sb_rem_o,
    output logic hdr_valid_o,
    output slp_rec_hdr_t hdr_o,
    output logic hdr_blk_id_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  typedef struct packed {
    logic active;
    logic blk_id;
    slp_resid_t blk;
    logic [3:0] x_prefix;
    logic [3:0] y_prefix;
    logic x_done;
    logic y_done;
    logic [5:0] sfx;
    logic [2:0] sfx_count;
    logic last_ready;
    logic [SbIdxW-1:0] last_sb;
    logic [3:0] last_pos;
    logic [63:0] csbf;
    logic [63:0] listed;
    logic [SbCountW-1:0] sb_count;
    logic [SbIdxW-1:0] sb;
    logic in_sb;
    logic [15:0] sig;
    logic [4:0] sig_count;
    logic [3:0] sig_first;
    logic [3:0] sig_last;
    logic sig_done;
    logic [7:0] gt1;
    logic [3:0] gt1_count;
    logic [3:0] gt1_ones;
    logic [2:0] g2_rank;
    logic gt2;
    logic gt2_seen;
    logic [15:0] sign;
    logic [4:0] sign_count;
    logic rem_on;
    slp_rem_state_t rem;
    slp_rem_raw_t [15:0] rem_val;
  } state_t;

  state_t q;
  state_t d;
  logic err_q;
  slp_err_e err_code;
  logic err_now;

  logic [2:0] log2_size;
  logic [1:0] wl;
  logic [3:0] cmax;
  logic [2:0] fc;
  logic [3:0] fv;
  logic [3:0] pat;
  slp_rem_state_t rem_in;
  slp_rem_fast_t rem_half;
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
  /* verilator lint_off UNUSEDSIGNAL */
  // the closing state, of which the sub-block fields go out
  state_t fin;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [2:0] suffix_len(input logic [3:0] prefix);
    return (prefix > 4'd3) ? 3'(prefix[3:1] - 3'd1) : 3'd0;
  endfunction

  function automatic logic [4:0] last_coord(input logic [3:0] prefix, input logic [2:0] len,
                                            input logic [2:0] suffix);
    if (prefix <= 4'd3) begin
      return 5'(prefix);
    end
    return ((5'd2 + 5'(prefix[0])) << len) + 5'(suffix);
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
    logic [3:0] ngt1;
    ngt1 = (sig_count > 5'd8) ? 4'd8 : sig_count[3:0];
    return sig_done && (gt1_count == ngt1) && (gt1_ones == '0 || gt2_seen);
  endfunction

  function automatic state_t clear_sub_block(input state_t s);
    state_t t;
    t = s;
    t.sig = '0;
    t.sig_count = '0;
    t.sig_first = '0;
    t.sig_last = '0;
    t.sig_done = 1'b0;
    t.gt1 = '0;
    t.gt1_count = '0;
    t.gt1_ones = '0;
    t.g2_rank = '0;
    t.gt2 = 1'b0;
    t.gt2_seen = 1'b0;
    t.sign = '0;
    t.sign_count = '0;
    t.rem_on = 1'b0;
    t.rem = '0;
    return t;
  endfunction

  function automatic state_t add_sig(input state_t s, input logic [3:0] n, input logic value);
    state_t t;
    t = s;
    if (value) begin
      t.sig[n] = 1'b1;
      t.sig_count = s.sig_count + 5'd1;
      t.sig_first = n;
      if (s.sig_count == '0) begin
        t.sig_last = n;
      end
    end
    return t;
  endfunction

  assign log2_size = q.blk.log2_size;
  assign wl = 2'(log2_size - 3'd2);
  assign cmax = {log2_size, 1'b0} - 4'd1;
  assign fc = bin_res_i.count;
  assign fv = bin_res_i.value[3:0];
  // The parse state is zero but for its done flag until the first remaining-level bin of
  // a sub-block, as rem_start gives it, so only that flag needs the plan. This keeps
  // the select off the other bits, which lead into the request's commit tables.
  always_comb begin
    rem_in = q.rem;
    rem_in.done = q.rem_on ? q.rem.done : (plan_q.count == '0);
  end
  // the end of a group decides from the flags that the request side formed by pattern, so
  // that the close of the sub-block does not wait for the parse
  always_comb begin
    rem_done_fast = rem_in.done;
    rem_err_fast  = rem_in.err;
    if (head_i.kind == DescRem && fc > head_i.skip && !rem_in.done) begin
      rem_done_fast = head_i.done_mask[pat];
      rem_err_fast  = head_i.err_mask[pat];
    end
  end

  assign rem_whole = rem_pair(
      rem_pair(rem_in, plan_q, head_i.skip, 3'd0, pat[1:0]), plan_q, head_i.skip, 3'd2, pat[3:2]
  );

  always_comb begin
    case (fc)
      3'd0: pat = 4'h0;
      3'd1: pat = {3'b0, fv[0]};
      3'd2: pat = {2'b0, fv[1:0]};
      3'd3: pat = {1'b0, fv[2:0]};
      default: pat = fv;
    endcase
  end

  always_comb begin
    logic [4:0] last_x;
    logic [4:0] last_y;
    logic [2:0] x_len;
    logic [2:0] y_len;
    logic [4:0] swap;
    logic [2:0] sfx_x;
    logic [2:0] sfx_y;
    logic [5:0] pos;
    logic finished;
    slp_rem_raw_t raw;
    logic [3:0] idx;
    logic alt_is_csbf;

    d = q;
    hdr_o = '0;
    hdr_o.magic = RecordMagic;
    hdr_o.standard = 1'b1;
    hdr_o.cbf = 1'b1;
    hdr_o.tq_bypass = q.blk.tq_bypass;
    hdr_o.size_or_cat = q.blk.log2_size;
    hdr_o.c_idx = q.blk.c_idx;
    hdr_o.scan_idx = q.blk.scan_idx;
    hdr_o.blk_tag = q.blk.blk_tag;
    err_now = 1'b0;
    err_code = ErrNone;
    complete = 1'b0;
    last_x = '0;
    last_y = '0;
    swap = '0;
    sfx_x = '0;
    sfx_y = '0;
    pos = '0;
    x_len = '0;
    y_len = '0;
    finished = 1'b0;
    raw = '0;
    idx = '0;
    rem_half = '0;
    alt_is_csbf = !q.in_sb;

    if (take_i && !err_q && !bin_res_i.dropped) begin
      if (head_i.start) begin
        d = clear_sub_block(q);
        d.active = 1'b1;
        d.blk_id = head_i.blk_id;
        d.blk = head_i.resid;
        d.x_prefix = '0;
        d.y_prefix = '0;
        d.x_done = 1'b0;
        d.y_done = 1'b0;
        d.sfx = '0;
        d.sfx_count = '0;
        d.last_ready = 1'b0;
        d.csbf = '0;
        d.listed = '0;
        d.sb_count = '0;
        d.in_sb = 1'b0;
      end

      case (head_i.kind)
        DescLastX, DescLastY: begin
          // prefix bins are ones up to a terminating zero or cMax
          for (int b = 0; b < 2; b++) begin
            if (3'(b) < fc && fv[b]) begin
              if (head_i.kind == DescLastX) begin
                d.x_prefix = d.x_prefix + 4'd1;
              end else begin
                d.y_prefix = d.y_prefix + 4'd1;
              end
            end
          end
          if (head_i.kind == DescLastX) begin
            d.x_done = (d.x_prefix != {head_i.pos[2:0], 1'b0} + 4'(fc)) || (d.x_prefix == cmax);
          end else begin
            d.y_done = (d.y_prefix != {head_i.pos[2:0], 1'b0} + 4'(fc)) || (d.y_prefix == cmax);
          end
        end
        DescSuffix: begin
          for (int b = 0; b < 4; b++) begin
            if (3'(b) < fc) begin
              d.sfx = {d.sfx[4:0], fv[b]};
            end
          end
          d.sfx_count = q.sfx_count + fc;
        end
        DescCsbf, DescAlt: begin
          if (head_i.kind == DescCsbf || alt_is_csbf) begin
            if (fv[0]) begin
              pos = scan_pos(wl, q.blk.scan_idx, q.sb);
              d.csbf[map_bit(wl, pos[2:0], pos[5:3])] = 1'b1;
              d.in_sb = 1'b1;
            end else begin
              // an empty sub-block; the next one has csbf unless it is sub-block 0
              d.sb = q.sb - 1'b1;
              d.in_sb = (q.sb == SbIdxW'(1));
            end
          end else begin
            d = add_sig(d, 4'd15, fv[0]);
            if (fc == 3'd2) begin
              d = add_sig(d, 4'd14, fv[1]);
            end
          end
        end
        DescSig: begin
          d = add_sig(d, head_i.pos, fv[0]);
          if (fc == 3'd2) begin
            d = add_sig(d, head_i.pos - 4'd1, fv[1]);
          end else if (head_i.dc_var && !fv[0]) begin
            d = add_sig(d, 4'd0, 1'b1);
          end
          d.sig_done = (head_i.pos <= 4'd1);
        end
        DescGt1: begin
          for (int b = 0; b < 2; b++) begin
            if (3'(b) < fc) begin
              d.gt1[{head_i.pos[1:0], 1'(b)}] = fv[b];
              if (fv[b]) begin
                if (d.gt1_ones == '0) begin
                  d.g2_rank = {head_i.pos[1:0], 1'(b)};
                end
                d.gt1_ones = d.gt1_ones + 4'd1;
              end
            end
          end
          d.gt1_count = q.gt1_count + 4'(fc);
        end
        DescGt2: begin
          d.gt2 = fv[0];
          d.gt2_seen = 1'b1;
        end
        DescSign, DescRem: begin
          d.rem = rem_in;
          for (int b = 0; b < 4; b++) begin
            if (3'(b) < fc && (head_i.kind == DescSign || 3'(b) < head_i.skip)) begin
              d.sign[d.sign_count[3:0]] = fv[b];
              d.sign_count = d.sign_count + 5'd1;
            end
          end

          // levels in two halves of two bins: the first from the registered state, the
          // second from the request's state after the first two bins of this pattern
          if (head_i.kind == DescRem) begin
            rem_half = rem_fast_in(rem_in, plan_q);
            for (int b = 0; b < 4; b++) begin
              if (b == 2) begin
                rem_half = rem_fast_in(head_i.grp_mid[pat[1:0]], plan_q);
              end
              if (3'(b) < fc && 3'(b) >= head_i.skip && !rem_half.st.done) begin
                idx = rem_half.st.idx[3:0];
                rem_half = rem_fast_step(rem_half, plan_q, fv[b], finished, raw);
                d.rem_on = 1'b1;
                if (finished) begin
                  d.rem_val[idx] = raw;
                end
              end
            end
            d.rem = rem_half.st;
          end
          if (rem_err_fast) begin
            err_now  = 1'b1;
            err_code = ErrEgkPrefix;
          end
        end
        default: ;
      endcase

      // last position once both prefixes and their suffixes are in
      x_len = suffix_len(d.x_prefix);
      y_len = suffix_len(d.y_prefix);
      if (d.active && !d.last_ready && d.x_done && d.y_done && d.sfx_count == x_len + y_len) begin
        sfx_y  = 3'(d.sfx & ((6'd1 << y_len) - 6'd1));
        sfx_x  = 3'(d.sfx >> y_len);
        last_x = last_coord(d.x_prefix, x_len, sfx_x);
        last_y = last_coord(d.y_prefix, y_len, sfx_y);
        if (d.blk.scan_idx == 2'd2) begin
          swap   = last_x;
          last_x = last_y;
          last_y = swap;
        end
        if ({1'b0, last_x} >= (6'd1 << d.blk.log2_size) ||
            {1'b0, last_y} >= (6'd1 << d.blk.log2_size)) begin
          err_now  = 1'b1;
          err_code = ErrLastPos;
        end
        d.last_sb =
            scan_index(2'(d.blk.log2_size - 3'd2), d.blk.scan_idx, last_x[4:2], last_y[4:2]);
        d.last_pos =
            scan_index(2'd2, d.blk.scan_idx, {1'b0, last_x[1:0]}, {1'b0, last_y[1:0]}) [3:0];
        d.last_ready = 1'b1;
        d.sb = d.last_sb;
        d.in_sb = 1'b1;
        d.csbf[map_bit(2'(d.blk.log2_size-3'd2), last_x[4:2], last_y[4:2])] = 1'b1;
        d = add_sig(d, d.last_pos, 1'b1);
        d.sig_done = (d.last_pos == 4'd0);
      end
    end

    // sub-block end: every syntax element that the decoded flags call for is in
    plan_d = make_plan(d.gt1_ones, d.gt2, d.sig_count);
    gt_done_d = gt_ready(d.sig_done, d.sig_count, d.gt1_count, d.gt1_ones, d.gt2_seen);
    hidden_d = sign_hiding_i && !d.blk.tq_bypass && (d.sig_last - d.sig_first > 4'd3);
    if (take_i && !err_q && !err_now && d.active && d.in_sb && d.sig_done) begin
      if (d.sig_count == '0) begin
        complete = 1'b1;
      end else if (gt_done_d && d.sign_count == d.sig_count - 5'(hidden_d) &&
                   (plan_d.count == '0 || (d.rem_on && rem_done_fast))) begin
        complete = 1'b1;
      end
    end
    fin = d;
    if (complete) begin
      if (d.sig_count != '0) begin
        pos = scan_pos(wl, d.blk.scan_idx, d.sb);
        d.listed[map_bit(wl, pos[2:0], pos[5:3])] = 1'b1;
        d.sb_count = d.sb_count + 1'b1;
      end
      hdr_o.bitmap = d.listed;
      hdr_o.sb_count = d.sb_count;
      d = clear_sub_block(d);
      if (d.sb == '0) begin
        d.active = 1'b0;
        d.last_ready = 1'b0;
        d.in_sb = 1'b0;
      end else begin
        d.sb = d.sb - 1'b1;
        d.in_sb = (d.sb == '0);
      end
    end
  end

  // sub-block and header out on the cycle the block's state closes
  assign hdr_blk_id_o = q.blk_id;
  assign sb_valid_o = complete && (fin.sig_count != '0);
  assign hdr_valid_o = complete && (fin.sb == '0);
  assign sb_o.sig = fin.sig;
  assign sb_o.sig_count = fin.sig_count;
  assign sb_o.gt1 = fin.gt1;
  assign sb_o.g2_rank = fin.g2_rank;
  assign sb_o.gt2 = fin.gt2 && (fin.gt1_ones != '0);
  assign sb_o.sign = fin.sign;
  assign sb_o.hidden = hidden_d;
  assign sb_o.scan_idx = fin.blk.scan_idx;
  assign sb_rem_o = fin.rem_val;

  assign rs_o.blk_id = q.blk_id;
  assign rs_o.pfx_done = q.x_done && q.y_done;
  assign rs_o.x_prefix = q.x_prefix;
  assign rs_o.y_prefix = q.y_prefix;
  assign rs_o.last_ready = q.last_ready;
  assign rs_o.last_sb = q.last_sb;
  assign rs_o.last_pos = q.last_pos;
  assign rs_o.csbf = q.csbf;
  assign rs_o.sb = q.sb;
  assign rs_o.sig_done = q.in_sb && q.sig_done;
  assign rs_o.sig_count = q.sig_count;
  assign rs_o.hidden = hidden_q;
  assign rs_o.gt_done = q.in_sb && gt_done_q;
  assign rs_o.plan = plan_q;
  assign rs_o.rem = rem_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q <= '0;
      err_q <= 1'b0;
      plan_q <= '0;
      gt_done_q <= 1'b0;
      hidden_q <= 1'b0;
    end else if (flush_i) begin
      q.active <= 1'b0;
      q.in_sb <= 1'b0;
      q.last_ready <= 1'b0;
      q.x_done <= 1'b0;
      q.y_done <= 1'b0;
      err_q <= 1'b0;
      gt_done_q <= 1'b0;
    end else begin
      q <= d;
      plan_q <= complete ? '0 : plan_d;
      gt_done_q <= complete ? 1'b0 : gt_done_d;
      hidden_q <= complete ? 1'b0 : hidden_d;
      if (err_now) begin
        err_q <= 1'b1;
      end
    end
  end

  assign err_o.valid = err_now && !err_q;

  `SLP_ASSERT(rem_zero_before_use, !q.rem_on |-> {1'b0, q.rem[$bits(slp_rem_state_t)-2:0]} == '0)

  // the request side formed the group from the state that its result finds here
  `SLP_ASSERT(
      rem_group_source,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> head_i.grp_src == rem_in && head_i.grp_plan == plan_q)
  `SLP_ASSERT(
      rem_group_has_level_bin,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> fc > head_i.skip || rem_in.done)
  `SLP_ASSERT(
      rem_flags_by_pattern,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> rem_done_fast == rem_half.st.done && rem_err_fast == rem_half.st.err)
  `SLP_ASSERT(
      rem_group_whole,
      take_i && !err_q && !bin_res_i.dropped && head_i.kind == DescRem |-> rem_half.st == rem_whole)
  assign err_o.code = err_code;
  assign idle_o = !q.active;

endmodule
