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
  logic last_q;
  logic any_q;
  logic ones_q;

  // group in the decode stage
  logic grp_valid_q;
  slp_bin_kind_e grp_kind_q;
  slp_cond_e grp_cond_q;
  logic [2:0] grp_count_q;
  logic [15:0][2:0] grp_commit_q;
  logic [4:0] grp_raw_count_q;
  logic grp_raw_align_q;
  logic grp_raw_reinit_q;
  logic raw_phase_q;
  logic [15:0] raw_value_q;

  // results, errors and counters
  logic res_valid_q;
  slp_bin_res_t res_q;
  slp_err_ev_t err_q;
  logic [31:0] regular_q;
  logic [31:0] bypass_q;
  logic [15:0] term_q;

  // window view after the bits still owed to the window
  logic [WindowCountW-1:0] avail;
  logic [ViewW-1:0] view;

  assign avail = win_count_i - WindowCountW'(used_q);
  assign view = win_bits_i[(WindowW-1-32'(used_q))-:ViewW];
  assign win_take_o = used_q;

  // issue conditions
  logic exec;
  logic [WindowCountW-1:0] need;
  logic enough;
  logic range_bad;
  logic fire;
  logic done;
  logic accept;
  logic [2:0] align;

  assign exec  = (grp_cond_q == CondAlways) || ones_q;
  assign align = grp_raw_align_q ? 3'(-(win_bitpos_i + 3'(used_q))) : 3'd0;

  always_comb begin
    need = '0;
    if (exec) begin
      case (grp_kind_q)
        BinRegular: need = WindowCountW'(PairViewW);
        BinBypass: need = WindowCountW'(grp_count_q);
        BinTerminate: need = WindowCountW'(1);
        default:
        need = raw_phase_q ? WindowCountW'(InitBits) : WindowCountW'(7) + WindowCountW'(grp_raw_count_q);
      endcase
    end
  end

  assign enough = (avail >= need) || win_final_i;
  assign range_bad = live_q && ((range_q < RangeMin) || (range_q > InitRange) || (offset_q >= range_q));
  assign fire = grp_valid_q && (mode_q == ModeRun) && !range_bad && enough;
  assign done = fire && !((grp_kind_q == BinRaw) && exec && grp_raw_reinit_q && !raw_phase_q);
  // Abort stays high through the next job start, so that cycle takes nothing.
  assign req_ready_o = (abort_i && !job_start_i) ||
      (((mode_q == ModeInit) || (mode_q == ModeRun)) && (!grp_valid_q || done));
  assign accept = req_valid_i && req_ready_o && !abort_i;

  // regular pair
  logic held_regular;
  logic commit_regular;
  logic pair_lps_a;
  logic pair_lps_b;
  logic pair_two;
  logic [RangeW-1:0] pair_range;
  logic [RangeW-1:0] pair_offset;
  logic [4:0] pair_used;
  logic [3:0][LpsW-1:0] lps_a;
  logic [1:0][3:0][LpsW-1:0] lps_b;
  logic [1:0] has_b;
  logic val_a;
  logic [1:0] val_b;
  logic bin_a;
  logic bin_b;
  logic next_last;
  logic next_any;

  assign held_regular   = grp_valid_q && exec && (grp_kind_q == BinRegular);
  assign commit_regular = fire && held_regular;

  slp_arith_ctx_dec u_ctx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .regular_i  (req_valid_i && (req_i.kind == BinRegular)),
      .sel_i      (req_i.sel),
      .ctx_a_i    (req_i.ctx_a),
      .next_i     (req_i.next),
      .ctx_b_i    (req_i.ctx_b),
      .load_i     (accept),
      .last_i     (next_last),
      .any_i      (next_any),
      .ctx_rd_o   (ctx_rd_o),
      .ctx_state_i(ctx_state_i),
      .rows_i     (rows),
      .held_i     (held_regular),
      .commit_i   (commit_regular),
      .lps_a_i    (pair_lps_a),
      .lps_b_i    (pair_lps_b),
      .ctx_wr_o   (ctx_wr_o),
      .lps_a_o    (lps_a),
      .lps_b_o    (lps_b),
      .has_b_o    (has_b),
      .val_a_o    (val_a),
      .val_b_o    (val_b)
  );

  slp_arith_pair_dec u_pair (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (commit_regular),
      .range_i (range_q),
      .offset_i(offset_q),
      .bits_i  (view[ViewW-1-:PairViewW]),
      .lps_a_i (lps_a),
      .lps_b_i (lps_b),
      .has_b_i (has_b),
      .lps_a_o (pair_lps_a),
      .lps_b_o (pair_lps_b),
      .two_o   (pair_two),
      .range_o (pair_range),
      .offset_o(pair_offset),
      .used_o  (pair_used)
  );

  assign bin_a = val_a ^ pair_lps_a;
  assign bin_b = val_b[pair_lps_a] ^ pair_lps_b;

  // bypass group
  logic [3:0] bypass_bins;
  logic [2:0] bypass_commit;
  logic [RangeW-1:0] bypass_offset;
  logic [3:0] bypass_mask;

  slp_arith_bypass_dec u_bypass (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (fire && exec && (grp_kind_q == BinBypass)),
      .range_i (range_q),
      .offset_i(offset_q),
      .bits_i  (view[ViewW-1-:4]),
      .count_i (grp_count_q),
      .commit_i(grp_commit_q),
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

  assign raw_top  = view[(ViewW-1-32'(align))-:16];
  assign raw_bits = raw_top >> (5'd16 - grp_raw_count_q);

  // outcome of the decode stage
  logic [RangeW-1:0] range_d;
  logic [RangeW-1:0] offset_d;
  logic live_d;
  logic [4:0] used;
  slp_bin_res_t res_d;
  logic last_d;
  logic any_d;
  logic ones_d;
  logic [1:0] regular_inc;
  logic [2:0] bypass_inc;
  logic term_inc;

  always_comb begin
    range_d = range_q;
    offset_d = offset_q;
    live_d = live_q;
    used = '0;
    res_d = '{dropped: 1'b1, count: '0, value: '0};
    last_d = last_q;
    any_d = any_q;
    ones_d = 1'b0;
    regular_inc = '0;
    bypass_inc = '0;
    term_inc = 1'b0;
    if (exec) begin
      res_d.dropped = 1'b0;
      case (grp_kind_q)
        BinRegular: begin
          range_d = pair_range;
          offset_d = pair_offset;
          used = pair_used;
          res_d.count = pair_two ? 3'd2 : 3'd1;
          res_d.value[0] = bin_a;
          res_d.value[1] = pair_two && bin_b;
          last_d = pair_two ? bin_b : bin_a;
          any_d = bin_a || (pair_two && bin_b);
          ones_d = bin_a && (!pair_two || bin_b);
          regular_inc = pair_two ? 2'd2 : 2'd1;
        end
        BinBypass: begin
          offset_d = bypass_offset;
          used = 5'(bypass_commit);
          res_d.count = bypass_commit;
          res_d.value[3:0] = bypass_bins & bypass_mask;
          last_d = bypass_bins[2'(bypass_commit-3'd1)];
          any_d = |(bypass_bins & bypass_mask);
          ones_d = ((bypass_bins | ~bypass_mask) == 4'hF) && (bypass_commit == grp_count_q);
          bypass_inc = bypass_commit;
        end
        BinTerminate: begin
          range_d = term_shift ? {term_range[RangeW-2:0], 1'b0} : term_range;
          offset_d = term_shift ? {offset_q[RangeW-2:0], view[ViewW-1]} : offset_q;
          live_d = !term_bin;
          used = 5'(term_shift);
          res_d.count = 3'd1;
          res_d.value[0] = term_bin;
          last_d = term_bin;
          any_d = term_bin;
          ones_d = term_bin;
          term_inc = 1'b1;
        end
        default: begin
          if (raw_phase_q) begin
            range_d = InitRange;
            offset_d = view[ViewW-1-:RangeW];
            live_d = 1'b1;
            used = 5'(InitBits);
            res_d.value = raw_value_q;
          end else begin
            used = 5'(align) + grp_raw_count_q;
            res_d.value = raw_bits;
          end
          last_d = 1'b0;
          any_d  = 1'b0;
          ones_d = 1'b1;
        end
      endcase
    end
  end

  // errors
  logic init_fire;
  logic underrun;
  slp_err_ev_t err_d;

  assign init_fire = (mode_q == ModeInit) && (avail >= WindowCountW'(InitBits));
  assign underrun  = fire && win_final_i && (WindowCountW'(used) > avail);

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
      mode_q      <= ModeIdle;
      range_q     <= InitRange;
      offset_q    <= '0;
      live_q      <= 1'b0;
      used_q      <= '0;
      last_q      <= 1'b0;
      any_q       <= 1'b0;
      ones_q      <= 1'b0;
      grp_valid_q <= 1'b0;
      raw_phase_q <= 1'b0;
      res_valid_q <= 1'b0;
      err_q       <= '{valid: 1'b0, code: ErrNone};
    end else if (job_start_i) begin
      mode_q      <= ModeInit;
      range_q     <= InitRange;
      live_q      <= 1'b0;
      used_q      <= '0;
      last_q      <= 1'b0;
      any_q       <= 1'b0;
      ones_q      <= 1'b0;
      grp_valid_q <= 1'b0;
      raw_phase_q <= 1'b0;
      res_valid_q <= 1'b0;
      err_q       <= '{valid: 1'b0, code: ErrNone};
    end else if (abort_i) begin
      mode_q      <= ModeIdle;
      live_q      <= 1'b0;
      used_q      <= '0;
      grp_valid_q <= 1'b0;
      raw_phase_q <= 1'b0;
      res_valid_q <= 1'b0;
      err_q       <= '{valid: 1'b0, code: ErrNone};
    end else begin
      err_q <= err_d;
      res_valid_q <= 1'b0;
      used_q <= '0;
      if (err_d.valid) begin
        mode_q <= ModeHalt;
        live_q <= 1'b0;
        grp_valid_q <= 1'b0;
      end else begin
        if (init_fire) begin
          mode_q   <= ModeRun;
          range_q  <= InitRange;
          offset_q <= view[ViewW-1-:RangeW];
          live_q   <= 1'b1;
          used_q   <= TakeW'(InitBits);
        end
        if (fire) begin
          range_q  <= range_d;
          offset_q <= offset_d;
          live_q   <= live_d;
          used_q   <= TakeW'(used);
          if (done) begin
            res_valid_q <= 1'b1;
            last_q <= last_d;
            any_q <= any_d;
            ones_q <= ones_d;
          end
          raw_phase_q <= !done;
        end
        if (accept) begin
          grp_valid_q <= 1'b1;
        end else if (done) begin
          grp_valid_q <= 1'b0;
        end
      end
    end
  end

  // group fields and result payload are data
  always_ff @(posedge clk_i) begin
    if (accept) begin
      grp_kind_q       <= req_i.kind;
      grp_cond_q       <= req_i.cond;
      grp_count_q      <= req_i.count;
      grp_commit_q     <= req_i.commit;
      grp_raw_count_q  <= req_i.raw_count;
      grp_raw_align_q  <= req_i.raw_align;
      grp_raw_reinit_q <= req_i.raw_reinit;
    end
    if (fire && !raw_phase_q) begin
      raw_value_q <= raw_bits;
    end
    if (done) begin
      res_q <= res_d;
    end
  end

  // summary handed to the next group's context select, valid whenever a load can happen
  assign next_last = grp_valid_q ? last_d : last_q;
  assign next_any  = grp_valid_q ? any_d : any_q;

  // bin counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regular_q <= '0;
      bypass_q  <= '0;
      term_q    <= '0;
    end else if (job_start_i) begin
      regular_q <= '0;
      bypass_q  <= '0;
      term_q    <= '0;
    end else if (done && !err_d.valid) begin
      regular_q <= regular_q + 32'(regular_inc);
      bypass_q  <= bypass_q + 32'(bypass_inc);
      term_q    <= term_q + 16'(term_inc);
    end
  end

  assign res_o = res_q;
  assign res_valid_o = res_valid_q;
  assign err_o = err_q;
  assign regular_bins_o = regular_q;
  assign bypass_bins_o = bypass_q;
  assign term_bins_o = term_q;
  assign stall_window_o = grp_valid_q && (mode_q == ModeRun) && !range_bad && !enough;
  assign stall_init_o = (mode_q == ModeInit) ||
      (grp_valid_q && exec && (grp_kind_q == BinRaw) && grp_raw_reinit_q);
  assign idle_o = !grp_valid_q && !res_valid_q && !err_q.valid && (used_q == '0) &&
      (mode_q != ModeInit);

  `SLP_ASSERT(bin_req_hold, req_valid_i && !req_ready_o && !abort_i |=> req_valid_i || abort_i)
  `SLP_ASSERT(bin_req_stable, req_valid_i && !req_ready_o && !abort_i |=> $stable(req_i) || abort_i)
  `SLP_ASSERT(take_within_window, WindowCountW'(win_take_o) <= win_count_i)
  `SLP_ASSERT(take_bound, win_take_o <= TakeW'(TakeMax))
  `SLP_ASSERT(start_when_idle, job_start_i |-> idle_o)
  `SLP_ASSERT(load_when_idle, tbl_load_i |-> idle_o)
  `SLP_ASSERT(raw_count_bound, accept && (req_i.kind == BinRaw) |-> req_i.raw_count <= 5'd16)
  `SLP_ASSERT(err_single_pulse, err_o.valid |=> !err_o.valid)
  `SLP_ASSERT_KNOWN(res_valid_known, res_valid_o)
  `SLP_ASSERT_KNOWN(req_ready_known, req_ready_o)

  // events a test should show
  `SLP_COVER(cover_window_empty_wait, stall_window_o && (avail == '0))

endmodule
