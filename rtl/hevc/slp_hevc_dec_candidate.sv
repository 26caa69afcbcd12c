module slp_hevc_dec_candidate
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter int unsigned Candidates = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input slp_hevc_seq_t state_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the candidates read the last position and the level plan of the decoded state
    input slp_hevc_rs_t decoded_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input slp_resid_t pending_i,
    input logic pending_valid_i,
    input logic gt1_one_seen_i,
    output slp_hevc_seq_t [Candidates-1:0] candidate_o,
    output slp_hevc_kreset_t [Candidates-1:0] reset_o,
    output logic [Candidates-1:0] start_o,
    output logic [Candidates-2:0][1:0] table_o
);

  `include "slp_assert.svh"

  logic rs_blk_held;
  logic [2:0] sfx_total;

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

  assign rs_blk_held = (decoded_i.blk_id == state_i.blk_id);
  assign sfx_total   = suffix_len(decoded_i.x_prefix) + suffix_len(decoded_i.y_prefix);

  always_comb begin
    candidate_o = {Candidates{state_i}};
    reset_o = '0;
    start_o = '0;
    table_o = '0;

    case (state_i.ph)
      PhLastX: begin
        candidate_o[PickFirst].ph = PhLastY;
        candidate_o[PickFirst].k  = '0;
      end
      PhLastY: begin
        candidate_o[PickFirst].ph = PhSuffix;
        candidate_o[PickFirst].k  = '0;
      end
      PhSuffix: begin
        if (rs_blk_held && decoded_i.pfx_done && sfx_total == 3'd0) begin
          candidate_o[PickBase].ph = PhLastWait;
        end
      end
      PhLastWait: begin
        if (rs_blk_held && decoded_i.last_ready) begin
          candidate_o[PickBase].sb = decoded_i.last_sb;
          table_o[PickBase] = 2'd3;
          candidate_o[PickBase].last = 1'b1;
          candidate_o[PickBase].k = '0;
          reset_o[PickBase].sig_load = 1'b1;
          reset_o[PickBase].sig_one = 1'b1;
          if (decoded_i.last_pos == 4'd0) begin
            candidate_o[PickBase].ph = PhGt1;
            candidate_o[PickBase].g1_prev = gt1_one_seen_i;
            reset_o[PickBase].gt1_clear = 1'b1;
          end else begin
            candidate_o[PickBase].ph = PhSig;
            candidate_o[PickBase].n  = decoded_i.last_pos - 4'd1;
          end
        end
      end
      PhAltRes: begin
        // csbf of this sub-block came from the request before the alt group
        candidate_o[PickFirst].ph = PhSig;
        candidate_o[PickFirst].n = 4'd13;
        reset_o[PickFirst].sig_load = 1'b1;
        table_o[PickSecond] = 2'd1;
        if (state_i.sb != SbIdxW'(1)) begin
          candidate_o[PickSecond].sb = state_i.sb - 1'b1;
          candidate_o[PickSecond].ph = PhAlt;
        end else begin
          candidate_o[PickSecond].sb = '0;
          candidate_o[PickSecond].ph = PhSig;
          candidate_o[PickSecond].n = 4'd14;
          reset_o[PickSecond].sig_load = 1'b1;
        end
      end
      PhGt1: begin
        if (state_i.k == '0) begin
          candidate_o[PickFirst] = next_sub_block(state_i);
          reset_o[PickFirst].sig_load = (candidate_o[PickFirst].ph == PhSig);
          table_o[PickFirst] = {1'b0, state_i.sb != '0};
        end else begin
          candidate_o[PickFirst].ph = PhGt2;
        end
      end
      PhGt2: begin
        candidate_o[PickFirst].ph = PhSign;
        candidate_o[PickFirst].k  = '0;
      end
      PhRem: begin
        if (rs_blk_held && decoded_i.sb == state_i.sb && decoded_i.gt_done &&
            decoded_i.plan.count == '0) begin
          candidate_o[PickBase] = next_sub_block(state_i);
          reset_o[PickBase].sig_load = (candidate_o[PickBase].ph == PhSig);
          table_o[PickBase] = {1'b0, state_i.sb != '0};
        end
      end
      PhRemWait: begin
        candidate_o[PickFirst] = next_sub_block(state_i);
        reset_o[PickFirst].sig_load = (candidate_o[PickFirst].ph == PhSig);
        table_o[PickFirst] = {1'b0, state_i.sb != '0};

        // a continuation behind a group of four ones runs, otherwise s1 is exact
        if (state_i.cont) begin
          candidate_o[PickSecond].cont = 1'b0;
        end else begin
          candidate_o[PickSecond].ph = PhRemExact;
          candidate_o[PickSecond].use_s1 = 1'b1;
        end
        candidate_o[PickThird].ph = PhRemExact;
        candidate_o[PickThird].use_s1 = 1'b0;
        candidate_o[PickThird].doomed = state_i.cont;
        candidate_o[PickThird].cont = 1'b0;
      end
      default: ;
    endcase

    // a queued block starts as soon as the previous one has issued its last request
    for (int c = 0; c < Candidates; c++) begin
      if (candidate_o[c].ph == PhIdle && pending_valid_i) begin
        candidate_o[c].ph = PhLastX;
        candidate_o[c].blk = pending_i;
        candidate_o[c].blk_id = !state_i.blk_id;
        candidate_o[c].k = '0;
        candidate_o[c].g1_prev = 1'b0;
        reset_o[c].term_clear = 1'b1;
        reset_o[c].gt1_clear = 1'b1;
        start_o[c] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < Candidates - 1; c++) begin : g_check
    `SLP_ASSERT(candidate_sub_block,
                candidate_o[c].blk_id == state_i.blk_id |->
                candidate_o[c].sb == state_i.sb - SbIdxW'(table_o[c]) ||
                table_o[c] == 2'd3 && candidate_o[c].sb == decoded_i.last_sb)
  end

endmodule
