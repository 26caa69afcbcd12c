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

  typedef enum logic [3:0] {
    PhIdle = 4'd0,
    PhLastX = 4'd1,
    PhLastY = 4'd2,
    PhSuffix = 4'd3,
    PhLastWait = 4'd4,
    PhCsbf = 4'd5,
    PhAlt = 4'd6,
    PhAltRes = 4'd7,
    PhSig = 4'd8,
    PhGt1 = 4'd9,
    PhGt2 = 4'd10,
    PhSign = 4'd11,
    PhRem = 4'd12,
    PhRemWait = 4'd13,
    PhRemExact = 4'd14
  } phase_e;

  typedef struct packed {
    phase_e ph;
    slp_resid_t blk;
    logic blk_id;
    logic [4:0] k;
    logic [SbIdxW-1:0] sb;
    logic last;
    logic [3:0] n;
    logic g1_prev;
    logic cont;
    logic doomed;
    logic use_s1;
    slp_rem_state_t s1;
  } seq_t;

  // knowledge resets that go with a state change
  typedef struct packed {
    logic sig_load;
    logic sig_one;
    logic gt1_clear;
    logic term_clear;
  } kreset_t;

  seq_t seq_q;
  seq_t seq_d;
  seq_t res;
  seq_t nx;
  kreset_t res_reset;
  kreset_t iss_reset;
  kreset_t apply_reset;

  slp_resid_t pend_q;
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

  logic hold_q;
  slp_bin_req_t hold_req_q;
  seq_t hold_nx_q;
  slp_hevc_desc_t hold_desc_q;
  kreset_t hold_reset_q;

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

  // block geometry
  logic [2:0] log2_size;
  logic [1:0] c_idx;
  logic [1:0] scan_idx;
  logic [1:0] wl;
  logic [3:0] cmax;
  logic [3:0] cmax_held;
  logic rs_blk_held;
  logic rs_cur_held;
  logic [2:0] x_sfx;
  logic [2:0] y_sfx;
  logic [2:0] sfx_total;
  logic rs_blk;
  logic rs_cur;
  logic pending_sig;
  logic pending_gt1;
  logic [3:0] ngt1;
  logic [4:0] ksig_iss;
  logic [3:0] ngt1_iss;
  logic kgt1_any_iss;
  logic [4:0] nsign;
  logic [4:0] sign_left;

  // contexts of the current sub-block and its successor
  logic [SbIdxW-1:0] sb_prev;
  logic [5:0] pos_cur;
  logic [5:0] pos_prev;
  logic [5:0] pos_zero;
  logic [1:0] nbr_cur;
  logic [1:0] nbr_prev;
  logic [1:0] nbr_zero;
  logic [1:0] ctx_set;

  slp_rem_state_t grp_src;
  logic [2:0] grp_skip;
  logic [15:0][2:0] grp_commit;
  logic [15:0] grp_done;
  slp_rem_state_t grp_ones;

  function automatic logic [2:0] suffix_len(input logic [3:0] prefix);
    return (prefix > 4'd3) ? 3'(prefix[3:1] - 3'd1) : 3'd0;
  endfunction

  // leave a finished sub-block for the next one in decoding order
  function automatic seq_t next_sub_block(input seq_t s);
    seq_t t;
    t = s;
    t.last = 1'b0;
    if (s.sb == '0) begin
      t.ph = PhIdle;
    end else begin
      t.sb = s.sb - 1'b1;
      if (s.sb == SbIdxW'(1)) begin
        t.ph = PhSig;
        t.n  = 4'd15;
      end else begin
        t.ph = PhCsbf;
      end
    end
    return t;
  endfunction

  // geometry of the resolved state, which may be a new block
  assign log2_size = res.blk.log2_size;
  assign c_idx = res.blk.c_idx;
  assign scan_idx = res.blk.scan_idx;
  assign wl = 2'(log2_size - 3'd2);
  assign cmax = {log2_size, 1'b0} - 4'd1;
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

  assign rs_blk = (rs_i.blk_id == res.blk_id);
  assign rs_cur = rs_blk && (rs_i.sb == res.sb);
  assign rs_blk_held = (rs_i.blk_id == seq_q.blk_id);
  assign rs_cur_held = rs_blk_held && (rs_i.sb == seq_q.sb);
  assign pending_sig = (out_fresh == 2'd1) && (newest_kind == DescSig);
  assign pending_gt1 = (out_fresh == 2'd1) && (newest_kind == DescGt1);
  assign ngt1 = (ksig > 5'd8) ? 4'd8 : ksig[3:0];

  // the request formed with a state change sees the knowledge that goes with it
  assign ksig_iss = res_reset.sig_load ? 5'(res_reset.sig_one) : ksig;
  assign ngt1_iss = (ksig_iss > 5'd8) ? 4'd8 : ksig_iss[3:0];
  assign kgt1_any_iss = kgt1_any && !res_reset.gt1_clear;
  assign nsign = rs_i.sig_count - 5'(rs_i.hidden);
  assign sign_left = nsign - res.k;
  assign x_sfx = suffix_len(rs_i.x_prefix);
  assign y_sfx = suffix_len(rs_i.y_prefix);
  assign sfx_total = x_sfx + y_sfx;

  assign sb_prev = res.sb - 1'b1;
  assign pos_cur = scan_pos(wl, scan_idx, res.sb);
  assign pos_prev = scan_pos(wl, scan_idx, sb_prev);
  assign pos_zero = scan_pos(wl, scan_idx, '0);
  assign nbr_cur = csbf_nbr(rs_i.csbf, wl, pos_cur);
  assign nbr_prev = csbf_nbr(rs_i.csbf, wl, pos_prev);
  assign nbr_zero = csbf_nbr(rs_i.csbf, wl, pos_zero);
  assign ctx_set = {(res.sb != '0) && (c_idx == 2'd0), res.g1_prev};

  // state changes that need no request
  always_comb begin
    res = seq_q;
    res_reset = '0;
    pend_take = 1'b0;

    case (seq_q.ph)
      PhLastX: begin
        if (x_term || seq_q.k == 5'(seq_q.blk.log2_size)) begin
          res.ph = PhLastY;
          res.k  = '0;
        end
      end
      PhLastY: begin
        if (y_term || seq_q.k == 5'(seq_q.blk.log2_size)) begin
          res.ph = PhSuffix;
          res.k  = '0;
        end
      end
      PhSuffix: begin
        if (rs_blk_held && rs_i.pfx_done && sfx_total == 3'd0) begin
          res.ph = PhLastWait;
        end
      end
      PhLastWait: begin
        if (rs_blk_held && rs_i.last_ready) begin
          res.sb = rs_i.last_sb;
          res.last = 1'b1;
          res.k = '0;
          res_reset.sig_load = 1'b1;
          res_reset.sig_one = 1'b1;
          if (rs_i.last_pos == 4'd0) begin
            res.ph = PhGt1;
            res.g1_prev = kgt1_any_q;
            res_reset.gt1_clear = 1'b1;
          end else begin
            res.ph = PhSig;
            res.n  = rs_i.last_pos - 4'd1;
          end
        end
      end
      PhAltRes: begin
        // csbf of this sub-block came from the request before the alt group
        if (out_fresh <= 2'd1) begin
          if ((out_q == 2'd2) ? bin_res_i.value[0] : kcsbf_q) begin
            res.ph = PhSig;
            res.n = 4'd13;
            res_reset.sig_load = 1'b1;
          end else if (seq_q.sb != SbIdxW'(1)) begin
            res.sb = seq_q.sb - 1'b1;
            res.ph = PhAlt;
          end else begin
            res.sb = '0;
            res.ph = PhSig;
            res.n = 4'd14;
            res_reset.sig_load = 1'b1;
          end
        end
      end
      PhGt1: begin
        if (out_fresh > 2'd1) begin
          res = seq_q;
        end else if (seq_q.k == '0) begin
          if (!pending_sig && ksig == '0) begin
            res = next_sub_block(seq_q);
            res_reset.sig_load = (res.ph == PhSig);
          end
        end else if ({seq_q.k[3:0], 1'b0} >= {1'b0, ngt1}) begin
          res.ph = PhGt2;
        end
      end
      PhGt2: begin
        if (out_fresh <= 2'd1 && !kgt1_any && !pending_gt1) begin
          res.ph = PhSign;
          res.k  = '0;
        end
      end
      PhRem: begin
        if (rs_cur_held && rs_i.gt_done && rs_i.plan.count == '0) begin
          res = next_sub_block(seq_q);
          res_reset.sig_load = (res.ph == PhSig);
        end
      end
      PhRemWait: begin
        if (rem_done_now) begin
          res = next_sub_block(seq_q);
          res_reset.sig_load = (res.ph == PhSig);
        end else if (rem_ones_now) begin
          // a continuation behind a group of four ones runs, otherwise s1 is exact
          if (seq_q.cont) begin
            res.cont = 1'b0;
          end else begin
            res.ph = PhRemExact;
            res.use_s1 = 1'b1;
          end
        end else if (rem_live) begin
          res.ph = PhRemExact;
          res.use_s1 = 1'b0;
          res.doomed = seq_q.cont;
          res.cont = 1'b0;
        end
      end
      default: ;
    endcase

    // a queued block starts as soon as the previous one has issued its last request
    if (res.ph == PhIdle && pend_valid_q) begin
      res.ph = PhLastX;
      res.blk = pend_q;
      res.blk_id = !seq_q.blk_id;
      res.k = '0;
      res.g1_prev = 1'b0;
      res_reset.term_clear = 1'b1;
      res_reset.gt1_clear = 1'b1;
      pend_take = 1'b1;
    end
  end

  // rem group tables, from the start, from s1 or from the decoded state; the source
  // comes from registered state so that the tables do not wait for the resolution
  always_comb begin
    grp_skip = 3'd0;
    grp_src  = rem_start(rs_i.plan.count);
    case (seq_q.ph)
      PhGt2: grp_skip = nsign[2:0];
      PhSign: grp_skip = 3'(nsign - seq_q.k);
      PhRemWait: grp_src = (krem_valid_q && !krem_ones_q) ? rs_i.rem : seq_q.s1;
      PhRemExact: grp_src = seq_q.use_s1 ? seq_q.s1 : rs_i.rem;
      default: ;
    endcase
    rem_group(grp_src, rs_i.plan, grp_skip, grp_commit, grp_done, grp_ones);
  end

  // request for the resolved state
  always_comb begin
    logic [3:0] bin0;
    logic [CtxW-1:0] ctx_a;
    logic [CtxW-1:0] ctx_b;
    logic [CtxW-1:0] ctx_c;
    logic second;
    logic last_group;
    logic [2:0] count;

    want = 1'b0;
    req = '0;
    nx = res;
    iss_reset = '0;
    desc = '0;
    desc.resid = res.blk;
    desc.blk_id = res.blk_id;
    desc.sb = res.sb;
    desc.pos = res.k[3:0];
    bin0 = '0;
    ctx_a = '0;
    ctx_b = '0;
    ctx_c = '0;
    second = 1'b0;
    last_group = 1'b0;
    count = '0;

    case (res.ph)
      PhLastX, PhLastY: begin
        // truncated rice prefix in pairs, later pairs only while all bins were 1
        bin0 = {res.k[2:0], 1'b0};
        ctx_a = last_ctx(log2_size, c_idx, res.ph == PhLastY, bin0);
        ctx_b = last_ctx(log2_size, c_idx, res.ph == PhLastY, bin0 + 4'd1);
        second = (bin0 + 4'd1 < cmax);
        want = 1'b1;
        req = regular_req((res.k == '0) ? CondAlways : CondOnes, ctx_a, 1'b0, ctx_b, second, ctx_b);
        desc.kind = (res.ph == PhLastY) ? DescLastY : DescLastX;
        desc.start = (res.ph == PhLastX) && (res.k == '0);
        nx.k = res.k + 5'd1;
      end

      PhSuffix: begin
        if (rs_blk && rs_i.pfx_done && sfx_total != res.k[2:0]) begin
          count = (sfx_total - res.k[2:0] > 3'd4) ? 3'd4 : sfx_total - res.k[2:0];
          want = 1'b1;
          req = bypass_req(count);
          desc.kind = DescSuffix;
          desc.count = count;
          nx.k = res.k + 5'(count);
          if (res.k[2:0] + count == sfx_total) begin
            nx.ph = PhLastWait;
          end
        end
      end

      PhCsbf: begin
        want = 1'b1;
        req = regular_req(CondAlways, csbf_ctx(c_idx, nbr_cur), 1'b0, '0, 1'b0, '0);
        desc.kind = DescCsbf;
        nx.ph = PhAlt;
      end

      PhAlt: begin
        // the last csbf picks: its own sig pair, or the next sub-block's csbf
        ctx_a = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, 4'd15, nbr_cur);
        ctx_b = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, 4'd14, nbr_cur);
        if (res.sb != SbIdxW'(1)) begin
          ctx_c = csbf_ctx(c_idx, nbr_prev);
        end else begin
          ctx_c = sig_ctx(log2_size, c_idx, scan_idx, pos_zero, 4'd15, nbr_zero);
        end
        want = 1'b1;
        req = regular_req(CondAlways, ctx_a, 1'b1, ctx_b, 1'b1, ctx_b);
        req.sel = SelLast;
        req.ctx_a[0] = ctx_c;
        req.next[0][0] = NextNone;
        req.next[0][1] = NextNone;
        desc.kind = DescAlt;
        nx.ph = PhAltRes;
      end

      PhSig: begin
        ctx_a = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, res.n, nbr_cur);
        ctx_b = sig_ctx(log2_size, c_idx, scan_idx, pos_cur, res.n - 4'd1, nbr_cur);
        second = (res.n != 4'd0);
        want = 1'b1;
        req = regular_req(CondAlways, ctx_a, second, ctx_b, second, ctx_b);
        desc.kind = DescSig;
        desc.pos = res.n;
        desc.count = second ? 3'd2 : 3'd1;

        // sig_coeff_flag at 0 is inferred when nothing above it was 1
        if (res.sb != '0 && !res.last && res.n == 4'd1 && ksig_iss == '0) begin
          req.sel = SelAny;
          req.next[0][0] = NextNone;
          desc.dc_var = 1'b1;
        end
        nx.n = res.n - 4'd2;
        if (res.n <= 4'd1) begin
          nx.ph = PhGt1;
          nx.k = '0;
          nx.g1_prev = kgt1_any_q;
          iss_reset.gt1_clear = 1'b1;
        end
      end

      PhGt1: begin
        desc.kind = DescGt1;
        if (res.k == '0) begin
          ctx_a = gt1_ctx(c_idx, ctx_set, 2'd1);
          ctx_b = gt1_ctx(c_idx, ctx_set, 2'd2);
          ctx_c = gt1_ctx(c_idx, ctx_set, 2'd0);
          if (!pending_sig) begin
            want = (ksig_iss != '0);
            second = (ngt1_iss >= 4'd2);
            last_group = (ngt1_iss <= 4'd2);
            req = regular_req(CondAlways, ctx_a, second, ctx_b, second, ctx_c);
          end else if (ksig_iss >= 5'd2) begin
            want = 1'b1;
            req  = regular_req(CondAlways, ctx_a, 1'b1, ctx_b, 1'b1, ctx_c);
          end else if (ksig_iss == 5'd1 || newest_dc_var) begin
            // the last sig group decides whether a second coefficient exists
            want = 1'b1;
            last_group = (ksig_iss == 5'd0);
            req = regular_req(CondAlways, ctx_a, 1'b1, ctx_b, 1'b1, ctx_c);
            req.sel = (ksig_iss == 5'd1) ? SelAny : SelLast;
            req.next[0][0] = NextNone;
            req.next[0][1] = NextNone;
          end
        end else begin
          second = ({res.k[3:0], 1'b1} < {1'b0, ngt1_iss});
          last_group = ({res.k[3:0], 1'b0} + 5'd2 >= {1'b0, ngt1_iss});
          want = 1'b1;
          if (kgt1_any_iss) begin
            ctx_a = gt1_ctx(c_idx, ctx_set, 2'd0);
            req   = regular_req(CondAlways, ctx_a, second, ctx_a, second, ctx_a);
          end else begin
            // greater1Ctx is 3 after zeros and 0 once a 1 was seen
            ctx_a = gt1_ctx(c_idx, ctx_set, 2'd3);
            ctx_c = gt1_ctx(c_idx, ctx_set, 2'd0);
            req = regular_req(CondAlways, ctx_a, second, ctx_a, second, ctx_c);
            req.sel = SelAny;
            req.ctx_a[1] = ctx_c;
            req.next[1][0] = second ? NextSame : NextNone;
            req.next[1][1] = second ? NextSame : NextNone;
          end
        end
        desc.count = second ? 3'd2 : 3'd1;
        nx.k = res.k + 5'd1;
        if (last_group) begin
          nx.ph = PhGt2;
        end
      end

      PhGt2: begin
        ctx_a = gt2_ctx(c_idx, ctx_set);
        if (kgt1_any_iss) begin
          want = 1'b1;
          req  = regular_req(CondAlways, ctx_a, 1'b0, '0, 1'b0, '0);
        end else if (pending_gt1 && !ngt1_iss[0]) begin
          want = 1'b0;
        end else begin
          // a single last greater1 bin: greater2 exists exactly when it is 1
          want = 1'b1;
          req  = regular_req(CondOnes, ctx_a, 1'b0, '0, 1'b0, '0);
        end
        desc.kind = DescGt2;
        nx.ph = PhSign;
        nx.k = '0;
      end

      PhSign: begin
        if (rs_cur && rs_i.sig_done) begin
          want = 1'b1;
          if (sign_left > 5'd4) begin
            req = bypass_req(3'd4);
            desc.kind = DescSign;
            desc.count = 3'd4;
            nx.k = res.k + 5'd4;
          end else if (rs_i.gt_done && rs_i.plan.count != '0 && sign_left != 5'd4) begin
            req = bypass_req(3'd4);
            req.commit = grp_commit;
            desc.kind = DescRem;
            desc.skip = sign_left[2:0];
            desc.done_mask = grp_done;
            nx.ph = PhRemWait;
            nx.cont = 1'b0;
            nx.s1 = grp_ones;
          end else begin
            req = bypass_req(sign_left[2:0]);
            desc.kind = DescSign;
            desc.count = sign_left[2:0];
            if (rs_i.gt_done && rs_i.plan.count == '0) begin
              nx = next_sub_block(res);
              iss_reset.sig_load = (nx.ph == PhSig);
            end else begin
              nx.ph = PhRem;
            end
          end
        end
      end

      PhRem: begin
        if (rs_cur && rs_i.gt_done) begin
          want = 1'b1;
          req = bypass_req(3'd4);
          req.commit = grp_commit;
          desc.kind = DescRem;
          desc.done_mask = grp_done;
          nx.ph = PhRemWait;
          nx.cont = 1'b0;
          nx.s1 = grp_ones;
        end
      end

      PhRemWait: begin
        // keep a unary run going while the oldest group may still be all ones
        if (!res.cont && !res.s1.done && !res.s1.err) begin
          want = 1'b1;
          req = bypass_req(3'd4);
          req.cond = CondOnes;
          req.commit = grp_commit;
          desc.kind = DescRem;
          desc.done_mask = grp_done;
          nx.cont = 1'b1;
          nx.s1 = grp_ones;
        end
      end

      PhRemExact: begin
        if (res.use_s1 || (rs_cur && (out_q == 2'd0 || (out_q == 2'd1 && res.doomed)))) begin
          want = 1'b1;
          req = bypass_req(3'd4);
          req.commit = grp_commit;
          desc.kind = DescRem;
          desc.done_mask = grp_done;
          nx.ph = PhRemWait;
          nx.cont = 1'b0;
          nx.doomed = 1'b0;
          nx.use_s1 = 1'b0;
          nx.s1 = grp_ones;
        end
      end

      default: ;
    endcase
  end

  // each outstanding result may close one sub-block of at most three beats
  assign can_go = !halt_i && (out_fresh <= 2'd1) &&
      (7'(rec_used_i) + 7'd3 * 7'(out_fresh + 2'd1) <= 7'(RecSlots));
  assign present = hold_q || (want && can_go);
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
      if (want && can_go && bin_req_ready_i) begin
        seq_d = nx;
        apply_reset = res_reset | iss_reset;
      end
    end
  end

  // pending residual request
  assign resid_ready_o = !pend_valid_q && !halt_i;
  assign bad_req_o = resid_valid_i && resid_ready_o &&
      (resid_i.log2_size < 3'd2 || resid_i.log2_size > 3'd5 || resid_i.c_idx == 2'd3 ||
       resid_i.scan_idx == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_q <= '0;
    end else if (flush_i) begin
      pend_valid_q <= 1'b0;
    end else begin
      if (resid_valid_i && resid_ready_o && !bad_req_o) begin
        pend_valid_q <= 1'b1;
        pend_q <= resid_i;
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
      if (!hold_q && want && can_go && !bin_req_ready_i) begin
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

  // outstanding requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      desc_q <= '0;
    end else if (flush_i) begin
      out_q <= '0;
    end else begin
      if (res_now) begin
        desc_q[0] <= desc_q[1];
      end
      if (accept) begin
        desc_q[out_fresh[0]] <= push_desc;
      end
      out_q <= out_fresh + {1'b0, accept};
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
