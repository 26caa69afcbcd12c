module slp_hevc_dec_candidate
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter int unsigned Candidates = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input slp_hevc_walk_t state_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the candidates read the prefixes, the last position and the level plan only
    input slp_hevc_decoded_t decoded_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input slp_resid_t pending_i,
    input logic pending_valid_i,
    input logic gt1_one_seen_i,
    output slp_hevc_walk_t [Candidates-1:0] candidate_o,
    output slp_hevc_known_reset_t [Candidates-1:0] reset_o,
    output logic [Candidates-1:0] start_o,
    output logic [Candidates-2:0][1:0] table_o
);

  `include "slp_assert.svh"

  logic same_block;
  logic [2:0] x_suffix_length;
  logic [2:0] y_suffix_length;
  logic [2:0] suffix_total;

  assign same_block = (decoded_i.blk_id == state_i.blk_id);
  assign x_suffix_length = last_suffix_length(decoded_i.x_prefix);
  assign y_suffix_length = last_suffix_length(decoded_i.y_prefix);
  assign suffix_total = x_suffix_length + y_suffix_length;

  always_comb begin
    candidate_o = {Candidates{state_i}};
    reset_o = '0;
    start_o = '0;
    table_o = '0;

    case (state_i.phase)
      PhLastX: begin
        candidate_o[PickFirst].phase  = PhLastY;
        candidate_o[PickFirst].issued = '0;
      end
      PhLastY: begin
        candidate_o[PickFirst].phase  = PhSuffix;
        candidate_o[PickFirst].issued = '0;
      end
      PhSuffix: begin
        if (same_block && decoded_i.prefix_done && suffix_total == 3'd0) begin
          candidate_o[PickBase].phase = PhLastWait;
        end
      end
      PhLastWait: begin
        if (same_block && decoded_i.last_ready) begin
          candidate_o[PickBase].sub_block = decoded_i.last_sb;
          table_o[PickBase] = 2'd3;
          candidate_o[PickBase].has_last = 1'b1;
          candidate_o[PickBase].issued = '0;
          reset_o[PickBase].sig_count_load = 1'b1;
          reset_o[PickBase].sig_count_one = 1'b1;
          if (decoded_i.last_pos == 4'd0) begin
            candidate_o[PickBase].phase = PhGt1;
            candidate_o[PickBase].prev_gt1_one = gt1_one_seen_i;
            reset_o[PickBase].gt1_one_clear = 1'b1;
          end else begin
            candidate_o[PickBase].phase   = PhSig;
            candidate_o[PickBase].sig_pos = decoded_i.last_pos - 4'd1;
          end
        end
      end
      PhAltRes: begin
        // csbf of this sub-block came from the request before the alt group
        candidate_o[PickFirst].phase = PhSig;
        candidate_o[PickFirst].sig_pos = 4'd13;
        reset_o[PickFirst].sig_count_load = 1'b1;
        table_o[PickSecond] = 2'd1;
        if (state_i.sub_block != SbIdxW'(1)) begin
          candidate_o[PickSecond].sub_block = state_i.sub_block - 1'b1;
          candidate_o[PickSecond].phase = PhAlt;
        end else begin
          candidate_o[PickSecond].sub_block = '0;
          candidate_o[PickSecond].phase = PhSig;
          candidate_o[PickSecond].sig_pos = 4'd14;
          reset_o[PickSecond].sig_count_load = 1'b1;
        end
      end
      PhGt1: begin
        if (state_i.issued == '0) begin
          candidate_o[PickFirst] = next_sub_block(state_i);
          reset_o[PickFirst].sig_count_load = (candidate_o[PickFirst].phase == PhSig);
          table_o[PickFirst] = {1'b0, state_i.sub_block != '0};
        end else begin
          candidate_o[PickFirst].phase = PhGt2;
        end
      end
      PhGt2: begin
        candidate_o[PickFirst].phase  = PhSign;
        candidate_o[PickFirst].issued = '0;
      end
      PhRem: begin
        if (same_block && decoded_i.sub_block == state_i.sub_block && decoded_i.gt_done &&
            decoded_i.plan.count == '0) begin
          candidate_o[PickBase] = next_sub_block(state_i);
          reset_o[PickBase].sig_count_load = (candidate_o[PickBase].phase == PhSig);
          table_o[PickBase] = {1'b0, state_i.sub_block != '0};
        end
      end
      PhRemWait: begin
        candidate_o[PickFirst] = next_sub_block(state_i);
        reset_o[PickFirst].sig_count_load = (candidate_o[PickFirst].phase == PhSig);
        table_o[PickFirst] = {1'b0, state_i.sub_block != '0};

        // a continuation behind a group of four ones runs, otherwise the ones state is exact
        if (state_i.continued) begin
          candidate_o[PickSecond].continued = 1'b0;
        end else begin
          candidate_o[PickSecond].phase = PhRemExact;
          candidate_o[PickSecond].use_ones_state = 1'b1;
        end
        candidate_o[PickThird].phase = PhRemExact;
        candidate_o[PickThird].use_ones_state = 1'b0;
        candidate_o[PickThird].doomed = state_i.continued;
        candidate_o[PickThird].continued = 1'b0;
      end
      default: ;
    endcase

    // a queued block starts as soon as the previous one has issued its last request
    for (int c = 0; c < Candidates; c++) begin
      if (candidate_o[c].phase == PhIdle && pending_valid_i) begin
        candidate_o[c].phase = PhLastX;
        candidate_o[c].blk = pending_i;
        candidate_o[c].blk_id = !state_i.blk_id;
        candidate_o[c].issued = '0;
        candidate_o[c].prev_gt1_one = 1'b0;
        reset_o[c].prefix_end_clear = 1'b1;
        reset_o[c].gt1_one_clear = 1'b1;
        start_o[c] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < Candidates - 1; c++) begin : g_check
    `SLP_ASSERT(candidate_sub_block,
                candidate_o[c].blk_id == state_i.blk_id |->
                candidate_o[c].sub_block == state_i.sub_block - SbIdxW'(table_o[c]) ||
                table_o[c] == 2'd3 && candidate_o[c].sub_block == decoded_i.last_sb)
  end

endmodule
