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
    input slp_hevc_walk_t state_i,
    input slp_hevc_walk_t resolved_i,
    input slp_hevc_known_reset_t resolved_reset_i,
    input slp_hevc_ctx_t ctx_i,
    input slp_hevc_decoded_t decoded_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [4:0] sig_count_i,
    input logic gt1_one_seen_i,
    input logic gt1_one_registered_i,
    input logic rem_held_i,
    input logic rem_held_ones_i,
    input logic pending_sig_i,
    input logic pending_gt1_i,
    input logic newest_infer_dc_i,
    input logic [1:0] outstanding_i,
    output logic want_o,
    output slp_bin_req_t req_o,
    output slp_hevc_walk_t issue_state_o,
    output slp_hevc_known_reset_t issue_reset_o,
    output slp_hevc_desc_t desc_o
);

  `include "slp_assert.svh"

  logic [3:0] cmax;
  logic same_block;
  logic same_sub_block;
  logic [4:0] issue_sig_count;
  logic [3:0] issue_gt1_needed;
  logic issue_gt1_one_seen;
  logic [4:0] signs_coded;
  logic [4:0] signs_left;
  logic [2:0] x_suffix_length;
  logic [2:0] y_suffix_length;
  logic [2:0] suffix_total;

  slp_rem_state_t group_source;
  logic [2:0] group_skip;
  logic [15:0][2:0] group_commit;
  /* verilator lint_off UNUSEDSIGNAL */
  // the done mask of a group is formed in the cycle after its issue, and the state after
  // four ones in closed form; the table's own serve the checks
  logic [15:0] group_done;
  slp_rem_state_t table_ones_state;
  // for checks only: the tables one plain step at a time
  logic [15:0][2:0] ref_commit;
  logic [15:0] ref_done;
  slp_rem_state_t ref_ones_state;
  /* verilator lint_on UNUSEDSIGNAL */
  slp_rem_state_t group_ones_state;

  assign cmax = {resolved_i.blk.log2_size, 1'b0} - 4'd1;
  assign same_block = (decoded_i.blk_id == resolved_i.blk_id);
  assign same_sub_block = same_block && (decoded_i.sub_block == resolved_i.sub_block);

  // the request formed with a state change sees the counts that go with it
  assign issue_sig_count =
      resolved_reset_i.sig_count_load ? 5'(resolved_reset_i.sig_count_one) : sig_count_i;
  assign issue_gt1_needed = (issue_sig_count > 5'd8) ? 4'd8 : issue_sig_count[3:0];
  assign issue_gt1_one_seen = gt1_one_seen_i && !resolved_reset_i.gt1_one_clear;
  assign signs_coded = decoded_i.sig_count - 5'(decoded_i.hidden);
  assign signs_left = signs_coded - resolved_i.issued;
  assign x_suffix_length = last_suffix_length(decoded_i.x_prefix);
  assign y_suffix_length = last_suffix_length(decoded_i.y_prefix);
  assign suffix_total = x_suffix_length + y_suffix_length;

  // rem group tables, from the start, from the ones state or from the decoded state; the
  // source comes from registered state so that the tables do not wait for the resolution
  always_comb begin
    group_skip   = 3'd0;
    group_source = rem_start(decoded_i.plan.count);
    case (state_i.phase)
      PhGt2: group_skip = signs_coded[2:0];
      PhSign: group_skip = 3'(signs_coded - state_i.issued);
      PhRemWait: begin
        group_source = (rem_held_i && !rem_held_ones_i) ? decoded_i.rem : state_i.ones_state;
      end
      PhRemExact: group_source = state_i.use_ones_state ? state_i.ones_state : decoded_i.rem;
      default: ;
    endcase
    rem_group(group_source, decoded_i.plan, group_skip, group_commit, group_done, table_ones_state);
    rem_group_ref(group_source, decoded_i.plan, group_skip, ref_commit, ref_done, ref_ones_state);
  end

  assign group_ones_state = rem_ones(group_source, decoded_i.plan, group_skip);

  // request for the resolved state; its contexts come ready from ctx_i
  always_comb begin
    logic [3:0] first_bin;
    logic second;
    logic last_group;
    logic [2:0] count;

    want_o = 1'b0;
    req_o = '0;
    issue_state_o = resolved_i;
    issue_reset_o = '0;
    desc_o = '0;
    desc_o.resid = resolved_i.blk;
    desc_o.blk_id = resolved_i.blk_id;
    desc_o.sub_block = resolved_i.sub_block;
    desc_o.pos = resolved_i.issued[3:0];
    desc_o.group_source = group_source;
    desc_o.group_plan = decoded_i.plan;
    desc_o.group_skip = group_skip;
    first_bin = '0;
    second = 1'b0;
    last_group = 1'b0;
    count = '0;

    case (resolved_i.phase)
      PhLastX, PhLastY: begin
        // truncated rice prefix in pairs, later pairs only while all bins were 1
        first_bin = {resolved_i.issued[2:0], 1'b0};
        second = (first_bin + 4'd1 < cmax);
        want_o = 1'b1;
        req_o = regular_pick(
          (resolved_i.issued == '0) ? CondAlways : CondOnes,
          ctx_i.ctx[0],
          1'b0,
          ctx_i.ctx[1],
          ctx_i.same01,
          second,
          ctx_i.ctx[1],
          ctx_i.same01
        );
        desc_o.kind = (resolved_i.phase == PhLastY) ? DescLastY : DescLastX;
        desc_o.start = (resolved_i.phase == PhLastX) && (resolved_i.issued == '0);
        issue_state_o.issued = resolved_i.issued + 5'd1;
      end

      PhSuffix: begin
        if (same_block && decoded_i.prefix_done && suffix_total != resolved_i.issued[2:0]) begin
          count = suffix_total - resolved_i.issued[2:0];
          count = (count > 3'd4) ? 3'd4 : count;
          want_o = 1'b1;
          req_o = bypass_req(count);
          desc_o.kind = DescSuffix;
          desc_o.count = count;
          issue_state_o.issued = resolved_i.issued + 5'(count);
          if (resolved_i.issued[2:0] + count == suffix_total) begin
            issue_state_o.phase = PhLastWait;
          end
        end
      end

      PhCsbf: begin
        want_o = 1'b1;
        req_o = regular_pick(CondAlways, ctx_i.ctx[0], 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
        desc_o.kind = DescCsbf;
        issue_state_o.phase = PhAlt;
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
        issue_state_o.phase = PhAltRes;
      end

      PhSig: begin
        second = (resolved_i.sig_pos != 4'd0);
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
        desc_o.pos = resolved_i.sig_pos;
        desc_o.count = second ? 3'd2 : 3'd1;

        // sig_coeff_flag at 0 is inferred when nothing above it was 1
        if (resolved_i.sub_block != '0 && !resolved_i.has_last && resolved_i.sig_pos == 4'd1 &&
            issue_sig_count == '0) begin
          req_o.sel = SelAny;
          req_o.next[0][0] = NextNone;
          desc_o.infer_dc = 1'b1;
        end
        issue_state_o.sig_pos = resolved_i.sig_pos - 4'd2;
        if (resolved_i.sig_pos <= 4'd1) begin
          issue_state_o.phase = PhGt1;
          issue_state_o.issued = '0;
          issue_state_o.prev_gt1_one = gt1_one_registered_i;
          issue_reset_o.gt1_one_clear = 1'b1;
        end
      end

      PhGt1: begin
        desc_o.kind = DescGt1;
        if (resolved_i.issued == '0) begin
          if (!pending_sig_i) begin
            want_o = (issue_sig_count != '0);
            second = (issue_gt1_needed >= 4'd2);
            last_group = (issue_gt1_needed <= 4'd2);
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
          end else if (issue_sig_count >= 5'd2) begin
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
          end else if (issue_sig_count == 5'd1 || newest_infer_dc_i) begin
            // the last sig group decides whether a second coefficient exists
            want_o = 1'b1;
            last_group = (issue_sig_count == 5'd0);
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
            req_o.sel = (issue_sig_count == 5'd1) ? SelAny : SelLast;
            req_o.next[0][0] = NextNone;
            req_o.next[0][1] = NextNone;
          end
        end else begin
          second = ({resolved_i.issued[3:0], 1'b1} < {1'b0, issue_gt1_needed});
          last_group = ({resolved_i.issued[3:0], 1'b0} + 5'd2 >= {1'b0, issue_gt1_needed});
          want_o = 1'b1;
          if (issue_gt1_one_seen) begin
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
        issue_state_o.issued = resolved_i.issued + 5'd1;
        if (last_group) begin
          issue_state_o.phase = PhGt2;
        end
      end

      PhGt2: begin
        if (issue_gt1_one_seen) begin
          want_o = 1'b1;
          req_o  = regular_pick(CondAlways, ctx_i.ctx[0], 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
        end else if (pending_gt1_i && !issue_gt1_needed[0]) begin
          want_o = 1'b0;
        end else begin
          // a single last greater1 bin: greater2 exists exactly when it is 1
          want_o = 1'b1;
          req_o  = regular_pick(CondOnes, ctx_i.ctx[0], 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
        end
        desc_o.kind = DescGt2;
        issue_state_o.phase = PhSign;
        issue_state_o.issued = '0;
      end

      PhSign: begin
        if (same_sub_block && decoded_i.sig_done) begin
          want_o = 1'b1;
          if (signs_left > 5'd4) begin
            req_o = bypass_req(3'd4);
            desc_o.kind = DescSign;
            desc_o.count = 3'd4;
            issue_state_o.issued = resolved_i.issued + 5'd4;
          end else if (decoded_i.gt_done && decoded_i.plan.count != '0 && signs_left != 5'd4) begin
            req_o = bypass_req(3'd4);
            req_o.commit = group_commit;
            desc_o.kind = DescRem;
            desc_o.skip = signs_left[2:0];
            issue_state_o.phase = PhRemWait;
            issue_state_o.continued = 1'b0;
            issue_state_o.ones_state = group_ones_state;
          end else begin
            req_o = bypass_req(signs_left[2:0]);
            desc_o.kind = DescSign;
            desc_o.count = signs_left[2:0];
            if (decoded_i.gt_done && decoded_i.plan.count == '0) begin
              issue_state_o = next_sub_block(resolved_i);
              issue_reset_o.sig_count_load = (issue_state_o.phase == PhSig);
            end else begin
              issue_state_o.phase = PhRem;
            end
          end
        end
      end

      PhRem: begin
        if (same_sub_block && decoded_i.gt_done) begin
          want_o = 1'b1;
          req_o = bypass_req(3'd4);
          req_o.commit = group_commit;
          desc_o.kind = DescRem;
          issue_state_o.phase = PhRemWait;
          issue_state_o.continued = 1'b0;
          issue_state_o.ones_state = group_ones_state;
        end
      end

      PhRemWait: begin
        // keep a unary run going while the oldest group may still be all ones
        if (!resolved_i.continued && !resolved_i.ones_state.done &&
            !resolved_i.ones_state.err) begin
          want_o = 1'b1;
          req_o = bypass_req(3'd4);
          req_o.cond = CondOnes;
          req_o.commit = group_commit;
          desc_o.kind = DescRem;
          issue_state_o.continued = 1'b1;
          issue_state_o.ones_state = group_ones_state;
        end
      end

      PhRemExact: begin
        if (resolved_i.use_ones_state ||
            (same_sub_block &&
             (outstanding_i == 2'd0 || (outstanding_i == 2'd1 && resolved_i.doomed)))) begin
          want_o = 1'b1;
          req_o = bypass_req(3'd4);
          req_o.commit = group_commit;
          desc_o.kind = DescRem;
          issue_state_o.phase = PhRemWait;
          issue_state_o.continued = 1'b0;
          issue_state_o.doomed = 1'b0;
          issue_state_o.use_ones_state = 1'b0;
          issue_state_o.ones_state = group_ones_state;
        end
      end

      default: ;
    endcase
  end

  `SLP_ASSERT(
      regular_has_distinct_next,
      active_i && want_o && req_o.kind == BinRegular |-> req_o.next[0][1] != NextIndex || req_o.ctx_b[1] != req_o.ctx_a[0])

endmodule
