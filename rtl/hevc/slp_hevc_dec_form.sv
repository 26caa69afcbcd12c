module slp_hevc_dec_form
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the registered state chooses the rem group source, the resolved state the request,
    // and the request reads only some of the resets and of the decoded state
    input slp_hevc_seq_t seq_i,
    input slp_hevc_seq_t res_i,
    input slp_hevc_kreset_t res_reset_i,
    input slp_hevc_ctx_t ctx_i,
    input slp_hevc_rs_t rs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [4:0] ksig_i,
    input logic kgt1_any_i,
    input logic kgt1_any_q_i,
    input logic krem_valid_i,
    input logic krem_ones_i,
    input logic pending_sig_i,
    input logic pending_gt1_i,
    input logic newest_dc_var_i,
    input logic [1:0] out_i,
    output logic want_o,
    output slp_bin_req_t req_o,
    output slp_hevc_seq_t nx_o,
    output slp_hevc_kreset_t iss_reset_o,
    output slp_hevc_desc_t desc_o
);

  `include "slp_assert.svh"

  logic [3:0] cmax;
  logic rs_blk;
  logic rs_cur;
  logic [4:0] ksig_iss;
  logic [3:0] ngt1_iss;
  logic kgt1_any_iss;
  logic [4:0] nsign;
  logic [4:0] sign_left;
  logic [2:0] x_sfx;
  logic [2:0] y_sfx;
  logic [2:0] sfx_total;

  slp_rem_state_t grp_src;
  logic [2:0] grp_skip;
  logic [15:0][2:0] grp_commit;
  /* verilator lint_off UNUSEDSIGNAL */
  // the done mask of a group is formed in the cycle after its issue, and the state after
  // four ones in closed form; the table's own serve the checks
  logic [15:0] grp_done;
  slp_rem_state_t grp_ones;
  // for checks only: the tables one plain step at a time
  logic [15:0][2:0] ref_commit;
  logic [15:0] ref_done;
  slp_rem_state_t ref_ones;
  /* verilator lint_on UNUSEDSIGNAL */
  slp_rem_state_t grp_s1;

  function automatic logic [2:0] suffix_len(input logic [3:0] prefix);
    return (prefix > 4'd3) ? 3'(prefix[3:1] - 3'd1) : 3'd0;
  endfunction

  // leave a finished sub-block for the next one in decoding order
  function automatic slp_hevc_seq_t next_sub_block(input slp_hevc_seq_t s);
    slp_hevc_seq_t t;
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

  assign cmax = {res_i.blk.log2_size, 1'b0} - 4'd1;
  assign rs_blk = (rs_i.blk_id == res_i.blk_id);
  assign rs_cur = rs_blk && (rs_i.sb == res_i.sb);

  // the request formed with a state change sees the knowledge that goes with it
  assign ksig_iss = res_reset_i.sig_load ? 5'(res_reset_i.sig_one) : ksig_i;
  assign ngt1_iss = (ksig_iss > 5'd8) ? 4'd8 : ksig_iss[3:0];
  assign kgt1_any_iss = kgt1_any_i && !res_reset_i.gt1_clear;
  assign nsign = rs_i.sig_count - 5'(rs_i.hidden);
  assign sign_left = nsign - res_i.k;
  assign x_sfx = suffix_len(rs_i.x_prefix);
  assign y_sfx = suffix_len(rs_i.y_prefix);
  assign sfx_total = x_sfx + y_sfx;

  // rem group tables, from the start, from s1 or from the decoded state; the source
  // comes from registered state so that the tables do not wait for the resolution
  always_comb begin
    grp_skip = 3'd0;
    grp_src  = rem_start(rs_i.plan.count);
    case (seq_i.ph)
      PhGt2: grp_skip = nsign[2:0];
      PhSign: grp_skip = 3'(nsign - seq_i.k);
      PhRemWait: grp_src = (krem_valid_i && !krem_ones_i) ? rs_i.rem : seq_i.s1;
      PhRemExact: grp_src = seq_i.use_s1 ? seq_i.s1 : rs_i.rem;
      default: ;
    endcase
    rem_group(grp_src, rs_i.plan, grp_skip, grp_commit, grp_done, grp_ones);
    rem_group_ref(grp_src, rs_i.plan, grp_skip, ref_commit, ref_done, ref_ones);
  end

  assign grp_s1 = rem_ones(grp_src, rs_i.plan, grp_skip);

  // request for the resolved state; its contexts come ready from ctx_i
  always_comb begin
    logic [3:0] bin0;
    logic second;
    logic last_group;
    logic [2:0] count;

    want_o = 1'b0;
    req_o = '0;
    nx_o = res_i;
    iss_reset_o = '0;
    desc_o = '0;
    desc_o.resid = res_i.blk;
    desc_o.blk_id = res_i.blk_id;
    desc_o.sb = res_i.sb;
    desc_o.pos = res_i.k[3:0];
    desc_o.grp_src = grp_src;
    desc_o.grp_plan = rs_i.plan;
    desc_o.grp_skip = grp_skip;
    bin0 = '0;
    second = 1'b0;
    last_group = 1'b0;
    count = '0;

    case (res_i.ph)
      PhLastX, PhLastY: begin
        // truncated rice prefix in pairs, later pairs only while all bins were 1
        bin0 = {res_i.k[2:0], 1'b0};
        second = (bin0 + 4'd1 < cmax);
        want_o = 1'b1;
        req_o = regular_pick(
          (res_i.k == '0) ? CondAlways : CondOnes,
          ctx_i.ctx[0],
          1'b0,
          ctx_i.ctx[1],
          ctx_i.same01,
          second,
          ctx_i.ctx[1],
          ctx_i.same01
        );
        desc_o.kind = (res_i.ph == PhLastY) ? DescLastY : DescLastX;
        desc_o.start = (res_i.ph == PhLastX) && (res_i.k == '0);
        nx_o.k = res_i.k + 5'd1;
      end

      PhSuffix: begin
        if (rs_blk && rs_i.pfx_done && sfx_total != res_i.k[2:0]) begin
          count = (sfx_total - res_i.k[2:0] > 3'd4) ? 3'd4 : sfx_total - res_i.k[2:0];
          want_o = 1'b1;
          req_o = bypass_req(count);
          desc_o.kind = DescSuffix;
          desc_o.count = count;
          nx_o.k = res_i.k + 5'(count);
          if (res_i.k[2:0] + count == sfx_total) begin
            nx_o.ph = PhLastWait;
          end
        end
      end

      PhCsbf: begin
        want_o = 1'b1;
        req_o = regular_pick(CondAlways, ctx_i.ctx[0], 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
        desc_o.kind = DescCsbf;
        nx_o.ph = PhAlt;
      end

      PhAlt: begin
        // the last csbf picks: its own sig pair, or the next sub-block's csbf
        want_o = 1'b1;
        req_o = regular_pick(
          CondAlways,
          ctx_i.ctx[0],
          1'b1,
          ctx_i.ctx[1],
          ctx_i.same01,
          1'b1,
          ctx_i.ctx[1],
          ctx_i.same01
        );
        req_o.sel = SelLast;
        req_o.ctx_a[0] = ctx_i.ctx[2];
        req_o.next[0][0] = NextNone;
        req_o.next[0][1] = NextNone;
        desc_o.kind = DescAlt;
        nx_o.ph = PhAltRes;
      end

      PhSig: begin
        second = (res_i.n != 4'd0);
        want_o = 1'b1;
        req_o = regular_pick(
          CondAlways,
          ctx_i.ctx[0],
          second,
          ctx_i.ctx[1],
          ctx_i.same01,
          second,
          ctx_i.ctx[1],
          ctx_i.same01
        );
        desc_o.kind = DescSig;
        desc_o.pos = res_i.n;
        desc_o.count = second ? 3'd2 : 3'd1;

        // sig_coeff_flag at 0 is inferred when nothing above it was 1
        if (res_i.sb != '0 && !res_i.last && res_i.n == 4'd1 && ksig_iss == '0) begin
          req_o.sel = SelAny;
          req_o.next[0][0] = NextNone;
          desc_o.dc_var = 1'b1;
        end
        nx_o.n = res_i.n - 4'd2;
        if (res_i.n <= 4'd1) begin
          nx_o.ph = PhGt1;
          nx_o.k = '0;
          nx_o.g1_prev = kgt1_any_q_i;
          iss_reset_o.gt1_clear = 1'b1;
        end
      end

      PhGt1: begin
        desc_o.kind = DescGt1;
        if (res_i.k == '0) begin
          if (!pending_sig_i) begin
            want_o = (ksig_iss != '0);
            second = (ngt1_iss >= 4'd2);
            last_group = (ngt1_iss <= 4'd2);
            req_o = regular_pick(
              CondAlways,
              ctx_i.ctx[0],
              second,
              ctx_i.ctx[1],
              ctx_i.same01,
              second,
              ctx_i.ctx[2],
              ctx_i.same02
            );
          end else if (ksig_iss >= 5'd2) begin
            want_o = 1'b1;
            req_o = regular_pick(
              CondAlways,
              ctx_i.ctx[0],
              1'b1,
              ctx_i.ctx[1],
              ctx_i.same01,
              1'b1,
              ctx_i.ctx[2],
              ctx_i.same02
            );
          end else if (ksig_iss == 5'd1 || newest_dc_var_i) begin
            // the last sig group decides whether a second coefficient exists
            want_o = 1'b1;
            last_group = (ksig_iss == 5'd0);
            req_o = regular_pick(
              CondAlways,
              ctx_i.ctx[0],
              1'b1,
              ctx_i.ctx[1],
              ctx_i.same01,
              1'b1,
              ctx_i.ctx[2],
              ctx_i.same02
            );
            req_o.sel = (ksig_iss == 5'd1) ? SelAny : SelLast;
            req_o.next[0][0] = NextNone;
            req_o.next[0][1] = NextNone;
          end
        end else begin
          second = ({res_i.k[3:0], 1'b1} < {1'b0, ngt1_iss});
          last_group = ({res_i.k[3:0], 1'b0} + 5'd2 >= {1'b0, ngt1_iss});
          want_o = 1'b1;
          if (kgt1_any_iss) begin
            req_o = regular_pick(CondAlways, ctx_i.ctx[2], second, ctx_i.ctx[2], 1'b1, second,
                                 ctx_i.ctx[2], 1'b1);
          end else begin
            // greater1Ctx is 3 after zeros and 0 once a 1 was seen
            req_o = regular_pick(
              CondAlways,
              ctx_i.ctx[0],
              second,
              ctx_i.ctx[0],
              1'b1,
              second,
              ctx_i.ctx[2],
              ctx_i.same02
            );
            req_o.sel = SelAny;
            req_o.ctx_a[1] = ctx_i.ctx[2];
            req_o.next[1][0] = second ? NextSame : NextNone;
            req_o.next[1][1] = second ? NextSame : NextNone;
          end
        end
        desc_o.count = second ? 3'd2 : 3'd1;
        nx_o.k = res_i.k + 5'd1;
        if (last_group) begin
          nx_o.ph = PhGt2;
        end
      end

      PhGt2: begin
        if (kgt1_any_iss) begin
          want_o = 1'b1;
          req_o  = regular_pick(CondAlways, ctx_i.ctx[0], 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
        end else if (pending_gt1_i && !ngt1_iss[0]) begin
          want_o = 1'b0;
        end else begin
          // a single last greater1 bin: greater2 exists exactly when it is 1
          want_o = 1'b1;
          req_o  = regular_pick(CondOnes, ctx_i.ctx[0], 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
        end
        desc_o.kind = DescGt2;
        nx_o.ph = PhSign;
        nx_o.k = '0;
      end

      PhSign: begin
        if (rs_cur && rs_i.sig_done) begin
          want_o = 1'b1;
          if (sign_left > 5'd4) begin
            req_o = bypass_req(3'd4);
            desc_o.kind = DescSign;
            desc_o.count = 3'd4;
            nx_o.k = res_i.k + 5'd4;
          end else if (rs_i.gt_done && rs_i.plan.count != '0 && sign_left != 5'd4) begin
            req_o = bypass_req(3'd4);
            req_o.commit = grp_commit;
            desc_o.kind = DescRem;
            desc_o.skip = sign_left[2:0];
            nx_o.ph = PhRemWait;
            nx_o.cont = 1'b0;
            nx_o.s1 = grp_s1;
          end else begin
            req_o = bypass_req(sign_left[2:0]);
            desc_o.kind = DescSign;
            desc_o.count = sign_left[2:0];
            if (rs_i.gt_done && rs_i.plan.count == '0) begin
              nx_o = next_sub_block(res_i);
              iss_reset_o.sig_load = (nx_o.ph == PhSig);
            end else begin
              nx_o.ph = PhRem;
            end
          end
        end
      end

      PhRem: begin
        if (rs_cur && rs_i.gt_done) begin
          want_o = 1'b1;
          req_o = bypass_req(3'd4);
          req_o.commit = grp_commit;
          desc_o.kind = DescRem;
          nx_o.ph = PhRemWait;
          nx_o.cont = 1'b0;
          nx_o.s1 = grp_s1;
        end
      end

      PhRemWait: begin
        // keep a unary run going while the oldest group may still be all ones
        if (!res_i.cont && !res_i.s1.done && !res_i.s1.err) begin
          want_o = 1'b1;
          req_o = bypass_req(3'd4);
          req_o.cond = CondOnes;
          req_o.commit = grp_commit;
          desc_o.kind = DescRem;
          nx_o.cont = 1'b1;
          nx_o.s1 = grp_s1;
        end
      end

      PhRemExact: begin
        if (res_i.use_s1 || (rs_cur && (out_i == 2'd0 || (out_i == 2'd1 && res_i.doomed)))) begin
          want_o = 1'b1;
          req_o = bypass_req(3'd4);
          req_o.commit = grp_commit;
          desc_o.kind = DescRem;
          nx_o.ph = PhRemWait;
          nx_o.cont = 1'b0;
          nx_o.doomed = 1'b0;
          nx_o.use_s1 = 1'b0;
          nx_o.s1 = grp_s1;
        end
      end

      default: ;
    endcase
  end

  `SLP_ASSERT(
      regular_has_distinct_next,
      active_i && want_o && req_o.kind == BinRegular |-> req_o.next[0][1] != NextIndex || req_o.ctx_b[1] != req_o.ctx_a[0])

endmodule
