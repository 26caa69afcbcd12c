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
  slp_enc_bin_t head;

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
      .pop_data_o  (head),
      .count_o     (queue_count)
  );

  // group in the code stage
  logic grp_valid_q;
  slp_enc_bin_t grp_q;
  logic [1:0][StateW-1:0] grp_state_q;
  slp_ext_row_t grp_row_a_q;
  slp_lps_quad_t grp_lps_b_q;
  logic [1:0][PStateW-1:0] grp_next_b_q;

  logic grp_regular;
  logic grp_two;
  logic grp_same;
  logic out_ready;
  logic fire;

  assign grp_regular = grp_valid_q && (grp_q.kind == BinRegular);
  assign grp_two = (grp_q.count == 5'd2);
  assign grp_same = grp_two && (grp_q.ctx[0] == grp_q.ctx[1]);
  assign fire = grp_valid_q && out_ready;
  assign head_take = head_valid && (!grp_valid_q || fire);

  // state updates of the held group; the bins are known, so this is early
  logic val_a;
  logic [PStateW-1:0] p_a;
  logic lps_a;
  logic [StateW-1:0] new_a;
  logic [1:0][PStateW-1:0] one_next;
  logic val_b;
  logic [PStateW-1:0] p_b;
  logic [1:0][PStateW-1:0] next_b;
  slp_lps_quad_t lps_b_range;
  logic lps_b;
  logic [StateW-1:0] new_b;
  logic [StateW-1:0] new_first;

  assign val_a = grp_state_q[0][StateW-1];
  assign p_a = grp_state_q[0][PStateW-1:0];
  assign lps_a = grp_q.value[0] != val_a;
  assign new_a = lps_a ? {val_a ^ (p_a == '0), grp_row_a_q.next_lps} : {val_a, grp_row_a_q.next_mps};
  assign one_next = {rows[new_a[PStateW-1:0]].next_lps, rows[new_a[PStateW-1:0]].next_mps};

  // a same-context pair takes the second bin's LPS ranges from the first bin's row
  always_comb begin
    if (grp_same) begin
      val_b = new_a[StateW-1];
      p_b = new_a[PStateW-1:0];
      next_b = one_next;
      lps_b_range = lps_a ? grp_row_a_q.lps_lps : grp_row_a_q.lps_mps;
    end else begin
      val_b = grp_state_q[1][StateW-1];
      p_b = grp_state_q[1][PStateW-1:0];
      next_b = grp_next_b_q;
      lps_b_range = grp_lps_b_q;
    end
  end

  assign lps_b = grp_q.value[1] != val_b;
  assign new_b = lps_b ? {val_b ^ (p_b == '0), next_b[1]} : {val_b, next_b[0]};
  assign new_first = grp_same ? new_b : new_a;

  assign ctx_wr_o[0] = '{valid: fire && grp_regular, addr: grp_q.ctx[0], state: new_first};
  assign ctx_wr_o[1] = '{
          valid: fire && grp_regular && grp_two && !grp_same,
          addr: grp_q.ctx[1],
          state: new_b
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

    assign ctx_rd_o[k] = '{valid: head_valid && (head.kind == BinRegular), addr: head.ctx[k]};
    assign ctx_rd_o[k+2] = '{valid: 1'b0, addr: '0};
    assign hit_first = grp_regular && (head.ctx[k] == grp_q.ctx[0]);
    assign hit_second = grp_regular && grp_two && !grp_same && (head.ctx[k] == grp_q.ctx[1]);
    assign fwd_state[k] = hit_first ? new_first : hit_second ? new_b : ctx_state_i[k];
    assign fwd_row[k] = rows[fwd_state[k][PStateW-1:0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_valid_q <= 1'b0;
    end else if (flush) begin
      grp_valid_q <= 1'b0;
    end else if (head_take) begin
      grp_valid_q <= 1'b1;
    end else if (fire) begin
      grp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_take) begin
      grp_q <= head;
      grp_state_q <= fwd_state;
      grp_row_a_q <= fwd_row[0];
      grp_lps_b_q <= fwd_row[1].lps;
      grp_next_b_q <= {fwd_row[1].next_lps, fwd_row[1].next_mps};
    end
  end

  // code stage
  logic [RangeW-1:0] range_q;
  logic [LowW-1:0] low_q;
  logic [RangeW-1:0] code_range;
  logic [LowW-1:0] code_low;
  logic [SymN-1:0][1:0] sym_a;
  logic [3:0] len_a;
  logic [SymN-1:0][1:0] sym_b;
  logic [3:0] len_b;
  logic [1:0] flush_tail;

  slp_arith_code_enc u_code (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .check_i(fire),
      .kind_i (grp_q.kind),
      .count_i(grp_q.count),
      .value_i(grp_q.value[3:0]),
      .range_i(range_q),
      .low_i  (low_q),
      .lps_a_i(grp_row_a_q.lps),
      .val_a_i(val_a),
      .lps_b_i(lps_b_range),
      .val_b_i(val_b),
      .range_o(code_range),
      .low_o  (code_low),
      .sym_a_o(sym_a),
      .len_a_o(len_a),
      .sym_b_o(sym_b),
      .len_b_o(len_b),
      .tail_o (flush_tail)
  );

  // bits that go out as written: the flush tail, or raw bits first bit first
  logic [15:0] lit;
  logic [4:0] lit_len;
  logic term_one;

  assign term_one = (grp_q.kind == BinTerminate) && grp_q.value[0];

  always_comb begin
    lit = '0;
    lit_len = '0;
    if (term_one) begin
      lit = {flush_tail, 14'b0};
      lit_len = 5'd2;
    end else if (grp_q.kind == BinRaw) begin
      lit = grp_q.value << (5'd16 - grp_q.count);
      lit_len = grp_q.count;
    end
  end

  logic out_idle;

  slp_arith_out_enc u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .abort_i      (abort_i),
      .in_valid_i   (grp_valid_q),
      .in_ready_o   (out_ready),
      .sym_a_i      (sym_a),
      .len_a_i      (len_a),
      .sym_b_i      (sym_b),
      .len_b_i      (len_b),
      .lit_i        (lit),
      .lit_len_i    (lit_len),
      .align_first_i((grp_q.kind == BinRaw) && grp_q.raw_align),
      .last_i       (term_one && (grp_q.term != TermPcm)),
      .reinit_i     ((grp_q.kind == BinRaw) && grp_q.raw_reinit),
      .pack_o       (pack_o),
      .pack_valid_o (pack_valid_o),
      .pack_ready_i (pack_ready_i),
      .stall_run_o  (stall_run_o),
      .idle_o       (out_idle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= InitRange;
      low_q   <= '0;
    end else if (job_start_i) begin
      range_q <= InitRange;
      low_q   <= '0;
    end else if (fire) begin
      if ((grp_q.kind == BinRaw) && grp_q.raw_reinit) begin
        range_q <= InitRange;
        low_q   <= '0;
      end else begin
        range_q <= code_range;
        low_q   <= code_low;
      end
    end
  end

  // bin counters
  logic [31:0] regular_q;
  logic [31:0] bypass_q;
  logic [15:0] term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regular_q <= '0;
      bypass_q  <= '0;
      term_q    <= '0;
    end else if (job_start_i) begin
      regular_q <= '0;
      bypass_q  <= '0;
      term_q    <= '0;
    end else if (fire) begin
      case (grp_q.kind)
        BinRegular: regular_q <= regular_q + 32'(grp_q.count);
        BinBypass: bypass_q <= bypass_q + 32'(grp_q.count);
        BinTerminate: term_q <= term_q + 16'd1;
        default: ;
      endcase
    end
  end

  assign regular_bins_o = regular_q;
  assign bypass_bins_o = bypass_q;
  assign term_bins_o = term_q;
  assign err_o = '{valid: 1'b0, code: ErrNone};
  assign idle_o = !head_valid && !grp_valid_q && out_idle;

  // the queue fills only while the code stage waits for the packer, so a full queue counts too
  assign stall_window_o = awake_q && !flush && (!queue_ready || (grp_valid_q && !out_ready));

  `SLP_ASSERT(bin_req_hold, req_valid_i && !req_ready_o && !abort_i |=> req_valid_i || abort_i)
  `SLP_ASSERT(bin_req_stable, req_valid_i && !req_ready_o && !abort_i |=> $stable(req_i) || abort_i)
  `SLP_ASSERT(start_when_idle, job_start_i |-> idle_o)
  `SLP_ASSERT(load_when_idle, tbl_load_i |-> idle_o)
  `SLP_ASSERT(raw_count_bound, fire && (grp_q.kind == BinRaw) |-> grp_q.count <= 5'd16)
  `SLP_ASSERT(one_write_per_context,
              ctx_wr_o[0].valid && ctx_wr_o[1].valid |-> ctx_wr_o[0].addr != ctx_wr_o[1].addr)
  `SLP_ASSERT(queue_bound, queue_count <= 2'(QueueDepth))
  `SLP_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `SLP_ASSERT_KNOWN(pack_valid_known, pack_valid_o)

  // events a test should show
  `SLP_COVER(cover_same_pair, fire && grp_regular && grp_same)
  `SLP_COVER(cover_forward_one_ctx,
             head_take && (head.kind == BinRegular) && grp_regular && (head.ctx[0] == grp_q.ctx[0]))

endmodule
