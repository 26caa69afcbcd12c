module slp_rdo_cost
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                tbl_start_i,
    input  slp_rdo_tbl_beat_t                   tbl_beat_i,
    input  logic                                tbl_beat_valid_i,
    input  logic                                tbl_end_i,
    input  logic                                tbl_ok_i,
    output logic                                tables_valid_o,
    output logic                                tbl_busy_o,
    input  slp_rdo_group_t                      group_i,
    input  logic                                group_valid_i,
    output logic                                group_ready_o,
    output slp_rdo_rd_t       [1:0]             rd_o,
    input  logic              [1:0][StateW-1:0] rd_state_i,
    output slp_rdo_wr_t       [1:0]             wr_o,
    output slp_rdo_rate_t                       rate_o,
    output logic                                rate_valid_o,
    input  logic                                rate_ready_i,
    output slp_rdo_bins_t                       bins_o,
    output logic                                idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned RateDepth = 4;
  localparam int unsigned CreditW = $clog2(RateDepth + 1);
  localparam int unsigned GroupCostW = CostEntryW + 1;
  localparam int unsigned BypassShift = $clog2(BypassCost);

  slp_rdo_cost_row_t [NumPState-1:0] rows;
  logic [1:0][CostEntryW-1:0] term_cost;

  slp_rdo_cost_rows u_rows (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tbl_start_i     (tbl_start_i),
      .tbl_beat_i      (tbl_beat_i),
      .tbl_beat_valid_i(tbl_beat_valid_i),
      .tbl_end_i       (tbl_end_i),
      .tbl_ok_i        (tbl_ok_i),
      .tables_valid_o  (tables_valid_o),
      .tbl_busy_o      (tbl_busy_o),
      .rows_o          (rows),
      .term_cost_o     (term_cost)
  );

  // row stage: group with its store states, forwarded, and their rows looked up
  logic row_valid_q;
  slp_rdo_group_t row_group_q;
  logic [1:0] row_writes_q;
  logic row_same_q;
  logic [1:0][1:0] row_hit_cost_q;
  logic [1:0][1:0] row_hit_sum_q;

  // cost stage: bin costs and state updates, writes to the store
  logic cost_valid_q;
  slp_rdo_group_t cost_group_q;
  logic [1:0] cost_writes_q;
  logic cost_same_q;
  logic [1:0][StateW-1:0] cost_state_q;
  slp_rdo_cost_row_t cost_row_q;
  slp_rdo_cost_entry_t cost_second_q;

  // sum stage: rate accumulation; its writes are in the store but not yet in reads
  logic sum_valid_q;
  logic sum_last_q;
  logic [GroupCostW-1:0] sum_cost_q;
  logic [1:0][StateW-1:0] sum_state_q;
  slp_rdo_bins_t sum_bins_q;

  // accept
  logic awake_q;
  logic [CreditW-1:0] credit_q;
  logic open_q;
  logic take;
  logic group_regular;
  logic group_two;
  logic group_same;
  logic [1:0] group_writes;
  logic rate_push;
  logic rate_pop;
  logic rate_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // Every group is taken only with room for a rate in the queue, so the pipeline never stalls
  // and forwarding depends on the stage distance alone.
  assign group_ready_o = awake_q && (credit_q < CreditW'(RateDepth));
  assign take = group_valid_i && group_ready_o;
  assign group_regular = group_i.has_bins && (group_i.bin.kind == BinRegular);
  assign group_two = (group_i.bin.count == 5'd2);
  assign group_same = group_two && (group_i.bin.ctx[0] == group_i.bin.ctx[1]);
  assign group_writes[0] = group_regular;
  assign group_writes[1] = group_regular && group_two && !group_same;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      open_q   <= 1'b0;
    end else begin
      credit_q <= credit_q + CreditW'(take && group_i.last) - CreditW'(rate_pop);
      if (take) begin
        open_q <= !group_i.last;
      end
    end
  end

  // store reads of the taken group
  for (genvar k = 0; k < 2; k++) begin : g_read
    assign rd_o[k] = '{
            valid: take && group_writes[k],
            overlay: group_i.overlay,
            addr: group_i.bin.ctx[k]
        };
  end

  // forwarding hits, found at the take: the group now in the row stage writes in the next
  // cycle, and the one in the cost stage will sit in the sum stage. Both count only within
  // the candidate, so a last group or another overlay stops them.
  logic same_as_row;
  logic same_as_cost;
  logic [1:0][1:0] hit_cost;
  logic [1:0][1:0] hit_sum;

  assign same_as_row = row_valid_q && !row_group_q.last && (row_group_q.overlay == group_i.overlay);
  assign same_as_cost = cost_valid_q && !cost_group_q.last && !(row_valid_q && row_group_q.last) &&
      (cost_group_q.overlay == group_i.overlay);

  for (genvar k = 0; k < 2; k++) begin : g_hit
    for (genvar j = 0; j < 2; j++) begin : g_slot
      assign hit_cost[k][j] = same_as_row && row_writes_q[j] &&
          (group_i.bin.ctx[k] == row_group_q.bin.ctx[j]);
      assign hit_sum[k][j] = same_as_cost && cost_writes_q[j] &&
          (group_i.bin.ctx[k] == cost_group_q.bin.ctx[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q  <= 1'b0;
      cost_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else begin
      row_valid_q  <= take;
      cost_valid_q <= row_valid_q;
      sum_valid_q  <= cost_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      row_group_q <= group_i;
      row_writes_q <= group_writes;
      row_same_q <= group_same;
      row_hit_cost_q <= hit_cost;
      row_hit_sum_q <= hit_sum;
    end
  end

  // row stage
  logic [1:0][StateW-1:0] row_state;
  slp_rdo_wr_t [1:0] cost_wr;

  for (genvar k = 0; k < 2; k++) begin : g_forward
    always_comb begin
      if (row_hit_cost_q[k][0]) begin
        row_state[k] = cost_wr[0].state;
      end else if (row_hit_cost_q[k][1]) begin
        row_state[k] = cost_wr[1].state;
      end else if (row_hit_sum_q[k][0]) begin
        row_state[k] = sum_state_q[0];
      end else if (row_hit_sum_q[k][1]) begin
        row_state[k] = sum_state_q[1];
      end else begin
        row_state[k] = rd_state_i[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      cost_group_q <= row_group_q;
      cost_writes_q <= row_writes_q;
      cost_same_q <= row_same_q;
      cost_state_q <= row_state;
      cost_row_q <= rows[row_state[0][PStateW-1:0]];
      cost_second_q <= rows[row_state[1][PStateW-1:0]].own;
    end
  end

  // cost stage: the first bin, then the second through the successor entry on one context
  logic first_mps;
  logic first_lps;
  logic [StateW-1:0] first_state;
  slp_rdo_cost_entry_t second_entry;
  logic [StateW-1:0] second_from;
  logic second_lps;
  logic [StateW-1:0] second_state;

  assign first_mps = cost_state_q[0][StateW-1];
  assign first_lps = cost_group_q.bin.value[0] != first_mps;
  assign first_state = {
    first_mps ^ (first_lps && (cost_state_q[0][PStateW-1:0] == '0)), cost_row_q.own.next[first_lps]
  };

  always_comb begin
    if (cost_same_q) begin
      second_entry = cost_row_q.succ[first_lps];
      second_from  = first_state;
    end else begin
      second_entry = cost_second_q;
      second_from  = cost_state_q[1];
    end
  end

  assign second_lps = cost_group_q.bin.value[1] != second_from[StateW-1];
  assign second_state = {
    second_from[StateW-1] ^ (second_lps && (second_from[PStateW-1:0] == '0)),
    second_entry.next[second_lps]
  };

  assign cost_wr[0] = '{
          valid: cost_valid_q && cost_writes_q[0],
          overlay: cost_group_q.overlay,
          addr: cost_group_q.bin.ctx[0],
          state: cost_same_q ? second_state : first_state
      };
  assign cost_wr[1] = '{
          valid: cost_valid_q && cost_writes_q[1],
          overlay: cost_group_q.overlay,
          addr: cost_group_q.bin.ctx[1],
          state: second_state
      };
  assign wr_o = cost_wr;

  // group cost
  logic cost_two;
  logic [GroupCostW-1:0] regular_cost;
  logic [GroupCostW-1:0] group_cost;
  slp_rdo_bins_t group_bins;

  assign cost_two = (cost_group_q.bin.count == 5'd2);
  assign regular_cost = GroupCostW'(cost_row_q.own.cost[first_lps]) +
      (cost_two ? GroupCostW'(second_entry.cost[second_lps]) : '0);

  always_comb begin
    group_cost = '0;
    group_bins = '0;
    if (cost_group_q.has_bins) begin
      case (cost_group_q.bin.kind)
        BinRegular: begin
          group_cost = regular_cost;
          group_bins.regular = cost_two ? 2'd2 : 2'd1;
        end
        BinBypass: begin
          group_cost = GroupCostW'(cost_group_q.bin.count) << BypassShift;
          group_bins.bypass = cost_group_q.bin.count;
        end
        BinTerminate: begin
          group_cost = GroupCostW'(term_cost[cost_group_q.bin.value[0]]);
          group_bins.terminate = 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cost_valid_q) begin
      sum_last_q <= cost_group_q.last;
      sum_cost_q <= group_cost;
      sum_state_q[0] <= cost_wr[0].state;
      sum_state_q[1] <= cost_wr[1].state;
      sum_bins_q <= group_bins;
    end
  end

  // sum stage
  logic [RateW-1:0] rate_q;
  logic saturated_q;
  logic [RateW:0] rate_sum;
  slp_rdo_rate_t rate_next;
  logic [CreditW-1:0] rate_count;

  assign rate_sum = {1'b0, rate_q} + (RateW + 1)'(sum_cost_q);
  assign rate_next = '{
          rate: rate_sum[RateW] ? '1 : rate_sum[RateW-1:0],
          saturated: saturated_q || rate_sum[RateW]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q <= '0;
      saturated_q <= 1'b0;
    end else if (sum_valid_q) begin
      if (sum_last_q) begin
        rate_q <= '0;
        saturated_q <= 1'b0;
      end else begin
        rate_q <= rate_next.rate;
        saturated_q <= rate_next.saturated;
      end
    end
  end

  // The last group's writes reached the store at the edge that moved it into this stage, so
  // its rate leaves after every state of the candidate is written.
  assign rate_push = sum_valid_q && sum_last_q;
  assign rate_pop  = rate_valid_o && rate_ready_i;

  slp_fifo #(
      .Width        ($bits(slp_rdo_rate_t)),
      .Depth        (RateDepth),
      .PushUnchecked(1'b1)
  ) u_rates (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(rate_push),
      .push_ready_o(rate_room),
      .push_data_i (rate_next),
      .pop_valid_o (rate_valid_o),
      .pop_ready_i (rate_ready_i),
      .pop_data_o  (rate_o),
      .count_o     (rate_count)
  );

  assign bins_o = sum_valid_q ? sum_bins_q : '0;
  assign idle_o = !row_valid_q && !cost_valid_q && !sum_valid_q && !open_q && (credit_q == '0);

  `SLP_ASSERT_HANDSHAKE(group, group_valid_i, group_ready_o, group_i)
  `SLP_ASSERT_HANDSHAKE(rate, rate_valid_o, rate_ready_i, rate_o)
  `SLP_ASSERT(group_needs_tables, take && group_i.has_bins |-> tables_valid_o)
  `SLP_ASSERT(regular_count_range,
              take && group_regular |-> (group_i.bin.count == 5'd1) || group_two)
  `SLP_ASSERT(
      bypass_count_range,
      take && group_i.has_bins && (group_i.bin.kind == BinBypass) |-> (group_i.bin.count != '0) && (group_i.bin.count <= 5'(MaxBypassItem)))
  `SLP_ASSERT(no_raw_group, take && group_i.has_bins |-> group_i.bin.kind != BinRaw)
  `SLP_ASSERT(overlay_range, take |-> group_i.overlay < OverlayW'(NumOverlays))
  `SLP_ASSERT(overlay_per_candidate,
              take && row_valid_q && !row_group_q.last |-> group_i.overlay == row_group_q.overlay)
  `SLP_ASSERT(one_write_per_context,
              wr_o[0].valid && wr_o[1].valid |-> wr_o[0].addr != wr_o[1].addr)
  `SLP_ASSERT(rate_credit_bound, credit_q <= CreditW'(RateDepth))
  `SLP_ASSERT(rate_room_kept, rate_push |-> rate_room)
  `SLP_ASSERT(rates_in_credit, rate_count <= credit_q)
  `SLP_ASSERT(tbl_start_when_idle, tbl_start_i |-> idle_o)
  `SLP_ASSERT_KNOWN(group_ready_known, group_ready_o)
  `SLP_ASSERT_KNOWN(rate_valid_known, rate_valid_o)
  `SLP_ASSERT_KNOWN(write_valid_known, {wr_o[1].valid, wr_o[0].valid})

  `SLP_COVER(cover_same_pair, cost_valid_q && cost_same_q)
  `SLP_COVER(cover_forward_cost, row_valid_q && (|row_hit_cost_q))
  `SLP_COVER(cover_forward_sum, row_valid_q && (|row_hit_sum_q))
  `SLP_COVER(
      cover_boundary_same_context,
      take && group_regular && row_valid_q && row_group_q.last && row_writes_q[0] && (group_i.bin.ctx[0] == row_group_q.bin.ctx[0]))
  `SLP_COVER(cover_rate_saturated, rate_push && rate_next.saturated)

endmodule
