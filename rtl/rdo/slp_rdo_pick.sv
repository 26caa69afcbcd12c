module slp_rdo_pick
  import slp_rdo_pkg::*;
#(
    parameter int unsigned MarkDepth = 8,
    parameter int unsigned OutDepth  = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input slp_rdo_mark_t mark_i,
    input logic mark_valid_i,
    output logic mark_ready_o,
    input slp_rdo_rate_t rate_i,
    input logic rate_valid_i,
    output logic rate_ready_o,
    output slp_rdo_store_cmd_t store_cmd_o,
    output logic store_cmd_valid_o,
    output logic dec_done_o,
    input slp_rdo_rsp_t mem_rsp_i,
    input logic mem_rsp_valid_i,
    output logic mem_rsp_ready_o,
    input logic mem_rsp_pending_i,
    output slp_rdo_rsp_t rsp_o,
    output logic rsp_valid_o,
    input logic rsp_ready_i,
    output slp_rdo_err_ev_t err_o,
    output logic cand_sent_o,
    output logic dec_sent_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned MarkW = $bits(slp_rdo_mark_t);
  localparam int unsigned RspW = $bits(slp_rdo_rsp_t);
  localparam int unsigned MarkCountW = $clog2(MarkDepth + 1);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // lambda times R from four partial products over the halves of lambda and R
  localparam int unsigned HalfW = RateW / 2;
  localparam int unsigned LambdaHalfW = LambdaW / 2;
  localparam int unsigned QuarterW = LambdaHalfW + HalfW;
  localparam int unsigned PartW = LambdaW + HalfW;
  localparam int unsigned ScaleShift = LambdaFracW + CostFracW;
  localparam int unsigned ScaledW = LambdaW + RateW - ScaleShift;
  localparam int unsigned CostSumW = ScaledW + 1;

  typedef struct packed {
    slp_rdo_mark_e kind;
    logic [DecTagW-1:0] tag;
    logic commit;
    logic [CandIdxW-1:0] index;
    logic [OverlayW-1:0] overlay;
    slp_rdo_err_e status;
  } item_t;

  typedef struct packed {
    item_t item;
    logic [LambdaW-1:0] lambda;
    logic [DistW-1:0] distortion;
    logic [RateW-1:0] rate;
    logic rate_sat;
  } take_t;

  typedef struct packed {
    item_t item;
    logic [DistW-1:0] distortion;
    logic [RateW-1:0] rate;
    logic rate_sat;
    logic [1:0][1:0][QuarterW-1:0] quarter;
  } partial_t;

  typedef struct packed {
    item_t item;
    logic [DistW-1:0] distortion;
    logic [RateW-1:0] rate;
    logic rate_sat;
    logic [PartW-1:0] part_lo;
    logic [PartW-1:0] part_hi;
  } product_t;

  typedef struct packed {
    item_t item;
    logic [DistW-1:0] distortion;
    logic [RateW-1:0] rate;
    logic rate_sat;
    logic [ScaledW-1:0] scaled;
  } scaled_t;

  typedef struct packed {
    item_t item;
    logic [RateW-1:0] rate;
    logic [CostW-1:0] cost;
    logic saturated;
  } cost_t;

  // mark queue
  logic [MarkW-1:0] mark_data;
  slp_rdo_mark_t head;
  logic head_valid;
  logic head_take;
  logic [MarkCountW-1:0] mark_count;

  // admission
  logic [LambdaW-1:0] lambda_q;
  logic [OutCountW-1:0] owed_q;
  logic head_has_result;
  logic admit;
  logic own_pop;

  // stages
  logic take_valid_q;
  logic partial_valid_q;
  logic product_valid_q;
  logic scaled_valid_q;
  logic cost_valid_q;
  take_t take_q;
  partial_t partial_q;
  product_t product_q;
  scaled_t scaled_q;
  cost_t cost_q;
  logic [PartW-1:0] part_sum;
  logic [CostSumW-1:0] cost_sum;

  // best so far
  logic [DecTagW-1:0] tag_q;
  logic commit_q;
  logic best_valid_q;
  logic [CandIdxW-1:0] best_index_q;
  logic [OverlayW-1:0] best_overlay_q;
  logic [RateW-1:0] best_rate_q;
  logic [CostW-1:0] best_cost_q;
  logic best_sat_q;

  // resolution
  logic cand_ok;
  logic cand_wins;
  logic dec_ok;
  logic dec_commits;
  logic push;
  slp_rdo_rsp_t result;
  slp_rdo_store_cmd_t store_cmd_d;
  logic store_cmd_valid_d;
  slp_rdo_store_cmd_t store_cmd_q;
  logic store_cmd_valid_q;
  logic dec_end_q;
  logic dec_done_q;

  // output queue
  logic [RspW-1:0] out_data;
  slp_rdo_rsp_t own_rsp;
  logic own_valid;
  logic out_ready;
  logic [OutCountW-1:0] out_count;
  logic own_send;

  function automatic logic [NumOverlays-1:0] overlay_bit(input logic [OverlayW-1:0] overlay);
    return NumOverlays'(1) << overlay;
  endfunction

  slp_fifo #(
      .Width(MarkW),
      .Depth(MarkDepth),
      .PopUnchecked(1'b1)
  ) u_marks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(mark_valid_i),
      .push_ready_o(mark_ready_o),
      .push_data_i (mark_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_take),
      .pop_data_o  (mark_data),
      .count_o     (mark_count)
  );

  assign head = slp_rdo_mark_t'(mark_data);

  // a mark enters only with room reserved for its result, so the stages never stall
  assign head_has_result = (head.kind != MarkDecBegin);
  assign admit = head_valid && (!head_has_result || (owed_q < OutCountW'(OutDepth)));
  assign rate_ready_o = admit && (head.kind == MarkCandEnd);
  assign head_take = admit && ((head.kind != MarkCandEnd) || rate_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lambda_q <= '0;
      owed_q   <= '0;
    end else begin
      if (head_take && (head.kind == MarkDecBegin)) begin
        lambda_q <= head.lambda;
      end
      owed_q <= owed_q + OutCountW'(head_take && head_has_result) - OutCountW'(own_pop);
    end
  end

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q    <= 1'b0;
      partial_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      scaled_valid_q  <= 1'b0;
      cost_valid_q    <= 1'b0;
    end else begin
      take_valid_q    <= head_take;
      partial_valid_q <= take_valid_q;
      product_valid_q <= partial_valid_q;
      scaled_valid_q  <= product_valid_q;
      cost_valid_q    <= scaled_valid_q;
    end
  end

  // take the mark and its rate
  always_ff @(posedge clk_i) begin
    if (head_take) begin
      take_q.item.kind <= head.kind;
      take_q.item.tag <= head.tag;
      take_q.item.commit <= head.commit;
      take_q.item.index <= head.index;
      take_q.item.overlay <= head.overlay;
      take_q.item.status <= head.status;
      take_q.lambda <= lambda_q;
      take_q.distortion <= head.distortion;
      take_q.rate <= rate_i.rate;
      take_q.rate_sat <= rate_i.saturated;
    end
  end

  // partial products, indexed by the halves of R and of lambda
  always_ff @(posedge clk_i) begin
    partial_q.item <= take_q.item;
    partial_q.distortion <= take_q.distortion;
    partial_q.rate <= take_q.rate;
    partial_q.rate_sat <= take_q.rate_sat;
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < 2; l++) begin
        partial_q.quarter[r][l] <= take_q.lambda[l*LambdaHalfW+:LambdaHalfW] *
            take_q.rate[r*HalfW+:HalfW];
      end
    end
  end

  // lambda times each half of R
  always_ff @(posedge clk_i) begin
    product_q.item <= partial_q.item;
    product_q.distortion <= partial_q.distortion;
    product_q.rate <= partial_q.rate;
    product_q.rate_sat <= partial_q.rate_sat;
    product_q.part_lo <= PartW'(partial_q.quarter[0][0]) +
        (PartW'(partial_q.quarter[0][1]) << LambdaHalfW);
    product_q.part_hi <= PartW'(partial_q.quarter[1][0]) +
        (PartW'(partial_q.quarter[1][1]) << LambdaHalfW);
  end

  // The low half of part_lo lies below bit ScaleShift, so it never carries into the
  // scaled product and only its high part enters the sum.
  assign part_sum = product_q.part_hi + PartW'(product_q.part_lo[PartW-1:HalfW]);

  always_ff @(posedge clk_i) begin
    scaled_q.item <= product_q.item;
    scaled_q.distortion <= product_q.distortion;
    scaled_q.rate <= product_q.rate;
    scaled_q.rate_sat <= product_q.rate_sat;
    scaled_q.scaled <= ScaledW'(part_sum >> (ScaleShift - HalfW));
  end

  // distortion plus scaled rate, saturating
  assign cost_sum = CostSumW'(scaled_q.distortion) + CostSumW'(scaled_q.scaled);

  always_ff @(posedge clk_i) begin
    cost_q.item <= scaled_q.item;
    cost_q.rate <= scaled_q.rate;
    if (|cost_sum[CostSumW-1:CostW]) begin
      cost_q.cost <= '1;
      cost_q.saturated <= 1'b1;
    end else begin
      cost_q.cost <= cost_sum[CostW-1:0];
      cost_q.saturated <= scaled_q.rate_sat;
    end
  end

  // compare with the best so far
  assign cand_ok = (cost_q.item.status == RdoOk);
  assign cand_wins = cand_ok && (!best_valid_q || (cost_q.cost < best_cost_q));
  assign dec_ok = (cost_q.item.status == RdoOk);
  assign dec_commits = commit_q && dec_ok && best_valid_q;

  always_comb begin
    result = '0;
    result.tag = tag_q;
    store_cmd_d = '0;
    store_cmd_valid_d = 1'b0;
    push = 1'b0;

    if (cost_valid_q) begin
      unique case (cost_q.item.kind)
        MarkCandEnd: begin
          push = 1'b1;
          result.kind = RspCandidate;
          result.index = cost_q.item.index;
          result.status = cost_q.item.status;
          if (cand_ok) begin
            result.saturated = cost_q.saturated;
            result.rate = cost_q.rate;
            result.cost = cost_q.cost;
          end
          store_cmd_valid_d = 1'b1;
          if (!cand_wins) begin
            store_cmd_d.clear = overlay_bit(cost_q.item.overlay);
          end else if (best_valid_q) begin
            store_cmd_d.clear = overlay_bit(best_overlay_q);
          end else begin
            store_cmd_valid_d = 1'b0;
          end
        end
        MarkDecEnd: begin
          push = 1'b1;
          result.kind = RspDecision;
          result.status = cost_q.item.status;
          result.committed = dec_commits;
          if (best_valid_q) begin
            result.index = best_index_q;
            result.saturated = best_sat_q;
            result.rate = best_rate_q;
            result.cost = best_cost_q;
            store_cmd_valid_d = 1'b1;
            store_cmd_d.merge = dec_commits;
            store_cmd_d.merge_overlay = best_overlay_q;
            store_cmd_d.clear = overlay_bit(best_overlay_q);
          end else if (dec_ok) begin
            result.status = RdoErrNoValid;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      commit_q <= 1'b0;
      best_valid_q <= 1'b0;
      best_index_q <= '0;
      best_overlay_q <= '0;
      best_rate_q <= '0;
      best_cost_q <= '0;
      best_sat_q <= 1'b0;
    end else if (cost_valid_q) begin
      if (cost_q.item.kind == MarkDecBegin) begin
        tag_q <= cost_q.item.tag;
        commit_q <= cost_q.item.commit;
        best_valid_q <= 1'b0;
      end else if (cost_q.item.kind == MarkDecEnd) begin
        best_valid_q <= 1'b0;
      end else if (cand_wins) begin
        best_valid_q <= 1'b1;
        best_index_q <= cost_q.item.index;
        best_overlay_q <= cost_q.item.overlay;
        best_rate_q <= cost_q.rate;
        best_cost_q <= cost_q.cost;
        best_sat_q <= cost_q.saturated;
      end
    end
  end

  // store command one cycle after the comparison; done once the store has applied it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_cmd_q <= '0;
      store_cmd_valid_q <= 1'b0;
      dec_end_q <= 1'b0;
      dec_done_q <= 1'b0;
    end else begin
      store_cmd_q <= store_cmd_d;
      store_cmd_valid_q <= store_cmd_valid_d;
      dec_end_q <= cost_valid_q && (cost_q.item.kind == MarkDecEnd);
      dec_done_q <= dec_end_q;
    end
  end

  assign store_cmd_o = store_cmd_q;
  assign store_cmd_valid_o = store_cmd_valid_q;
  assign dec_done_o = dec_done_q;

  // own results
  slp_fifo #(
      .Width(RspW),
      .Depth(OutDepth),
      .PushUnchecked(1'b1)
  ) u_results (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push),
      .push_ready_o(out_ready),
      .push_data_i (result),
      .pop_valid_o (own_valid),
      .pop_ready_i (own_pop),
      .pop_data_o  (out_data),
      .count_o     (out_count)
  );

  assign own_rsp = slp_rdo_rsp_t'(out_data);

  // result stream: the memory unit's result goes first, own results wait while one is owed
  assign own_send = own_valid && !mem_rsp_pending_i && !mem_rsp_valid_i;
  assign own_pop = own_send && rsp_ready_i;
  assign rsp_valid_o = mem_rsp_valid_i || own_send;
  assign rsp_o = mem_rsp_valid_i ? mem_rsp_i : own_rsp;
  assign mem_rsp_ready_o = rsp_ready_i;

  // error events and counts of sent results
  always_comb begin
    err_o = '0;
    err_o.valid = own_pop && (own_rsp.status != RdoOk);
    err_o.code = own_rsp.status;
    err_o.tag = own_rsp.tag;
  end

  assign cand_sent_o = own_pop && (own_rsp.kind == RspCandidate);
  assign dec_sent_o = own_pop && (own_rsp.kind == RspDecision);

  assign idle_o = (mark_count == '0) && !take_valid_q && !partial_valid_q && !product_valid_q && !scaled_valid_q &&
      !cost_valid_q && (out_count == '0) && !store_cmd_valid_q && !dec_end_q && !best_valid_q;

  // handshakes
  `SLP_ASSERT_HANDSHAKE(mark_hs, mark_valid_i, mark_ready_o, mark_i)
  `SLP_ASSERT_HANDSHAKE(rate_hs, rate_valid_i, rate_ready_o, rate_i)
  `SLP_ASSERT_HANDSHAKE(mem_rsp_hs, mem_rsp_valid_i, mem_rsp_ready_o, mem_rsp_i)
  `SLP_ASSERT_HANDSHAKE(rsp_hs, rsp_valid_o, rsp_ready_i, rsp_o)
  `SLP_ASSERT(mem_rsp_owed, mem_rsp_valid_i |-> mem_rsp_pending_i)

  // results and reservations
  `SLP_ASSERT(push_has_room, push |-> out_ready)
  `SLP_ASSERT(owed_in_range, owed_q <= OutCountW'(OutDepth))
  `SLP_ASSERT(owed_covers_queue, out_count <= owed_q)
  `SLP_ASSERT(
      cand_overlay_range,
      cost_valid_q && (cost_q.item.kind == MarkCandEnd) |-> 32'(cost_q.item.overlay) < NumOverlays)

  // store commands
  `SLP_ASSERT(best_not_cleared,
              store_cmd_valid_q && best_valid_q |-> !store_cmd_q.clear[best_overlay_q])
  `SLP_ASSERT(
      merge_then_clear,
      store_cmd_valid_q && store_cmd_q.merge |-> store_cmd_q.clear[store_cmd_q.merge_overlay])
  `SLP_ASSERT(one_clear, store_cmd_valid_q |-> $onehot(store_cmd_q.clear))
  `SLP_ASSERT(
      winner_owns_overlay,
      cost_valid_q && (cost_q.item.kind == MarkCandEnd) && cand_wins && best_valid_q |-> cost_q.item.overlay != best_overlay_q)

  `SLP_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)
  `SLP_ASSERT_KNOWN(store_cmd_valid_known, store_cmd_valid_o)
  `SLP_ASSERT_KNOWN(mark_ready_known, mark_ready_o)
  `SLP_ASSERT_KNOWN(rate_ready_known, rate_ready_o)

  `SLP_COVER(
      cover_tie,
      cost_valid_q && (cost_q.item.kind == MarkCandEnd) && cand_ok && best_valid_q && (cost_q.cost == best_cost_q))
  `SLP_COVER(cover_cost_saturated,
             cost_valid_q && (cost_q.item.kind == MarkCandEnd) && cost_q.cost == '1)
  `SLP_COVER(cover_results_held, own_valid && mem_rsp_pending_i)
  `SLP_COVER(cover_queue_full, owed_q == OutCountW'(OutDepth) && head_valid)

`ifndef SYNTHESIS
  // marks in order: begin, candidates numbered from 0, end
  logic dec_open;
  int unsigned cand_next;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_open  <= 1'b0;
      cand_next <= 0;
    end else if (cost_valid_q) begin
      unique case (cost_q.item.kind)
        MarkDecBegin: begin
          if (dec_open || best_valid_q) begin
            $error("slp_rdo_pick: decision begin inside a decision");
          end
          dec_open  <= 1'b1;
          cand_next <= 0;
        end
        MarkCandEnd: begin
          if (!dec_open) begin
            $error("slp_rdo_pick: candidate outside a decision");
          end
          if (32'(cost_q.item.index) != cand_next) begin
            $error("slp_rdo_pick: candidate %0d out of order, expected %0d", cost_q.item.index,
                   cand_next);
          end
          cand_next <= cand_next + 1;
        end
        MarkDecEnd: begin
          if (!dec_open) begin
            $error("slp_rdo_pick: decision end outside a decision");
          end
          dec_open <= 1'b0;
        end
        default: begin
          $error("slp_rdo_pick: unknown mark");
        end
      endcase
    end
  end

  // every admitted mark that makes a result is owed until it leaves the block
  int unsigned in_stages;

  assign in_stages = 32'(take_valid_q && (take_q.item.kind != MarkDecBegin)) +
      32'(partial_valid_q && (partial_q.item.kind != MarkDecBegin)) +
      32'(product_valid_q && (product_q.item.kind != MarkDecBegin)) +
      32'(scaled_valid_q && (scaled_q.item.kind != MarkDecBegin)) +
      32'(cost_valid_q && (cost_q.item.kind != MarkDecBegin));

  `SLP_ASSERT(one_result_per_mark, 32'(owed_q) == in_stages + 32'(out_count))
`endif

endmodule
