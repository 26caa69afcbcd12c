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
    input slp_hevc_rs_t rs_i,
    input logic [5:0] rec_used_i,
    output logic [1:0] busy_blk_o,
    output logic bad_req_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned Cands = 4;

  slp_hevc_seq_t seq_q;
  slp_hevc_seq_t seq_d;
  slp_hevc_seq_t res;
  slp_hevc_seq_t nx;
  slp_hevc_kreset_t res_reset;
  slp_hevc_kreset_t iss_reset;
  slp_hevc_kreset_t apply_reset;

  // state changes of this cycle: the one that needs no result, and up to three that
  // a result picks, all formed from registers
  slp_hevc_seq_t [Cands-1:0] cand;
  slp_hevc_kreset_t [Cands-1:0] cand_reset;
  logic [Cands-1:0] cand_take;
  slp_hevc_pick_e pick;
  logic [2:0][1:0] cand_sb_src;
  slp_hevc_ctx_t [2:0] cand_ctx;
  slp_hevc_blk_ctx_t blk_ctx;
  logic [2:0] cand_ok;
  logic ctx_ok;
  logic want_ok;

  // contexts of the current sub-block and the three before it, and of the last
  // position's sub-block, formed a cycle before they are read
  slp_hevc_sb_ctx_t [3:0] tab_q;
  logic [SbIdxW-1:0] tab_sb_q;
  logic tab_blk_q;
  logic tab_valid_q;
  slp_hevc_sb_ctx_t last_tab_q;
  logic [SbIdxW-1:0] last_tab_sb_q;
  logic last_tab_valid_q;
  logic tab_same;
  logic tab_next;
  logic last_same;
  slp_hevc_sb_ctx_t [3:0] opt_tab;
  logic [3:0] opt_ok;
  slp_hevc_ctx_t ctx;

  slp_resid_t pend_q;
  slp_hevc_seq_t start_state;
  slp_hevc_ctx_t start_ctx_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // for checks only: the first contexts of the pending block, and those of the resolved
  // state, formed live
  slp_hevc_seq_t pend_state;
  slp_hevc_ctx_t start_ctx_live;
  slp_hevc_ctx_t live_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pend_valid_q;
  logic pend_take;

  slp_hevc_desc_t [1:0] desc_q;
  logic [1:0] out_q;
  logic [1:0] out_fresh;
  logic res_now;
  slp_hevc_desc_t head;
  slp_hevc_desc_e newest_kind;
  logic newest_dc_var;
  slp_hevc_desc_t push_desc;
  slp_hevc_desc_t desc;

  // done mask of the newest rem group, from the states after its first two bins
  logic fill_q;
  logic fill_idx_q;
  logic fill_idx;
  slp_rem_state_t [3:0] fill_mid;
  logic [15:0] fill_done;
  logic [15:0] fill_err;
  slp_rem_state_t [15:0] fill_end;
  slp_hevc_desc_t push_entry;

  logic hold_q;
  slp_bin_req_t hold_req_q;
  slp_hevc_seq_t hold_nx_q;
  slp_hevc_desc_t hold_desc_q;
  slp_hevc_kreset_t hold_reset_q;

  slp_bin_req_t req;
  logic want;
  logic can_go;
  logic present;
  logic accept;

  // knowledge of results, for the request that is formed now
  logic kx_term_q;
  logic ky_term_q;
  logic kcsbf_q;
  logic [4:0] ksig_q;
  logic kgt1_any_q;
  logic x_term;
  logic y_term;
  logic csbf_fresh;
  logic sig_fresh;
  logic [4:0] ksig;
  logic kgt1_any;

  logic [2:0] fc;
  logic [3:0] fv;
  logic fd;
  logic f_zero;
  logic f_any;
  logic [1:0] f_ones;
  logic [3:0] pat;
  logic rem_fresh;
  logic rem_live;
  logic krem_valid_q;
  logic krem_done_q;
  logic krem_ones_q;
  logic rem_done_now;
  logic rem_ones_now;

  logic [3:0] cmax_held;
  logic rs_blk_held;
  logic pending_sig;
  logic pending_gt1;
  logic [3:0] ngt1;

  assign cmax_held = {seq_q.blk.log2_size, 1'b0} - 4'd1;

  // result of the oldest request
  assign res_now = bin_res_valid_i && (out_q != 2'd0);
  assign out_fresh = out_q - {1'b0, res_now};
  assign head = desc_q[0];
  assign newest_kind = (out_q == 2'd2) ? desc_q[1].kind : desc_q[0].kind;
  assign newest_dc_var = (out_q == 2'd2) ? desc_q[1].dc_var : desc_q[0].dc_var;
  assign take_o = res_now;
  assign head_o = head;

  assign fc = bin_res_i.count;
  assign fv = bin_res_i.value[3:0];
  assign fd = bin_res_i.dropped;
  assign f_zero = ((fc >= 3'd1) && !fv[0]) || ((fc >= 3'd2) && !fv[1]);
  assign f_any = ((fc >= 3'd1) && fv[0]) || ((fc >= 3'd2) && fv[1]);
  assign f_ones = {1'b0, (fc >= 3'd1) && fv[0]} + {1'b0, (fc >= 3'd2) && fv[1]};

  always_comb begin
    case (fc)
      3'd0: pat = 4'h0;
      3'd1: pat = {3'b0, fv[0]};
      3'd2: pat = {2'b0, fv[1:0]};
      3'd3: pat = {1'b0, fv[2:0]};
      default: pat = fv;
    endcase
  end

  // dropped rem groups are continuations behind a group that ended otherwise
  // an outcome that arrives while a request is held waits here for the resolution
  assign rem_fresh = res_now && !fd && (head.kind == DescRem);
  assign rem_live = rem_fresh || krem_valid_q;
  assign rem_done_now = rem_fresh ? head.done_mask[pat] : krem_valid_q && krem_done_q;
  assign rem_ones_now = rem_fresh ? (fc == 3'd4) && (fv == 4'hf) : krem_valid_q && krem_ones_q;

  assign x_term = kx_term_q || (res_now && !fd && head.kind == DescLastX &&
                                (f_zero || ({head.pos[2:0], 1'b0} + 4'(fc) == cmax_held)));
  assign y_term = ky_term_q || (res_now && !fd && head.kind == DescLastY &&
                                (f_zero || ({head.pos[2:0], 1'b0} + 4'(fc) == cmax_held)));

  // an alt group is csbf of the next sub-block when the previous csbf was 0
  assign csbf_fresh = res_now && !fd &&
      ((head.kind == DescCsbf) || (head.kind == DescAlt && !kcsbf_q && head.sb != SbIdxW'(1)));
  assign sig_fresh = res_now && !fd &&
      ((head.kind == DescSig) || (head.kind == DescAlt && (kcsbf_q || head.sb == SbIdxW'(1))));
  assign ksig = ksig_q + (sig_fresh ? 5'(f_ones) : 5'd0) +
      5'(sig_fresh && head.kind == DescSig && head.dc_var && fc == 3'd1 && !fv[0]);
  assign kgt1_any = kgt1_any_q || (res_now && !fd && head.kind == DescGt1 && f_any);

  assign rs_blk_held = (rs_i.blk_id == seq_q.blk_id);
  assign pending_sig = (out_fresh == 2'd1) && (newest_kind == DescSig);
  assign pending_gt1 = (out_fresh == 2'd1) && (newest_kind == DescGt1);
  assign ngt1 = (ksig > 5'd8) ? 4'd8 : ksig[3:0];

  // state changes that need no request, each from registers alone, so that its contexts
  // are ready before the result that picks it
  slp_hevc_dec_candidate #(
      .Candidates(Cands)
  ) u_candidate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (seq_q),
      .decoded_i      (rs_i),
      .pending_i      (pend_q),
      .pending_valid_i(pend_valid_q),
      .gt1_one_seen_i (kgt1_any_q),
      .candidate_o    (cand),
      .reset_o        (cand_reset),
      .start_o        (cand_take),
      .table_o        (cand_sb_src)
  );

  // the result picks one of them, late
  always_comb begin
    pick = PickBase;
    case (seq_q.ph)
      PhLastX: begin
        if (x_term || seq_q.k == 5'(seq_q.blk.log2_size)) begin
          pick = PickFirst;
        end
      end
      PhLastY: begin
        if (y_term || seq_q.k == 5'(seq_q.blk.log2_size)) begin
          pick = PickFirst;
        end
      end
      PhAltRes: begin
        if (out_fresh <= 2'd1) begin
          pick = ((out_q == 2'd2) ? bin_res_i.value[0] : kcsbf_q) ? PickFirst : PickSecond;
        end
      end
      PhGt1: begin
        if (out_fresh > 2'd1) begin
          pick = PickBase;
        end else if (seq_q.k == '0) begin
          if (!pending_sig && ksig == '0) begin
            pick = PickFirst;
          end
        end else if ({seq_q.k[3:0], 1'b0} >= {1'b0, ngt1}) begin
          pick = PickFirst;
        end
      end
      PhGt2: begin
        if (out_fresh <= 2'd1 && !kgt1_any && !pending_gt1) begin
          pick = PickFirst;
        end
      end
      PhRemWait: begin
        if (rem_done_now) begin
          pick = PickFirst;
        end else if (rem_ones_now) begin
          pick = PickSecond;
        end else if (rem_live) begin
          pick = PickThird;
        end
      end
      default: ;
    endcase
  end

  assign res = cand[pick];
  assign res_reset = cand_reset[pick];
  assign pend_take = cand_take[pick];

  // sub-block tables. They are formed every cycle from the registered sub-block index,
  // so a table read in cycle t saw the coded_sub_block_flag map of cycle t - 1. A flag
  // decoded in between is 0 wherever a table that depends on it is read, because the
  // alternative group reads the neighbours of the next sub-block before its own flag is
  // known; the live_contexts assertion checks every issued request against the live map.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_valid_q <= 1'b0;
      tab_sb_q <= '0;
      tab_blk_q <= 1'b0;
      last_tab_valid_q <= 1'b0;
      last_tab_sb_q <= '0;
    end else if (flush_i) begin
      tab_valid_q <= 1'b0;
      last_tab_valid_q <= 1'b0;
    end else begin
      tab_valid_q <= 1'b1;
      tab_sb_q <= seq_q.sb;
      tab_blk_q <= seq_q.blk_id;
      last_tab_valid_q <= rs_blk_held && rs_i.last_ready;
      last_tab_sb_q <= rs_i.last_sb;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 4; i++) begin
      tab_q[i] <= sb_contexts(seq_q.blk.log2_size, seq_q.blk.c_idx, seq_q.blk.scan_idx, rs_i.csbf,
                              seq_q.sb - SbIdxW'(i));
    end
    last_tab_q <= sb_contexts(
        seq_q.blk.log2_size, seq_q.blk.c_idx, seq_q.blk.scan_idx, rs_i.csbf, rs_i.last_sb
    );
  end

  // tables of the current sub-block, the next two and the last position's; the walk moves
  // down at most one sub-block a cycle
  assign tab_same = tab_valid_q && (tab_blk_q == seq_q.blk_id) && (seq_q.sb == tab_sb_q);
  assign tab_next = tab_valid_q && (tab_blk_q == seq_q.blk_id) &&
      (seq_q.sb == tab_sb_q - SbIdxW'(1));
  assign last_same = last_tab_valid_q && rs_blk_held && (rs_i.last_sb == last_tab_sb_q);

  always_comb begin
    opt_tab[0] = tab_same ? tab_q[0] : tab_next ? tab_q[1] : last_tab_q;
    opt_ok[0]  = tab_same || tab_next || (last_same && seq_q.sb == last_tab_sb_q);
    opt_tab[1] = tab_same ? tab_q[1] : tab_q[2];
    opt_ok[1]  = tab_same || tab_next;
    opt_tab[2] = tab_same ? tab_q[2] : tab_q[3];
    opt_ok[2]  = tab_same || tab_next;
    opt_tab[3] = last_tab_q;
    opt_ok[3]  = last_same;
  end

  // contexts that depend on the current block alone, from its registered geometry
  assign blk_ctx = block_contexts(seq_q.blk.log2_size, seq_q.blk.c_idx);

  // contexts of each candidate; those of C are never read, because C is a bypass phase
  for (genvar c = 0; c < 3; c++) begin : g_ctx
    slp_hevc_dec_ctx u_ctx (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .state_i    (cand[c]),
        .start_i    (cand_take[c]),
        .start_ctx_i(start_ctx_q),
        .blk_i      (blk_ctx),
        .cur_i      (opt_tab[cand_sb_src[c]]),
        .cur_ok_i   (opt_ok[cand_sb_src[c]]),
        .prev_i     (opt_tab[(cand_sb_src[c]==2'd3)?2'd3 : cand_sb_src[c]+2'd1]),
        .prev_ok_i  (opt_ok[(cand_sb_src[c]==2'd3)?2'd3 : cand_sb_src[c]+2'd1]),
        .ctx_o      (cand_ctx[c]),
        .ok_o       (cand_ok[c])
    );
  end

  // C takes the contexts of the first candidate, which it never reads
  always_comb begin
    case (pick)
      PickFirst: begin
        ctx = cand_ctx[PickFirst];
        ctx_ok = cand_ok[PickFirst];
      end
      PickSecond: begin
        ctx = cand_ctx[PickSecond];
        ctx_ok = cand_ok[PickSecond];
      end
      PickThird: begin
        ctx = cand_ctx[PickBase];
        ctx_ok = 1'b1;
      end
      default: begin
        ctx = cand_ctx[PickBase];
        ctx_ok = cand_ok[PickBase];
      end
    endcase
  end
  assign want_ok = want && ctx_ok;

  // A request is formed for every candidate and the pick selects among finished
  // requests, so that the contexts reach the engine without the formation after the pick.
  slp_hevc_ctx_t [Cands-1:0] form_ctx;
  logic [Cands-1:0] form_want;
  slp_bin_req_t [Cands-1:0] form_req;
  slp_hevc_seq_t [Cands-1:0] form_nx;
  slp_hevc_kreset_t [Cands-1:0] form_reset;
  slp_hevc_desc_t [Cands-1:0] form_desc;

  assign form_ctx = {
    cand_ctx[PickBase], cand_ctx[PickSecond], cand_ctx[PickFirst], cand_ctx[PickBase]
  };

  for (genvar c = 0; c < Cands; c++) begin : g_form
    slp_hevc_dec_form u_form (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .active_i       (pick == slp_hevc_pick_e'(c)),
        .seq_i          (seq_q),
        .res_i          (cand[c]),
        .res_reset_i    (cand_reset[c]),
        .ctx_i          (form_ctx[c]),
        .rs_i           (rs_i),
        .ksig_i         (ksig),
        .kgt1_any_i     (kgt1_any),
        .kgt1_any_q_i   (kgt1_any_q),
        .krem_valid_i   (krem_valid_q),
        .krem_ones_i    (krem_ones_q),
        .pending_sig_i  (pending_sig),
        .pending_gt1_i  (pending_gt1),
        .newest_dc_var_i(newest_dc_var),
        .out_i          (out_q),
        .want_o         (form_want[c]),
        .req_o          (form_req[c]),
        .nx_o           (form_nx[c]),
        .iss_reset_o    (form_reset[c]),
        .desc_o         (form_desc[c])
    );
  end

  assign want = form_want[pick];
  assign req = form_req[pick];
  assign nx = form_nx[pick];
  assign iss_reset = form_reset[pick];
  assign desc = form_desc[pick];

  // each outstanding result may close one sub-block of at most three beats
  assign can_go = !halt_i && (out_fresh <= 2'd1) &&
      (7'(rec_used_i) + 7'd3 * 7'(out_fresh + 2'd1) <= 7'(RecSlots));
  assign present = hold_q || (want_ok && can_go);
  assign accept = present && bin_req_ready_i;
  assign bin_req_valid_o = present;
  assign bin_req_o = hold_q ? hold_req_q : req;
  assign push_desc = hold_q ? hold_desc_q : desc;

  always_comb begin
    seq_d = seq_q;
    apply_reset = '0;
    if (hold_q) begin
      if (bin_req_ready_i) begin
        seq_d = hold_nx_q;
        apply_reset = hold_reset_q;
      end
    end else begin
      seq_d = res;
      apply_reset = res_reset;
      if (want_ok && can_go && bin_req_ready_i) begin
        seq_d = nx;
        apply_reset = res_reset | iss_reset;
      end
    end
  end

  // pending residual request, with the contexts of its first request, so that a block
  // start needs no context adders behind the choice of the candidate
  always_comb begin
    start_state = '0;
    start_state.ph = PhLastX;
    start_state.blk = resid_i;
    pend_state = '0;
    pend_state.ph = PhLastX;
    pend_state.blk = pend_q;
  end

  assign live_ctx = state_contexts(
      res,
      sb_contexts(
          res.blk.log2_size, res.blk.c_idx, res.blk.scan_idx, rs_i.csbf, res.sb
      ),
      sb_contexts(
          res.blk.log2_size, res.blk.c_idx, res.blk.scan_idx, rs_i.csbf, res.sb - 1'b1
      ),
      block_contexts(
          res.blk.log2_size, res.blk.c_idx)
  );
  assign start_ctx_live = state_contexts(
      pend_state, '0, '0, block_contexts(pend_q.log2_size, pend_q.c_idx)
  );

  assign resid_ready_o = !pend_valid_q && !halt_i;
  assign bad_req_o = resid_valid_i && resid_ready_o &&
      (resid_i.log2_size < 3'd2 || resid_i.log2_size > 3'd5 || resid_i.c_idx == 2'd3 ||
       resid_i.scan_idx == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_q <= '0;
      start_ctx_q <= '0;
    end else if (flush_i) begin
      pend_valid_q <= 1'b0;
    end else begin
      if (resid_valid_i && resid_ready_o && !bad_req_o) begin
        pend_valid_q <= 1'b1;
        pend_q <= resid_i;
        start_ctx_q <= state_contexts(
            start_state, '0, '0, block_contexts(resid_i.log2_size, resid_i.c_idx)
        );
      end else if (pend_take && !hold_q) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
      hold_q <= 1'b0;
      hold_req_q <= '0;
      hold_nx_q <= '0;
      hold_desc_q <= '0;
      hold_reset_q <= '0;
    end else if (flush_i) begin
      seq_q.ph <= PhIdle;
      seq_q.cont <= 1'b0;
      seq_q.doomed <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      seq_q <= seq_d;
      if (!hold_q && want_ok && can_go && !bin_req_ready_i) begin
        hold_q <= 1'b1;
        hold_req_q <= req;
        hold_nx_q <= nx;
        hold_desc_q <= desc;
        hold_reset_q <= iss_reset;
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
      fill_mid[q] =
          rem_pair(push_desc.grp_src, push_desc.grp_plan, push_desc.grp_skip, 3'd0, 2'(q));
    end
    push_entry = push_desc;
    push_entry.grp_mid = fill_mid;
    for (int p = 0; p < 16; p++) begin
      fill_end[p] = rem_pair(
        desc_q[fill_idx_q].grp_mid[p%4],
        desc_q[fill_idx_q].grp_plan,
        desc_q[fill_idx_q].grp_skip,
        3'd2,
        2'(p / 4)
      );
      fill_done[p] = fill_end[p].done;
      fill_err[p] = fill_end[p].err;
    end
  end

  assign fill_idx = fill_idx_q && !res_now;

  // outstanding requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      desc_q <= '0;
      fill_q <= 1'b0;
      fill_idx_q <= 1'b0;
    end else if (flush_i) begin
      out_q  <= '0;
      fill_q <= 1'b0;
    end else begin
      if (res_now) begin
        desc_q[0] <= desc_q[1];
      end
      if (fill_q) begin
        desc_q[fill_idx].done_mask <= fill_done;
        desc_q[fill_idx].err_mask  <= fill_err;
      end
      if (accept) begin
        desc_q[out_fresh[0]] <= push_entry;
      end
      out_q <= out_fresh + {1'b0, accept};
      fill_q <= accept && (push_desc.kind == DescRem);
      fill_idx_q <= out_fresh[0];
    end
  end

  // what the results have shown so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kx_term_q <= 1'b0;
      ky_term_q <= 1'b0;
      krem_valid_q <= 1'b0;
      krem_done_q <= 1'b0;
      krem_ones_q <= 1'b0;
      kcsbf_q <= 1'b0;
      ksig_q <= '0;
      kgt1_any_q <= 1'b0;
    end else if (flush_i) begin
      kx_term_q <= 1'b0;
      ky_term_q <= 1'b0;
      krem_valid_q <= 1'b0;
      kgt1_any_q <= 1'b0;
    end else begin
      if (hold_q) begin
        if (rem_fresh) begin
          krem_valid_q <= 1'b1;
          krem_done_q  <= rem_done_now;
          krem_ones_q  <= rem_ones_now;
        end
      end else begin
        krem_valid_q <= 1'b0;
      end
      kx_term_q <= x_term && !apply_reset.term_clear;
      ky_term_q <= y_term && !apply_reset.term_clear;
      if (csbf_fresh) begin
        kcsbf_q <= bin_res_i.value[0];
      end
      ksig_q <= apply_reset.sig_load ? 5'(apply_reset.sig_one) : ksig;
      kgt1_any_q <= kgt1_any && !apply_reset.gt1_clear;
    end
  end

  // blocks, by their one-bit id, that still have a request without its result
  always_comb begin
    busy_blk_o = '0;
    if (out_q != 2'd0) begin
      busy_blk_o[desc_q[0].blk_id] = 1'b1;
    end
    if (out_q == 2'd2) begin
      busy_blk_o[desc_q[1].blk_id] = 1'b1;
    end
  end

  assign idle_o = (seq_q.ph == PhIdle) && !pend_valid_q && (out_q == 2'd0) && !hold_q;

  `SLP_ASSERT(out_bounded, out_q <= 2'd2)
  `SLP_ASSERT(start_contexts, pend_valid_q |-> start_ctx_q == start_ctx_live)
  `SLP_ASSERT(live_contexts, want_ok && can_go && !hold_q |-> ctx == live_ctx)
  `SLP_ASSERT(fill_before_result, fill_q |-> !(res_now && fill_idx_q == 1'b0))
  `SLP_ASSERT(rem_skip_agrees,
              accept && push_desc.kind == DescRem |-> push_desc.skip == push_desc.grp_skip)
  `SLP_ASSERT(fill_whole_group, fill_q |-> fill_done == rem_done_mask(desc_q[fill_idx_q].grp_src,
                                                                      desc_q[fill_idx_q].grp_plan,
                                                                      desc_q[fill_idx_q].grp_skip))
  `SLP_ASSERT(rem_outcome_used, rem_live && !hold_q |-> seq_q.ph == PhRemWait)
  `SLP_ASSERT(one_rem_outcome_held, hold_q && krem_valid_q |-> !rem_fresh)
  `SLP_ASSERT(req_hold, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> bin_req_valid_o)
  `SLP_ASSERT(req_stable, bin_req_valid_o && !bin_req_ready_i && !flush_i |=> $stable(bin_req_o))
  `SLP_ASSERT(no_sig_at_reset, apply_reset.sig_load |-> !sig_fresh)
  `SLP_ASSERT(alt_resolves_early, seq_q.ph == PhAltRes |-> !(res_now && out_q == 2'd1))
  `SLP_ASSERT(gt1_after_sig, seq_q.ph == PhGt1 && seq_q.k != '0 |-> !pending_sig)
  `SLP_ASSERT(
      commit_nonzero,
      accept && bin_req_o.kind == BinBypass |-> bin_req_o.commit[0] != '0 && bin_req_o.commit[15] != '0)

endmodule
