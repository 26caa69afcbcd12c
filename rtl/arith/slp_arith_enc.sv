module slp_arith_enc
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic abort_i,
    input logic tbl_load_i,
    input slp_rd_beat_t tbl_beat_i,
    input logic tbl_valid_i,
    output logic tbl_ready_o,
    output logic tables_valid_o,
    output logic tbl_busy_o,
    input slp_enc_bin_t req_i,
    input logic req_valid_i,
    output logic req_ready_o,
    output slp_ctx_rd_t [3:0] ctx_rd_o,
    input logic [3:0][StateW-1:0] ctx_state_i,
    output slp_ctx_wr_t [1:0] ctx_wr_o,
    output slp_pack_t pack_o,
    output logic pack_valid_o,
    input logic pack_ready_i,
    output logic stall_run_o,
    output logic stall_window_o,
    output slp_err_ev_t err_o,
    output logic [31:0] regular_bins_o,
    output logic [31:0] bypass_bins_o,
    output logic [15:0] term_bins_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned LowW = RangeW + 1;
  localparam int unsigned SymN = 8;
  localparam int unsigned QueueDepth = 2;
  localparam logic [RangeW-1:0] InitRange = 9'd510;

  slp_ext_row_t [NumPState-1:0] rows;

  slp_arith_rows u_rows (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tbl_load_i    (tbl_load_i),
      .tbl_beat_i    (tbl_beat_i),
      .tbl_valid_i   (tbl_valid_i),
      .tbl_ready_o   (tbl_ready_o),
      .tables_valid_o(tables_valid_o),
      .tbl_busy_o    (tbl_busy_o),
      .rows_o        (rows)
  );

  // request queue; abort stays high through the next job start, so that cycle takes nothing
  logic flush;
  logic queue_ready;
  logic [1:0] queue_count;
  logic head_valid;
  logic head_take;
  slp_enc_bin_t head_req;

  // The queue looks empty in reset, so readiness waits for the first cycle after it.
  logic awake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign flush = job_start_i || abort_i;
  assign req_ready_o = awake_q && !job_start_i && (abort_i || queue_ready);

  slp_fifo #(
      .Width($bits(slp_enc_bin_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (flush),
      .push_valid_i(req_valid_i && !flush),
      .push_ready_o(queue_ready),
      .push_data_i (req_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_take),
      .pop_data_o  (head_req),
      .count_o     (queue_count)
  );

  // group in the code stage
  logic group_valid_q;
  slp_enc_bin_t group_q;
  logic [1:0][StateW-1:0] group_state_q;
  slp_ext_row_t group_a_row_q;
  slp_lps_quad_t group_b_lps_ranges_q;
  logic [1:0][PStateW-1:0] group_b_next_q;

  logic group_regular;
  logic group_two;
  logic group_same;
  logic out_ready;
  logic fire;

  assign group_regular = group_valid_q && (group_q.kind == BinRegular);
  assign group_two = (group_q.count == 5'd2);
  assign group_same = group_two && (group_q.ctx[0] == group_q.ctx[1]);
  assign fire = group_valid_q && out_ready;
  assign head_take = head_valid && (!group_valid_q || fire);

  // state updates of the held group; the bins are known, so this is early
  logic a_mps;
  logic [PStateW-1:0] a_pstate;
  logic a_is_lps;
  logic [StateW-1:0] a_new_state;
  logic [1:0][PStateW-1:0] a_new_next;
  logic b_mps;
  logic [PStateW-1:0] b_pstate;
  logic [1:0][PStateW-1:0] b_next;
  slp_lps_quad_t b_lps_ranges;
  logic b_is_lps;
  logic [StateW-1:0] b_new_state;
  logic [StateW-1:0] first_new_state;

  assign a_mps = group_state_q[0][StateW-1];
  assign a_pstate = group_state_q[0][PStateW-1:0];
  assign a_is_lps = group_q.value[0] != a_mps;
  assign a_new_state = a_is_lps ? {a_mps ^ (a_pstate == '0), group_a_row_q.next_lps} :
      {a_mps, group_a_row_q.next_mps};
  assign a_new_next = {
    rows[a_new_state[PStateW-1:0]].next_lps, rows[a_new_state[PStateW-1:0]].next_mps
  };

  // a same-context pair takes the second bin's LPS ranges from the first bin's row
  always_comb begin
    if (group_same) begin
      b_mps = a_new_state[StateW-1];
      b_pstate = a_new_state[PStateW-1:0];
      b_next = a_new_next;
      b_lps_ranges = a_is_lps ? group_a_row_q.lps_lps : group_a_row_q.lps_mps;
    end else begin
      b_mps = group_state_q[1][StateW-1];
      b_pstate = group_state_q[1][PStateW-1:0];
      b_next = group_b_next_q;
      b_lps_ranges = group_b_lps_ranges_q;
    end
  end

  assign b_is_lps = group_q.value[1] != b_mps;
  assign b_new_state = b_is_lps ? {b_mps ^ (b_pstate == '0), b_next[1]} : {b_mps, b_next[0]};
  assign first_new_state = group_same ? b_new_state : a_new_state;

  assign ctx_wr_o[0] = '{
          valid: fire && group_regular,
          addr: group_q.ctx[0],
          state: first_new_state
      };
  assign ctx_wr_o[1] = '{
          valid: fire && group_regular && group_two && !group_same,
          addr: group_q.ctx[1],
          state: b_new_state
      };

  // context stage: store states with the held group's writes forwarded, then rows
  // (the encoder reads two states, so read ports 2 and 3 stay idle)
  logic unused_states;

  assign unused_states = ^ctx_state_i[3:2];
  logic [1:0][StateW-1:0] fwd_state;
  slp_ext_row_t [1:0] fwd_row;

  for (genvar k = 0; k < 2; k++) begin : g_slot
    logic hit_first;
    logic hit_second;

    assign ctx_rd_o[k] = '{
            valid: head_valid && (head_req.kind == BinRegular),
            addr: head_req.ctx[k]
        };
    assign ctx_rd_o[k+2] = '{valid: 1'b0, addr: '0};
    assign hit_first = group_regular && (head_req.ctx[k] == group_q.ctx[0]);
    assign hit_second = group_regular && group_two && !group_same &&
        (head_req.ctx[k] == group_q.ctx[1]);
    assign fwd_state[k] = hit_first ? first_new_state : hit_second ? b_new_state : ctx_state_i[k];
    assign fwd_row[k] = rows[fwd_state[k][PStateW-1:0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else if (flush) begin
      group_valid_q <= 1'b0;
    end else if (head_take) begin
      group_valid_q <= 1'b1;
    end else if (fire) begin
      group_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_take) begin
      group_q <= head_req;
      group_state_q <= fwd_state;
      group_a_row_q <= fwd_row[0];
      group_b_lps_ranges_q <= fwd_row[1].lps;
      group_b_next_q <= {fwd_row[1].next_lps, fwd_row[1].next_mps};
    end
  end

  // code stage
  logic [RangeW-1:0] range_q;
  logic [LowW-1:0] low_q;
  logic [RangeW-1:0] code_range;
  logic [LowW-1:0] code_low;
  logic [SymN-1:0][1:0] a_symbols;
  logic [3:0] a_symbol_len;
  logic [SymN-1:0][1:0] b_symbols;
  logic [3:0] b_symbol_len;
  logic [1:0] flush_tail;

  slp_arith_code_enc u_code (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .check_i(fire),
      .kind_i(group_q.kind),
      .count_i(group_q.count),
      .value_i(group_q.value[3:0]),
      .range_i(range_q),
      .low_i(low_q),
      .a_lps_ranges_i(group_a_row_q.lps),
      .a_mps_i(a_mps),
      .b_lps_ranges_i(b_lps_ranges),
      .b_mps_i(b_mps),
      .range_o(code_range),
      .low_o(code_low),
      .a_symbols_o(a_symbols),
      .a_symbol_len_o(a_symbol_len),
      .b_symbols_o(b_symbols),
      .b_symbol_len_o(b_symbol_len),
      .flush_tail_o(flush_tail)
  );

  // bits that go out as written: the flush tail, or raw bits first bit first
  logic [15:0] literal;
  logic [4:0] literal_len;
  logic term_one;

  assign term_one = (group_q.kind == BinTerminate) && group_q.value[0];

  always_comb begin
    literal = '0;
    literal_len = '0;
    if (term_one) begin
      literal = {flush_tail, 14'b0};
      literal_len = 5'd2;
    end else if (group_q.kind == BinRaw) begin
      literal = group_q.value << (5'd16 - group_q.count);
      literal_len = group_q.count;
    end
  end

  logic out_idle;

  slp_arith_out_enc u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (job_start_i),
      .abort_i       (abort_i),
      .in_valid_i    (group_valid_q),
      .in_ready_o    (out_ready),
      .a_symbols_i   (a_symbols),
      .a_symbol_len_i(a_symbol_len),
      .b_symbols_i   (b_symbols),
      .b_symbol_len_i(b_symbol_len),
      .literal_i     (literal),
      .literal_len_i (literal_len),
      .align_first_i ((group_q.kind == BinRaw) && group_q.raw_align),
      .last_i        (term_one && (group_q.term != TermPcm)),
      .reinit_i      ((group_q.kind == BinRaw) && group_q.raw_reinit),
      .pack_o        (pack_o),
      .pack_valid_o  (pack_valid_o),
      .pack_ready_i  (pack_ready_i),
      .stall_run_o   (stall_run_o),
      .idle_o        (out_idle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= InitRange;
      low_q   <= '0;
    end else if (job_start_i) begin
      range_q <= InitRange;
      low_q   <= '0;
    end else if (fire) begin
      if ((group_q.kind == BinRaw) && group_q.raw_reinit) begin
        range_q <= InitRange;
        low_q   <= '0;
      end else begin
        range_q <= code_range;
        low_q   <= code_low;
      end
    end
  end

  // bin counters
  logic [31:0] regular_count_q;
  logic [31:0] bypass_count_q;
  logic [15:0] term_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regular_count_q <= '0;
      bypass_count_q  <= '0;
      term_count_q    <= '0;
    end else if (job_start_i) begin
      regular_count_q <= '0;
      bypass_count_q  <= '0;
      term_count_q    <= '0;
    end else if (fire) begin
      case (group_q.kind)
        BinRegular: regular_count_q <= regular_count_q + 32'(group_q.count);
        BinBypass: bypass_count_q <= bypass_count_q + 32'(group_q.count);
        BinTerminate: term_count_q <= term_count_q + 16'(term_count_q != '1);
        default: ;
      endcase
    end
  end

  assign regular_bins_o = regular_count_q;
  assign bypass_bins_o = bypass_count_q;
  assign term_bins_o = term_count_q;
  assign err_o = '{valid: 1'b0, code: ErrNone};
  assign idle_o = !head_valid && !group_valid_q && out_idle;

  // the queue fills only while the code stage waits for the packer, so a full queue counts too
  assign stall_window_o = awake_q && !flush && (!queue_ready || (group_valid_q && !out_ready));

  `SLP_ASSERT(bin_req_hold, req_valid_i && !req_ready_o && !abort_i |=> req_valid_i || abort_i)
  `SLP_ASSERT(bin_req_stable, req_valid_i && !req_ready_o && !abort_i |=> $stable(req_i) || abort_i)
  `SLP_ASSERT(start_when_idle, job_start_i |-> idle_o)
  `SLP_ASSERT(load_when_idle, tbl_load_i |-> idle_o)
  `SLP_ASSERT(raw_count_bound, fire && (group_q.kind == BinRaw) |-> group_q.count <= 5'd16)
  `SLP_ASSERT(one_write_per_context,
              ctx_wr_o[0].valid && ctx_wr_o[1].valid |-> ctx_wr_o[0].addr != ctx_wr_o[1].addr)
  `SLP_ASSERT(queue_bound, queue_count <= 2'(QueueDepth))
  `SLP_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `SLP_ASSERT_KNOWN(pack_valid_known, pack_valid_o)

  // events a test should show
  `SLP_COVER(cover_same_pair, fire && group_regular && group_same)
  `SLP_COVER(
      cover_forward_one_ctx,
      head_take && (head_req.kind == BinRegular) && group_regular && (head_req.ctx[0] == group_q.ctx[0]))

endmodule
