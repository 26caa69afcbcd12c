module slp_ctx
  import slp_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           swap_i,
    input  slp_ctx_rd_t  [3:0]             rd_i,
    output logic         [3:0][StateW-1:0] rd_state_o,
    input  slp_ctx_wr_t  [1:0]             wr_i,
    input  logic                           init_start_i,
    input  slp_rd_beat_t                   init_beat_i,
    input  logic                           init_valid_i,
    output logic                           init_ready_o,
    input  logic                           snapshot_i,
    input  logic                           idle_reserve_i,
    input  logic                           invalidate_i,
    output slp_idle_e                      idle_state_o
);

  `include "slp_assert.svh"

  localparam int unsigned Groups = NumCtx / InitStatesPerCycle;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned InitBeats = NumCtx / StatesPerBeat;
  localparam int unsigned BeatW = $clog2(InitBeats);

  slp_idle_e idle_q;
  slp_idle_e idle_d;
  logic [BeatW-1:0] beat_q;
  logic upper_q;
  logic load_err_q;
  logic [InitStatesPerCycle-1:0][StateW-1:0] upper_states_q;

  logic loading;
  logic beat_take;
  logic load_finish;
  logic snapshot_take;
  logic group_valid;
  logic [GroupW-1:0] group;
  logic [InitStatesPerCycle-1:0][StateW-1:0] group_states;
  logic [InitStatesPerCycle-1:0][StateW-1:0] lower_states;
  logic [InitStatesPerCycle-1:0][StateW-1:0] upper_states;

  logic [NumCtx-1:0][StateW-1:0] active_states;
  logic [NumCtx-1:0][StateW-1:0] active_next;
  logic [NumCtx-1:0][StateW-1:0] idle_states;

  // beat lanes, bit 7 of each byte dropped
  for (genvar i = 0; i < InitStatesPerCycle; i++) begin : g_lane
    assign lower_states[i] = init_beat_i.data[8*i+:StateW];
    assign upper_states[i] = init_beat_i.data[8*(i+InitStatesPerCycle)+:StateW];
  end

  // init load, one half beat per cycle
  assign loading = (idle_q == IdleLoading);
  assign init_ready_o = loading && !upper_q && !init_start_i;
  assign beat_take = init_valid_i && init_ready_o;
  assign load_finish = upper_q && (beat_q == '0);

  always_comb begin
    group_valid = 1'b0;
    group = '0;
    group_states = lower_states;
    if (upper_q) begin
      group_valid = 1'b1;
      group = {beat_q - 1'b1, 1'b1};
      group_states = upper_states_q;
    end else if (beat_take) begin
      group_valid = 1'b1;
      group = {beat_q, 1'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      upper_q <= 1'b0;
      load_err_q <= 1'b0;
    end else if (init_start_i) begin
      beat_q <= '0;
      upper_q <= 1'b0;
      load_err_q <= 1'b0;
    end else if (loading) begin
      if (beat_take) begin
        beat_q <= beat_q + 1'b1;
        load_err_q <= load_err_q || init_beat_i.err;
      end
      upper_q <= beat_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      upper_states_q <= upper_states;
    end
  end

  // idle bank contents
  // a snapshot never lands on a load in progress, and an abort in the same cycle wins.
  assign snapshot_take = snapshot_i && !idle_reserve_i && !invalidate_i && !swap_i &&
      !init_start_i && !loading;

  always_comb begin
    idle_d = idle_q;
    if (swap_i || init_start_i) begin
      idle_d = init_start_i ? IdleLoading : IdleEmpty;
    end else if (loading) begin
      if (load_finish) begin
        idle_d = load_err_q ? IdleEmpty : IdleTable;
      end
    end else if (invalidate_i) begin
      if (idle_q == IdleSnapshot) begin
        idle_d = IdleEmpty;
      end
    end else if (snapshot_take) begin
      idle_d = IdleSnapshot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= IdleEmpty;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign idle_state_o = idle_q;

  // banks with fixed roles
  // a swap copies the idle bank into the active one, so no bank select sits in the read path.
  slp_ctx_bank u_active (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_i          (wr_i),
      .group_valid_i (1'b0),
      .group_i       ('0),
      .group_states_i('0),
      .load_i        (swap_i),
      .load_states_i (idle_states),
      .states_o      (active_states),
      .next_o        (active_next)
  );

  // only the active bank's next state is used, as the snapshot source
  /* verilator lint_off PINCONNECTEMPTY */
  slp_ctx_bank u_idle (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_i          ('0),
      .group_valid_i (group_valid),
      .group_i       (group),
      .group_states_i(group_states),
      .load_i        (snapshot_take),
      .load_states_i (active_next),
      .states_o      (idle_states),
      .next_o        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reads
  for (genvar k = 0; k < 4; k++) begin : g_read
    assign rd_state_o[k] = active_states[rd_i[k].addr];
  end

  `SLP_ASSERT(no_swap_while_loading, swap_i |-> !loading)
  `SLP_ASSERT(init_beat_needs_start, init_valid_i |-> loading || init_start_i)
  `SLP_ASSERT(init_last_on_final_beat, beat_take |-> (init_beat_i.last == (beat_q == '1)))
  `SLP_ASSERT_HANDSHAKE(init_beat, init_valid_i, init_ready_o, init_beat_i)
  `SLP_ASSERT_KNOWN(idle_state_known, idle_state_o)
  `SLP_ASSERT_KNOWN(init_ready_known, init_ready_o)

endmodule
