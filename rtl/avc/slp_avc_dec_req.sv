module slp_avc_dec_req
  import slp_pkg::*;
  import slp_avc_pkg::*;
#(
    parameter int unsigned PrefixGroups = 7,
    parameter int unsigned UnaryGroups  = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input slp_avc_walk_e state_i,
    input logic [2:0] group_i,
    input logic [4:0] suffix_left_i,
    input logic prefix_odd_i,
    input logic [2:0] cat_i,
    input logic field_i,
    input idx_t pos_i,
    input idx_t level_idx_i,
    input logic [CtxW-1:0] sig_base_i,
    input logic [CtxW-1:0] last_base_i,
    input logic [CtxW-1:0] abs_base_i,
    input logic [CtxW-1:0] prefix_ctx_i,
    input logic [2:0] eq1_inc_i,
    input logic [2:0] gt1_cap_i,
    input logic [1:0] cbf_inc_i,
    input logic anchor_known_i,
    input logic desc_room_i,
    input logic halt_i,
    input logic abort_i,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    output slp_avc_desc_t desc_o,
    output logic [2:0] group_bins_o
);

  `include "slp_assert.svh"

  logic [2:0] group_bins;
  idx_t slot;
  logic [CtxW-1:0] sig_ctx;
  logic [CtxW-1:0] last_ctx;

  assign slot = coef_slot(cat_i, field_i, level_idx_i);
  assign group_bins = (suffix_left_i > 5'd4) ? 3'd4 : suffix_left_i[2:0];
  assign sig_ctx = sig_base_i + CtxW'(sig_inc(cat_i, pos_i));
  assign last_ctx = last_base_i + CtxW'(sig_inc(cat_i, pos_i));

  // request of the effective state
  always_comb begin
    bin_req_o = '0;
    bin_req_o.kind = BinRegular;
    bin_req_o.cond = CondAlways;
    bin_req_o.sel = SelNone;
    bin_req_o.next = {4{NextNone}};
    bin_req_o.count = 3'd1;
    bin_req_o.commit = full_commit(3'd1);
    bin_req_o.term = TermEndOfSlice;
    bin_req_valid_o = 1'b0;
    desc_o = '0;
    desc_o.slot = slot;

    unique case (state_i)
      WalkCbf: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.ctx_a[0] = CtxW'(AvcCbfOffset) + cbf_offset(cat_i) + CtxW'(cbf_inc_i);
        desc_o.kind = DescCbf;
      end
      WalkSig0: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.cond = CondOnes;
        bin_req_o.ctx_a[0] = sig_ctx;
        bin_req_o.ctx_b[1] = last_ctx;
        bin_req_o.next[0][1] = NextIndex;
        desc_o.kind = DescSig;
        desc_o.slot = pos_i;
      end
      WalkSig: begin
        // if the previous request ended the map, this one is bin 0 of the first level
        bin_req_valid_o = anchor_known_i;
        bin_req_o.sel = SelLast;
        bin_req_o.ctx_a[0] = sig_ctx;
        bin_req_o.ctx_b[0] = last_ctx;
        bin_req_o.ctx_b[1] = last_ctx;
        bin_req_o.next[0][1] = NextIndex;
        desc_o.kind = DescSig;
        desc_o.slot = pos_i;
      end
      WalkPrefix0: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.ctx_a[0] = abs_base_i + CtxW'(eq1_inc_i);
        bin_req_o.ctx_b[1] = abs_base_i + CtxW'(5) + CtxW'(gt1_cap_i);
        bin_req_o.next[0][1] = NextIndex;
        bin_req_o.next[1][1] = NextIndex;
        desc_o.kind = DescPrefix;
      end
      WalkPrefix: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.cond = CondOnes;
        bin_req_o.ctx_a[0] = prefix_ctx_i;
        if (!(prefix_odd_i && group_i == 3'(PrefixGroups))) begin
          bin_req_o.next[0][1] = NextSame;
          bin_req_o.next[1][1] = NextSame;
        end
        desc_o.kind = DescPrefix;
      end
      WalkUnary: begin
        bin_req_valid_o = (group_i < 3'(UnaryGroups));
        bin_req_o.kind = BinBypass;
        bin_req_o.cond = CondOnes;
        bin_req_o.count = (group_i == 3'd3) ? 3'd3 : 3'd4;
        bin_req_o.commit = unary_commit(bin_req_o.count);
        desc_o.kind = DescUnary;
        desc_o.group = group_i[1:0];
      end
      WalkSuffix: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.kind = BinBypass;
        bin_req_o.count = group_bins;
        bin_req_o.commit = full_commit(group_bins);
        desc_o.kind = DescSuffix;
        desc_o.width = group_bins;
        desc_o.sign = (suffix_left_i <= 5'd4);
      end
      WalkSign: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.kind = BinBypass;
        desc_o.kind = DescSign;
      end
      default: begin
      end
    endcase
    // only a SelLast request reads ctx_a[1], so it does not wait for the state decision
    bin_req_o.ctx_a[1] = abs_base_i + CtxW'(1);
    if (!desc_room_i || halt_i || abort_i) begin
      bin_req_valid_o = 1'b0;
    end
  end

  assign group_bins_o = group_bins;

  // checks
  `SLP_ASSERT_KNOWN(req_valid_known, bin_req_valid_o)

endmodule
