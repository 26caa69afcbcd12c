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
  } out_state_e;

  // block and issue state
  slp_avc_walk_e st_q;
  slp_avc_walk_e st_e;
  slp_avc_walk_e st_d;
  slp_resid_t blk_q;
  logic field_q;
  idx_t last_idx_q;
  idx_t pos_q;
  idx_t pos_d;
  logic [15:0] map_q;
  idx_t lvl_q;
  idx_t lvl_d;
  logic ended_q;
  idx_t end_src_q;
  logic [2:0] grp_q;
  logic [2:0] grp_e;
  logic [2:0] grp_d;
  logic [4:0] left_q;
  logic [4:0] left_e;
  logic [4:0] left_d;
  logic [CtxW-1:0] sig_base_q;
  logic [CtxW-1:0] last_base_q;
  logic [CtxW-1:0] abs_base_q;
  logic [CtxW-1:0] prefix_ctx_q;
  logic odd_q;
  logic odd_e;
  logic odd_d;
  logic hold_q;
  logic halt_q;

  // result state
  logic cbf_q;
  logic [3:0] pfx_q;
  logic pfx_ended_q;
  logic [3:0] k_q;
  logic un_ended_q;
  logic [14:0] suf_q;
  logic [2:0] eq1_q;
  logic [2:0] gt1_q;
  logic [15:0][CoefW-1:0] coef_q;
  slp_err_ev_t err_q;

  // record output
  out_state_e out_q;
  logic [15:0][CoefW-1:0] out_coef_q;
  slp_rec_hdr_t out_hdr_q;

  // descriptors
  logic desc_push;
  slp_avc_desc_t desc_in;
  logic desc_valid;
  slp_avc_desc_t desc_head;
  logic [DescCountW-1:0] desc_count;
  logic desc_room;
  logic desc_clear;
  logic desc_valid_q;
  slp_avc_desc_t desc_head_q;
  logic [DescCountW-1:0] desc_count_q;
  logic [DescCountW-1:0] desc_count_d;
  logic desc_few_q;
  logic desc_two_q;
  logic body_push;
  logic body_room;
  logic body_valid;
  slp_avc_desc_t body_head;
  logic [DescCountW-1:0] body_count;

  logic take_block;
  logic accept;
  logic res_take;
  logic sig_res;
  logic pfx_res;
  logic sig_ends;
  logic anchor_known;
  logic anchor_ended;
  logic cbf_zero;
  logic pfx_end;
  logic [3:0] pfx_total;
  logic un_end;
  logic [3:0] un_k;
  logic [4:0] un_left;
  logic pfx_full;
  logic err_now;
  slp_err_e err_code;
  logic done;
  logic [1:0] cbf_inc;
  logic cbf_ready;
  logic cbf_idle;
  logic store_cbf;
  logic [15:0] rest;
  logic [2:0] group_bins;
  logic [2:0] gt1_cap;
  logic [2:0] eq1_inc;
  logic unused_inputs;
  logic fin_valid;
  logic [14:0] fin_suffix;
  logic [CoefW-1:0] fin_level;

  // coded_block_flag contexts and units
  slp_avc_cbf u_cbf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start_i),
      .abort_i         (abort_i),
      .unit_i          (unit_i),
      .unit_valid_i    (unit_valid_i),
      .unit_ready_o    (unit_ready_o),
      .between_blocks_i(st_q == WalkIdle && !halt_q),
      .nbr_req_o       (nbr_req_o),
      .nbr_ready_i     (nbr_ready_i),
      .nbr_rsp_valid_i (nbr_rsp_valid_i),
      .nbr_rsp_i       (nbr_rsp_i),
      .cat_i           (blk_q.cat),
      .blk_idx_i       (blk_q.blk_idx),
      .c_idx_i         (blk_q.c_idx),
      .inc_o           (cbf_inc),
      .store_i         (store_cbf),
      .store_cbf_i     (bin_res_i.value[0]),
      .ready_o         (cbf_ready),
      .idle_o          (cbf_idle)
  );

  // results

  assign res_take = bin_res_valid_i && desc_valid && !halt_q && !abort_i;

  // a significance request that follows the end of the map carried the first prefix bin
  assign sig_res = res_take && desc_head.kind == DescSig && !ended_q;
  assign pfx_res = res_take && !bin_res_i.dropped &&
      (desc_head.kind == DescPrefix || (desc_head.kind == DescSig && ended_q));
  assign sig_ends = sig_res && !bin_res_i.dropped &&
      ((bin_res_i.count == 3'd2 && bin_res_i.value[1]) || desc_head.slot + 4'd1 == last_idx_q);

  // the full prefix is found from the registered count, to keep the adder off the request path
  always_comb begin
    logic two;
    logic last_bin;
    logic [2:0] ones;
    two = (bin_res_i.count == 3'd2);
    last_bin = two ? bin_res_i.value[1] : bin_res_i.value[0];
    ones[2] = two && bin_res_i.value[1];
    ones[1] = bin_res_i.value[0] && !ones[2];
    ones[0] = !bin_res_i.value[0];
    pfx_total = pfx_q + 4'(bin_res_i.value[0]) + 4'(ones[2]);
    pfx_full = (pfx_q == 4'(AvcPrefixMax - 2) && ones[2]) ||
        (pfx_q == 4'(AvcPrefixMax - 1) && ones[1]) || (pfx_q == 4'(AvcPrefixMax) && ones[0]);
    pfx_end = pfx_res && (!last_bin || pfx_full);
  end

  // a unary group commits up to and including its first 0
  always_comb begin
    logic [2:0] count;
    logic ended;
    count = bin_res_i.count;
    ended = (count != 3'd0) && !bin_res_i.value[4'(count)-4'd1];
    un_k = k_q + 4'(ended ? count - 3'd1 : count);
    un_left = 5'(k_q) + 5'(count);
    un_end = res_take && desc_head.kind == DescUnary && !bin_res_i.dropped && ended;
  end

  assign store_cbf = res_take && desc_head.kind == DescCbf;

  // coefficient completion at its sign
  always_comb begin
    logic [14:0] suffix;
    logic sign;
    logic finish;
    logic [MagW-1:0] magnitude;

    suffix = suf_q;
    sign = bin_res_i.value[0];
    finish = 1'b0;
    err_now = 1'b0;
    err_code = ErrNone;
    if (res_take && !bin_res_i.dropped && st_q != WalkFail) begin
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
      end else if (desc_head.kind == DescUnary && !un_end && desc_head.group == 2'd3) begin
        err_now  = 1'b1;
        err_code = ErrEgkPrefix;
      end
    end
    if (pfx_q == 4'(AvcPrefixMax)) begin
      magnitude = MagW'(AvcPrefixMax) + MagW'((1 << k_q) - 1) + MagW'(suffix) + MagW'(1);
    end else begin
      magnitude = MagW'(pfx_q) + MagW'(1);
    end
    if (finish && (magnitude > MagW'(32768) || (magnitude == MagW'(32768) && !sign))) begin
      err_now  = 1'b1;
      err_code = ErrLevelRange;
    end
    fin_valid  = finish;
    fin_suffix = suffix;
    fin_level  = sign ? CoefW'(-magnitude) : CoefW'(magnitude);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbf_q <= 1'b0;
      pfx_q <= '0;
      pfx_ended_q <= 1'b0;
      k_q <= '0;
      un_ended_q <= 1'b0;
      suf_q <= '0;
      eq1_q <= '0;
      gt1_q <= '0;
      coef_q <= '0;
      err_q <= '0;
    end else begin
      err_q <= '{valid: err_now && !abort_i, code: err_code};
      if (job_start_i || take_block) begin
        cbf_q <= 1'b0;
        pfx_q <= '0;
        pfx_ended_q <= 1'b0;
        k_q <= '0;
        un_ended_q <= 1'b0;
        suf_q <= '0;
        eq1_q <= '0;
        gt1_q <= '0;
        coef_q <= '0;
      end else begin
        if (accept && st_e == WalkPrefix0) begin
          pfx_ended_q <= 1'b0;
          un_ended_q  <= 1'b0;
        end
        if (store_cbf) begin
          cbf_q <= bin_res_i.value[0];
        end
        if (pfx_res) begin
          pfx_q <= pfx_total;
        end
        if (pfx_end) begin
          pfx_ended_q <= 1'b1;
          if (pfx_total == 4'd0) begin
            eq1_q <= (eq1_q == 3'd4) ? eq1_q : eq1_q + 3'd1;
          end else begin
            gt1_q <= (gt1_q == 3'd4) ? gt1_q : gt1_q + 3'd1;
          end
        end
        if (res_take && desc_head.kind == DescUnary && !bin_res_i.dropped) begin
          k_q <= un_k;
        end
        if (un_end) begin
          un_ended_q <= 1'b1;
        end
        if (res_take && desc_head.kind == DescSuffix) begin
          suf_q <= fin_suffix;
        end
        if (fin_valid) begin
          coef_q[desc_head.slot] <= fin_level;
          pfx_q <= '0;
          k_q <= '0;
          suf_q <= '0;
        end
        if (done) begin
          coef_q <= '0;
        end
      end
    end
  end

  // issue

  assign rest = map_q & ((16'd1 << lvl_q) - 16'd1);

  // numDecodAbsLevelEq1 and numDecodAbsLevelGt1 as the prefix contexts see them
  assign eq1_inc = (gt1_q != 3'd0) ? 3'd0 : (eq1_q >= 3'd3) ? 3'd4 : eq1_q + 3'd1;

  always_comb begin
    logic [2:0] limit;
    limit   = (blk_q.cat == 3'd3) ? 3'd3 : 3'd4;
    gt1_cap = (gt1_q > limit) ? limit : gt1_q;
  end

  // The request for list index pos_q is sent once the result two requests back is in
  // (the flag for pos_q 1). Only the previous request may then be in flight.
  assign anchor_known = desc_few_q || (desc_two_q && res_take);
  assign cbf_zero = (pos_q == 4'd1) && (store_cbf ? !bin_res_i.value[0] : !cbf_q);

  always_comb begin
    idx_t source;
    source = sig_ends ? desc_head.slot : end_src_q;
    anchor_ended = (ended_q || sig_ends) && (source == pos_q - 4'd2);
  end

  // decisions that wait for a result take it in the cycle it arrives
  always_comb begin
    st_e   = st_q;
    grp_e  = grp_q;
    left_e = left_q;
    odd_e  = odd_q;
    unique case (st_q)
      WalkSig: begin
        if (anchor_known) begin
          if (cbf_zero) begin
            st_e = WalkDone;
          end else if (anchor_ended) begin
            st_e  = WalkPrefix;
            grp_e = 3'd1;
            odd_e = 1'b1;
          end else if (pos_q == last_idx_q) begin
            st_e = WalkPrefix0;
          end
        end
      end
      WalkPrefix: begin
        // a group on offer is kept until taken, then the end is followed
        if (hold_q) begin
        end else if (pfx_ended_q) begin
          st_e  = (pfx_q == 4'(AvcPrefixMax)) ? WalkUnary : WalkSign;
          grp_e = '0;
        end else if (pfx_end) begin
          st_e  = pfx_full ? WalkUnary : WalkSign;
          grp_e = '0;
        end
      end
      WalkUnary: begin
        if (hold_q) begin
        end else if ((pfx_ended_q && pfx_q != 4'(AvcPrefixMax)) || (pfx_end && !pfx_full)) begin
          st_e = WalkSign;
        end else if (un_ended_q) begin
          st_e   = WalkSuffix;
          left_e = 5'(k_q) + 5'd1;
        end else if (un_end) begin
          st_e   = WalkSuffix;
          left_e = un_left;
        end
      end
      default: begin
      end
    endcase
    // an error stops the walk from the next cycle, which keeps the level check off the request path
    if (err_q.valid) begin
      st_e = WalkFail;
    end
  end

  // engine request
  slp_avc_dec_req #(
      .PrefixGroups(PrefixGroups),
      .UnaryGroups (UnaryGroups)
  ) u_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .st_i           (st_e),
      .grp_i          (grp_e),
      .left_i         (left_e),
      .odd_i          (odd_e),
      .cat_i          (blk_q.cat),
      .field_i        (field_q),
      .pos_i          (pos_q),
      .lvl_i          (lvl_q),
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
      .bin_req_valid_o(bin_req_valid_o),
      .desc_o         (desc_in),
      .group_bins_o   (group_bins)
  );

  assign accept = bin_req_valid_o && bin_req_ready_i;
  assign desc_push = accept;

  // next state
  always_comb begin
    st_d   = st_e;
    pos_d  = pos_q;
    lvl_d  = lvl_q;
    grp_d  = grp_e;
    left_d = left_e;
    odd_d  = odd_e;
    if (accept) begin
      unique case (st_e)
        WalkCbf:   st_d = WalkSig0;
        WalkSig0: begin
          st_d  = WalkSig;
          pos_d = pos_q + 4'd1;
        end
        WalkSig:   pos_d = pos_q + 4'd1;
        WalkPrefix0: begin
          st_d  = WalkPrefix;
          grp_d = 3'd1;
          odd_d = 1'b0;
        end
        // the EG0 prefix goes on from the last group, dropped when the level ended sooner
        WalkPrefix: begin
          grp_d = grp_e + 3'd1;
          if (grp_e == 3'(PrefixGroups) - 3'(!odd_e)) begin
            st_d  = WalkUnary;
            grp_d = '0;
          end
        end
        WalkUnary: grp_d = grp_e + 3'd1;
        WalkSuffix: begin
          left_d = left_e - 5'(group_bins);
        end
        default: begin
        end
      endcase
      if (st_e == WalkSign || (st_e == WalkSuffix && left_e <= 5'd4)) begin
        if (rest != '0) begin
          lvl_d = top_bit(rest);
          st_d  = WalkPrefix0;
        end else begin
          st_d = WalkDone;
        end
      end
    end
    if (done) begin
      st_d = WalkIdle;
    end
  end

  assign done = (st_q == WalkDone) && (desc_count == '0) && (out_q == OutIdle) && !halt_q &&
      !abort_i && !err_q.valid;
  assign take_block = resid_valid_i && resid_ready_o;
  assign resid_ready_o = (st_q == WalkIdle || done) && cbf_ready && !halt_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q <= WalkIdle;
      blk_q <= '0;
      field_q <= 1'b0;
      last_idx_q <= '0;
      pos_q <= '0;
      map_q <= '0;
      lvl_q <= '0;
      grp_q <= '0;
      left_q <= '0;
      sig_base_q <= '0;
      last_base_q <= '0;
      abs_base_q <= '0;
      prefix_ctx_q <= '0;
      ended_q <= 1'b0;
      end_src_q <= '0;
      odd_q <= 1'b0;
      hold_q <= 1'b0;
      halt_q <= 1'b0;
    end else if (job_start_i) begin
      st_q   <= WalkIdle;
      hold_q <= 1'b0;
      halt_q <= 1'b0;
    end else if (abort_i || halt_q) begin
      st_q   <= WalkIdle;
      hold_q <= 1'b0;
      halt_q <= 1'b1;
    end else if (take_block) begin
      st_q <= WalkCbf;
      blk_q <= resid_i;
      field_q <= job_cfg_i.field_pic;
      last_idx_q <= last_index(resid_i.cat);
      pos_q <= '0;
      map_q <= '0;
      lvl_q <= '0;
      grp_q <= '0;
      left_q <= '0;
      sig_base_q <= CtxW'(job_cfg_i.field_pic ? AvcSigFieldOffset : AvcSigFrameOffset) + sig_offset(
          resid_i.cat
      );
      last_base_q <= CtxW'(job_cfg_i.field_pic ? AvcLastFieldOffset : AvcLastFrameOffset) +
          sig_offset(
          resid_i.cat
      );
      abs_base_q <= CtxW'(AvcAbsOffset) + abs_offset(resid_i.cat);
      prefix_ctx_q <= CtxW'(AvcAbsOffset) + abs_offset(resid_i.cat) + CtxW'(5);
      ended_q <= 1'b0;
      end_src_q <= '0;
      odd_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      // prefix bins 1 to 13 keep the context of their coefficient's first group
      if (accept && st_e == WalkPrefix0) begin
        prefix_ctx_q <= bin_req_o.ctx_b[1];
      end

      // significance results, in list order
      if (sig_res && !bin_res_i.dropped) begin
        map_q[desc_head.slot] <= (bin_res_i.count == 3'd2);
      end
      if (sig_ends) begin
        ended_q   <= 1'b1;
        end_src_q <= desc_head.slot;
        if (bin_res_i.count == 3'd2 && bin_res_i.value[1]) begin
          lvl_q <= desc_head.slot;
        end else begin
          map_q[last_idx_q] <= 1'b1;
          lvl_q <= last_idx_q;
        end
      end else begin
        lvl_q <= lvl_d;
      end

      st_q   <= st_d;
      pos_q  <= pos_d;
      grp_q  <= grp_d;
      left_q <= left_d;
      odd_q  <= odd_d;
      hold_q <= bin_req_valid_o && !bin_req_ready_i;
    end
  end

  // requests in flight
  // The head descriptor sits in a register ahead of the queue, and the occupancy that the
  // anchor check needs is kept as flags, because both steer the next request and neither the
  // queue's read mux nor the count compare fit in front of the context read.
  assign desc_clear = job_start_i || abort_i || halt_q;
  assign desc_valid = desc_valid_q;
  assign desc_head = desc_head_q;
  assign desc_count = desc_count_q;
  assign desc_room = (desc_count_q != DescCountW'(DescDepth));
  assign body_push = desc_push && desc_valid_q && !(res_take && !body_valid);
  assign desc_count_d = desc_count_q + DescCountW'(desc_push) - DescCountW'(res_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_head_q  <= '0;
      desc_count_q <= '0;
      desc_few_q   <= 1'b1;
      desc_two_q   <= 1'b0;
    end else if (desc_clear) begin
      desc_valid_q <= 1'b0;
      desc_count_q <= '0;
      desc_few_q   <= 1'b1;
      desc_two_q   <= 1'b0;
    end else begin
      desc_count_q <= desc_count_d;
      desc_few_q   <= (desc_count_d <= DescCountW'(1));
      desc_two_q   <= (desc_count_d == DescCountW'(2));
      if (res_take || !desc_valid_q) begin
        desc_valid_q <= body_valid || desc_push;
        desc_head_q  <= body_valid ? body_head : desc_in;
      end
    end
  end

  // the body keeps one spare entry to stay a power of two deep
  slp_fifo #(
      .PushUnchecked(1'b1),
      .Width($bits(slp_avc_desc_t)),
      .Depth(DescDepth)
  ) u_desc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (desc_clear),
      .push_valid_i(body_push),
      .push_ready_o(body_room),
      .push_data_i (desc_in),
      .pop_valid_o (body_valid),
      .pop_ready_i (res_take && body_valid),
      .pop_data_o  (body_head),
      .count_o     (body_count)
  );

  // records

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= OutIdle;
      out_coef_q <= '0;
      out_hdr_q <= '0;
    end else if (job_start_i || abort_i || halt_q) begin
      out_q <= OutIdle;
    end else if (done) begin
      out_q <= cbf_q ? OutLow : OutHeader;
      out_coef_q <= coef_q;
      out_hdr_q <= '0;
      out_hdr_q.magic <= RecordMagic;
      out_hdr_q.standard <= 1'b0;
      out_hdr_q.cbf <= cbf_q;
      out_hdr_q.size_or_cat <= blk_q.cat;
      out_hdr_q.blk_idx <= blk_q.blk_idx;
      out_hdr_q.c_idx <= blk_q.c_idx;
      out_hdr_q.sb_count <= SbCountW'(cbf_q);
      out_hdr_q.blk_tag <= blk_q.blk_tag;
      out_hdr_q.bitmap <= 64'(cbf_q);
    end else if (rec_ready_i) begin
      unique case (out_q)
        OutLow: out_q <= OutHigh;
        OutHigh: out_q <= OutHeader;
        OutHeader: out_q <= OutIdle;
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    rec_o.hdr = (out_q == OutHeader);
    unique case (out_q)
      OutLow:  rec_o.data = out_coef_q[7:0];
      OutHigh: rec_o.data = out_coef_q[15:8];
      default: rec_o.data = out_hdr_q;
    endcase
  end

  assign rec_valid_o = (out_q != OutIdle);

  assign unused_inputs = ^{job_cfg_i, blk_q.log2_size, blk_q.scan_idx, blk_q.tq_bypass};

  assign done_valid_o = done;
  assign done_cbf_o = cbf_q;
  assign done_sb_count_o = SbCountW'(cbf_q);
  assign err_o = err_q;
  assign idle_o = (st_q == WalkIdle) && (desc_count == '0) && (out_q == OutIdle) && cbf_idle;

  // checks
  `SLP_ASSERT(rec_hold, rec_valid_o && !rec_ready_i && !abort_i |=> rec_valid_o || abort_i)
  `SLP_ASSERT(rec_stable, rec_valid_o && !rec_ready_i && !abort_i |=> $stable(rec_o) || abort_i)
  `SLP_ASSERT(
      req_hold,
      bin_req_valid_o && !bin_req_ready_i && !abort_i && !err_now |=> bin_req_valid_o || abort_i || halt_q || err_now || err_q.valid)
  `SLP_ASSERT(req_stable, bin_req_valid_o && !bin_req_ready_i && !abort_i && !err_now |=> $stable
                          (bin_req_o) || abort_i || halt_q || err_now || err_q.valid)
  `SLP_ASSERT(
      unary_after_full_prefix,
      res_take && desc_head.kind == DescUnary && !bin_res_i.dropped |-> pfx_q == 4'(AvcPrefixMax))
  `SLP_ASSERT(one_map_end, sig_ends |-> !ended_q)
  `SLP_ASSERT(map_in_list, sig_res |-> desc_head.slot < last_idx_q)
  `SLP_ASSERT(desc_head_first, !desc_valid_q |-> !body_valid)
  `SLP_ASSERT(desc_count_sum, desc_count_q == DescCountW'(desc_valid_q) + body_count)
  `SLP_ASSERT(desc_body_room, body_push |-> body_room)
  `SLP_ASSERT(desc_few_count, desc_few_q == (desc_count_q <= DescCountW'(1)))
  `SLP_ASSERT(desc_two_count, desc_two_q == (desc_count_q == DescCountW'(2)))
  `SLP_ASSERT(block_in_idle, take_block |-> st_q == WalkIdle || done)
  `SLP_ASSERT_KNOWN(rec_valid_known, rec_valid_o)

endmodule
