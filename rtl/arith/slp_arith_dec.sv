module slp_arith_dec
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
    input slp_bin_req_t req_i,
    input logic req_valid_i,
    output logic req_ready_o,
    output slp_bin_res_t res_o,
    output logic res_valid_o,
    output slp_ctx_rd_t [3:0] ctx_rd_o,
    input logic [3:0][StateW-1:0] ctx_state_i,
    output slp_ctx_wr_t [1:0] ctx_wr_o,
    input logic [WindowW-1:0] win_bits_i,
    input logic [WindowCountW-1:0] win_count_i,
    input logic win_final_i,
    output logic [TakeW-1:0] win_take_o,
    input logic [2:0] win_bitpos_i,
    output logic stall_window_o,
    output logic stall_init_o,
    output logic init_wait_o,
    output logic init_fail_o,
    output slp_err_ev_t err_o,
    output logic [31:0] regular_bins_o,
    output logic [31:0] bypass_bins_o,
    output logic [15:0] term_bins_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned ViewW = 24;
  localparam int unsigned PairViewW = 16;
  localparam int unsigned InitBits = RangeW;
  localparam logic [RangeW-1:0] InitRange = 9'd510;
  localparam logic [RangeW-1:0] RangeMin = 9'd256;

  typedef enum logic [1:0] {
    ModeIdle,
    ModeInit,
    ModeRun,
    ModeHalt
  } mode_e;

  // extended rows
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

  // engine state
  mode_e mode_q;
  logic [RangeW-1:0] range_q;
  logic [RangeW-1:0] offset_q;
  logic live_q;
  logic [TakeW-1:0] used_q;
  logic last_bin_q;
  logic any_one_q;
  logic all_ones_q;

  // group in the decode stage
  logic group_valid_q;
  slp_bin_kind_e group_kind_q;
  slp_cond_e group_cond_q;
  logic [2:0] group_count_q;
  logic [15:0][2:0] group_commit_q;
  logic [4:0] group_raw_count_q;
  logic group_raw_align_q;
  logic group_raw_reinit_q;
  logic raw_phase_q;
  logic [15:0] raw_value_q;

  // results, errors and counters
  logic init_wait_q;
  logic result_valid_q;
  slp_bin_res_t result_q;
  slp_err_ev_t err_q;
  logic [31:0] regular_count_q;
  logic [31:0] bypass_count_q;
  logic [15:0] term_count_q;

  // window view after the bits still owed to the window
  logic [WindowCountW-1:0] window_avail;
  logic [ViewW-1:0] window_view;

  assign window_avail = win_count_i - WindowCountW'(used_q);
  assign window_view  = win_bits_i[(WindowW-1-32'(used_q))-:ViewW];
  assign win_take_o   = used_q;

  // issue conditions
  logic group_exec;
  logic reinit_held;
  logic [WindowCountW-1:0] bits_needed;
  logic bits_enough;
  logic range_bad;
  logic fire;
  logic done;
  logic accept;
  logic [2:0] raw_align_bits;

  assign group_exec = (group_cond_q == CondAlways) || all_ones_q;
  assign reinit_held = group_valid_q && group_exec && (group_kind_q == BinRaw) && group_raw_reinit_q;
  assign raw_align_bits = group_raw_align_q ? 3'(-(win_bitpos_i + 3'(used_q))) : 3'd0;

  always_comb begin
    bits_needed = '0;
    if (group_exec) begin
      case (group_kind_q)
        BinRegular: bits_needed = WindowCountW'(PairViewW);
        BinBypass: bits_needed = WindowCountW'(group_count_q);
        BinTerminate: bits_needed = WindowCountW'(1);
        default:
        bits_needed = raw_phase_q ? WindowCountW'(InitBits) :
            WindowCountW'(7) + WindowCountW'(group_raw_count_q);
      endcase
    end
  end

  assign bits_enough = (window_avail >= bits_needed) || win_final_i;
  assign range_bad = live_q && ((range_q < RangeMin) || (range_q > InitRange) || (offset_q >= range_q));
  assign fire = group_valid_q && (mode_q == ModeRun) && !range_bad && bits_enough;
  assign done = fire &&
      !((group_kind_q == BinRaw) && group_exec && group_raw_reinit_q && !raw_phase_q);
  // Abort stays high through the next job start, so that cycle takes nothing.
  assign req_ready_o = (abort_i && !job_start_i) ||
      (((mode_q == ModeInit) || (mode_q == ModeRun)) && (!group_valid_q || done));
  assign accept = req_valid_i && req_ready_o && !abort_i;

  // regular pair
  logic held_regular;
  logic commit_regular;
  logic pair_a_is_lps;
  logic pair_b_is_lps;
  logic pair_two;
  logic [RangeW-1:0] pair_range;
  logic [RangeW-1:0] pair_offset;
  logic [4:0] pair_used;
  logic [3:0][LpsW-1:0] a_lps_ranges;
  logic [1:0][3:0][LpsW-1:0] b_lps_ranges;
  logic [1:0] has_b;
  logic a_mps;
  logic [1:0] b_mps;
  logic bin_a;
  logic bin_b;
  logic next_last;
  logic next_any;

  assign held_regular   = group_valid_q && group_exec && (group_kind_q == BinRegular);
  assign commit_regular = fire && held_regular;

  slp_arith_ctx_dec u_ctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regular_i     (req_valid_i && (req_i.kind == BinRegular)),
      .sel_i         (req_i.sel),
      .ctx_a_i       (req_i.ctx_a),
      .next_i        (req_i.next),
      .ctx_b_i       (req_i.ctx_b),
      .load_i        (accept),
      .last_bin_i    (next_last),
      .any_one_i     (next_any),
      .ctx_rd_o      (ctx_rd_o),
      .ctx_state_i   (ctx_state_i),
      .rows_i        (rows),
      .held_i        (held_regular),
      .commit_i      (commit_regular),
      .a_is_lps_i    (pair_a_is_lps),
      .b_is_lps_i    (pair_b_is_lps),
      .ctx_wr_o      (ctx_wr_o),
      .a_lps_ranges_o(a_lps_ranges),
      .b_lps_ranges_o(b_lps_ranges),
      .has_b_o       (has_b),
      .a_mps_o       (a_mps),
      .b_mps_o       (b_mps)
  );

  slp_arith_pair_dec u_pair (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (commit_regular),
      .range_i (range_q),
      .offset_i(offset_q),
      .bits_i  (window_view[ViewW-1-:PairViewW]),
      .a_lps_ranges_i (a_lps_ranges),
      .b_lps_ranges_i (b_lps_ranges),
      .has_b_i (has_b),
      .a_is_lps_o (pair_a_is_lps),
      .b_is_lps_o (pair_b_is_lps),
      .two_bins_o   (pair_two),
      .range_o (pair_range),
      .offset_o(pair_offset),
      .used_o  (pair_used)
  );

  assign bin_a = a_mps ^ pair_a_is_lps;
  assign bin_b = b_mps[pair_a_is_lps] ^ pair_b_is_lps;

  // bypass group
  logic [3:0] bypass_bins;
  logic [2:0] bypass_commit;
  logic [RangeW-1:0] bypass_offset;
  logic [3:0] bypass_mask;

  slp_arith_bypass_dec u_bypass (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (fire && group_exec && (group_kind_q == BinBypass)),
      .range_i (range_q),
      .offset_i(offset_q),
      .bits_i  (window_view[ViewW-1-:4]),
      .count_i (group_count_q),
      .commit_i(group_commit_q),
      .bins_o  (bypass_bins),
      .commit_o(bypass_commit),
      .offset_o(bypass_offset)
  );

  always_comb begin
    bypass_mask = '0;
    for (int j = 0; j < 4; j++) begin
      bypass_mask[j] = (3'(j) < bypass_commit);
    end
  end

  // terminate bin
  logic [RangeW-1:0] term_range;
  logic term_bin;
  logic term_shift;

  assign term_range = range_q - RangeW'(2);
  assign term_bin   = (offset_q >= term_range);
  assign term_shift = !term_bin && !term_range[RangeW-1];

  // raw bits
  logic [15:0] raw_top;
  logic [15:0] raw_bits;

  assign raw_top  = window_view[(ViewW-1-32'(raw_align_bits))-:16];
  assign raw_bits = raw_top >> (5'd16 - group_raw_count_q);

  // outcome of the decode stage
  logic [RangeW-1:0] range_d;
  logic [RangeW-1:0] offset_d;
  logic live_d;
  logic [4:0] used_bits;
  slp_bin_res_t result_d;
  logic last_bin_d;
  logic any_one_d;
  logic all_ones_d;
  logic [1:0] regular_inc;
  logic [2:0] bypass_inc;
  logic term_inc;

  always_comb begin
    range_d = range_q;
    offset_d = offset_q;
    live_d = live_q;
    used_bits = '0;
    result_d = '{dropped: 1'b1, count: '0, value: '0};
    last_bin_d = last_bin_q;
    any_one_d = any_one_q;
    all_ones_d = 1'b0;
    regular_inc = '0;
    bypass_inc = '0;
    term_inc = 1'b0;
    if (group_exec) begin
      result_d.dropped = 1'b0;
      case (group_kind_q)
        BinRegular: begin
          range_d = pair_range;
          offset_d = pair_offset;
          used_bits = pair_used;
          result_d.count = pair_two ? 3'd2 : 3'd1;
          result_d.value[0] = bin_a;
          result_d.value[1] = pair_two && bin_b;
          last_bin_d = pair_two ? bin_b : bin_a;
          any_one_d = bin_a || (pair_two && bin_b);
          all_ones_d = bin_a && (!pair_two || bin_b);
          regular_inc = pair_two ? 2'd2 : 2'd1;
        end
        BinBypass: begin
          offset_d = bypass_offset;
          used_bits = 5'(bypass_commit);
          result_d.count = bypass_commit;
          result_d.value[3:0] = bypass_bins & bypass_mask;
          last_bin_d = bypass_bins[2'(bypass_commit-3'd1)];
          any_one_d = |(bypass_bins & bypass_mask);
          all_ones_d = ((bypass_bins | ~bypass_mask) == 4'hF) && (bypass_commit == group_count_q);
          bypass_inc = bypass_commit;
        end
        BinTerminate: begin
          range_d = term_shift ? {term_range[RangeW-2:0], 1'b0} : term_range;
          offset_d = term_shift ? {offset_q[RangeW-2:0], window_view[ViewW-1]} : offset_q;
          live_d = !term_bin;
          used_bits = 5'(term_shift);
          result_d.count = 3'd1;
          result_d.value[0] = term_bin;
          last_bin_d = term_bin;
          any_one_d = term_bin;
          all_ones_d = term_bin;
          term_inc = 1'b1;
        end
        default: begin
          if (raw_phase_q) begin
            range_d = InitRange;
            offset_d = window_view[ViewW-1-:RangeW];
            live_d = 1'b1;
            used_bits = 5'(InitBits);
            result_d.value = raw_value_q;
          end else begin
            used_bits = 5'(raw_align_bits) + group_raw_count_q;
            result_d.value = raw_bits;
          end
          last_bin_d = 1'b0;
          any_one_d  = 1'b0;
          all_ones_d = 1'b1;
        end
      endcase
    end
  end

  // errors
  logic init_fire;
  logic underrun;
  slp_err_ev_t err_d;

  assign init_fire = (mode_q == ModeInit) && (window_avail >= WindowCountW'(InitBits));
  assign underrun  = fire && win_final_i && (WindowCountW'(used_bits) > window_avail);

  always_comb begin
    err_d = '{valid: 1'b0, code: ErrNone};
    if ((mode_q == ModeInit) && !init_fire && win_final_i) begin
      err_d = '{valid: 1'b1, code: ErrSliceUnderrun};
    end else if ((mode_q == ModeRun) && range_bad) begin
      // an initial offset of 510 or 511 is caught here, one cycle after the init took its bits
      err_d = '{valid: 1'b1, code: ErrArithRange};
    end else if (underrun) begin
      err_d = '{valid: 1'b1, code: ErrSliceUnderrun};
    end
  end

  // engine registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q         <= ModeIdle;
      range_q        <= InitRange;
      offset_q       <= '0;
      live_q         <= 1'b0;
      used_q         <= '0;
      last_bin_q     <= 1'b0;
      any_one_q      <= 1'b0;
      all_ones_q     <= 1'b0;
      group_valid_q  <= 1'b0;
      raw_phase_q    <= 1'b0;
      result_valid_q <= 1'b0;
      err_q          <= '{valid: 1'b0, code: ErrNone};
    end else if (job_start_i) begin
      mode_q         <= ModeInit;
      range_q        <= InitRange;
      live_q         <= 1'b0;
      used_q         <= '0;
      last_bin_q     <= 1'b0;
      any_one_q      <= 1'b0;
      all_ones_q     <= 1'b0;
      group_valid_q  <= 1'b0;
      raw_phase_q    <= 1'b0;
      result_valid_q <= 1'b0;
      err_q          <= '{valid: 1'b0, code: ErrNone};
    end else if (abort_i) begin
      mode_q         <= ModeIdle;
      live_q         <= 1'b0;
      used_q         <= '0;
      group_valid_q  <= 1'b0;
      raw_phase_q    <= 1'b0;
      result_valid_q <= 1'b0;
      err_q          <= '{valid: 1'b0, code: ErrNone};
    end else begin
      err_q <= err_d;
      result_valid_q <= 1'b0;
      used_q <= '0;
      if (err_d.valid) begin
        mode_q <= ModeHalt;
        live_q <= 1'b0;
        group_valid_q <= 1'b0;
        // an underrun reads what is left, so the error position holds the last byte
        if (err_d.code == ErrSliceUnderrun) begin
          used_q <= TakeW'(window_avail);
        end
      end else begin
        if (init_fire) begin
          mode_q   <= ModeRun;
          range_q  <= InitRange;
          offset_q <= window_view[ViewW-1-:RangeW];
          live_q   <= 1'b1;
          used_q   <= TakeW'(InitBits);
        end
        if (fire) begin
          range_q  <= range_d;
          offset_q <= offset_d;
          live_q   <= live_d;
          used_q   <= TakeW'(used_bits);
          if (done) begin
            result_valid_q <= 1'b1;
            last_bin_q <= last_bin_d;
            any_one_q <= any_one_d;
            all_ones_q <= all_ones_d;
          end
          raw_phase_q <= !done;
        end
        if (accept) begin
          group_valid_q <= 1'b1;
        end else if (done) begin
          group_valid_q <= 1'b0;
        end
      end
    end
  end

  // An initialization is owed from its start until its offset has passed the range check in
  // the cycle after. A failed one leaves the engine halted, so the flag holds until the abort.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_wait_q <= 1'b0;
    end else if (job_start_i) begin
      init_wait_q <= 1'b1;
    end else if (abort_i) begin
      init_wait_q <= 1'b0;
    end else if (accept && (req_i.kind == BinRaw) && req_i.raw_reinit) begin
      init_wait_q <= 1'b1;
    end else if ((mode_q == ModeRun) && !range_bad && !reinit_held) begin
      init_wait_q <= 1'b0;
    end
  end

  // group fields and result payload are data
  always_ff @(posedge clk_i) begin
    if (accept) begin
      group_kind_q       <= req_i.kind;
      group_cond_q       <= req_i.cond;
      group_count_q      <= req_i.count;
      group_commit_q     <= req_i.commit;
      group_raw_count_q  <= req_i.raw_count;
      group_raw_align_q  <= req_i.raw_align;
      group_raw_reinit_q <= req_i.raw_reinit;
    end
    if (fire && !raw_phase_q) begin
      raw_value_q <= raw_bits;
    end
    if (done) begin
      result_q <= result_d;
    end
  end

  // summary handed to the next group's context select, valid whenever a load can happen
  assign next_last = group_valid_q ? last_bin_d : last_bin_q;
  assign next_any  = group_valid_q ? any_one_d : any_one_q;

  // bin counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regular_count_q <= '0;
      bypass_count_q  <= '0;
      term_count_q    <= '0;
    end else if (job_start_i) begin
      regular_count_q <= '0;
      bypass_count_q  <= '0;
      term_count_q    <= '0;
    end else if (done && !err_d.valid) begin
      regular_count_q <= regular_count_q + 32'(regular_inc);
      bypass_count_q  <= bypass_count_q + 32'(bypass_inc);
      term_count_q    <= term_count_q + 16'(term_inc && (term_count_q != '1));
    end
  end

  assign res_o = result_q;
  assign res_valid_o = result_valid_q;
  assign err_o = err_q;
  assign regular_bins_o = regular_count_q;
  assign bypass_bins_o = bypass_count_q;
  assign term_bins_o = term_count_q;
  assign stall_window_o = group_valid_q && (mode_q == ModeRun) && !range_bad && !bits_enough;
  assign stall_init_o = (mode_q == ModeInit) || reinit_held;
  assign init_wait_o = init_wait_q;
  assign init_fail_o = init_wait_q && (mode_q == ModeHalt);
  assign idle_o = !group_valid_q && !result_valid_q && !err_q.valid && (used_q == '0) &&
      (mode_q != ModeInit);

  // A bypass group ignores the context, terminate and raw fields, which the port's later bypass
  // groups take from its next request.
  slp_bin_req_t req_used;

  always_comb begin
    req_used = req_i;
    if (req_i.kind == BinBypass) begin
      req_used.ctx_a = '0;
      req_used.term = slp_term_e'(0);
      req_used.raw_count = '0;
      req_used.raw_align = 1'b0;
      req_used.raw_reinit = 1'b0;
    end
  end

  `SLP_ASSERT(bin_req_hold, req_valid_i && !req_ready_o && !abort_i |=> req_valid_i || abort_i)
  `SLP_ASSERT(bin_req_stable, req_valid_i && !req_ready_o && !abort_i |=> $stable(req_used)
                              || abort_i)
  `SLP_ASSERT(take_within_window, WindowCountW'(win_take_o) <= win_count_i)
  `SLP_ASSERT(take_bound, win_take_o <= TakeW'(TakeMax))
  `SLP_ASSERT(start_when_idle, job_start_i |-> idle_o)
  `SLP_ASSERT(load_when_idle, tbl_load_i |-> idle_o)
  `SLP_ASSERT(raw_count_bound, accept && (req_i.kind == BinRaw) |-> req_i.raw_count <= 5'd16)
  `SLP_ASSERT(err_single_pulse, err_o.valid |=> !err_o.valid)
  `SLP_ASSERT(init_wait_covers_stall, stall_init_o |-> init_wait_o)
  `SLP_ASSERT(range_error_at_init, err_d.valid && (err_d.code == ErrArithRange) |-> init_wait_q)
  `SLP_ASSERT_KNOWN(res_valid_known, res_valid_o)
  `SLP_ASSERT_KNOWN(req_ready_known, req_ready_o)

  // events a test should show
  `SLP_COVER(cover_window_empty_wait, stall_window_o && (window_avail == '0))

endmodule
