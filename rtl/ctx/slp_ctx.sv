module slp_ctx
  import slp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             swap_i,
    input  slp_ctx_rd_t    [3:0]             rd_i,
    output logic           [3:0][StateW-1:0] rd_state_o,
    input  slp_ctx_wr_t    [1:0]             wr_i,
    input  logic                             init_start_i,
    input  slp_rd_beat_t                     init_beat_i,
    input  logic                             init_valid_i,
    output logic                             init_ready_o,
    output slp_idle_e                        idle_state_o,
    input  logic                             snap_valid_i,
    output logic                             snap_ready_o,
    output logic                             snap_busy_o,
    input  logic                             snap_room_i,
    output slp_snap_beat_t                   snap_beat_o,
    output logic                             snap_beat_valid_o,
    input  logic                             snap_beat_ready_i
);

  `include "slp_assert.svh"

  localparam int unsigned Groups = NumCtx / InitStatesPerCycle;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned InitBeats = NumCtx / StatesPerBeat;
  localparam int unsigned BeatW = $clog2(InitBeats);
  localparam int unsigned CopyW = $clog2(SnapBeats);

  slp_idle_e idle_q;
  slp_idle_e idle_d;
  logic [BeatW-1:0] beat_q;
  logic upper_q;
  logic load_err_q;
  logic [InitStatesPerCycle-1:0][StateW-1:0] upper_states_q;
  logic copy_q;
  logic [CopyW-1:0] copy_beat_q;

  logic loading;
  logic beat_take;
  logic load_finish;
  logic copy_take;
  logic copy_step;
  logic group_valid;
  logic [GroupW-1:0] group;
  logic [InitStatesPerCycle-1:0][StateW-1:0] group_states;
  logic [InitStatesPerCycle-1:0][StateW-1:0] lower_states;
  logic [InitStatesPerCycle-1:0][StateW-1:0] upper_states;

  logic [NumCtx-1:0][StateW-1:0] active_states;
  logic [NumCtx-1:0][StateW-1:0] idle_states;
  logic [SnapBeats-1:0][StatesPerBeat-1:0][StateW-1:0] active_beats;

  // init beats are always whole
  logic unused_beat_lanes;
  assign unused_beat_lanes = ^{init_beat_i.lo, init_beat_i.count};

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
  always_comb begin
    idle_d = idle_q;
    if (swap_i || init_start_i) begin
      idle_d = init_start_i ? IdleLoading : IdleEmpty;
    end else if (loading && load_finish) begin
      idle_d = load_err_q ? IdleEmpty : IdleTable;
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
      .states_o      (active_states)
  );

  slp_ctx_bank u_idle (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_i          ('0),
      .group_valid_i (group_valid),
      .group_i       (group),
      .group_states_i(group_states),
      .load_i        (1'b0),
      .load_states_i ('0),
      .states_o      (idle_states)
  );

  // copy-out to the snapshot stream
  // The port holds every later request while the copy runs, so the active bank does not
  // change under it. Beats are read straight from the bank flops, one 16-state row a cycle.
  assign snap_ready_o = snap_room_i && !copy_q;
  assign copy_take = snap_valid_i && snap_ready_o;
  assign copy_step = snap_beat_valid_o && snap_beat_ready_i;
  assign active_beats = active_states;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
      copy_beat_q <= '0;
    end else if (copy_take) begin
      copy_q <= 1'b1;
      copy_beat_q <= '0;
    end else if (copy_step) begin
      copy_q <= !snap_beat_o.last;
      copy_beat_q <= copy_beat_q + 1'b1;
    end
  end

  for (genvar b = 0; b < StatesPerBeat; b++) begin : g_snap_byte
    assign snap_beat_o.data[8*b+:8] = {1'b0, active_beats[copy_beat_q][b]};
  end

  assign snap_beat_o.last = (copy_beat_q == CopyW'(SnapBeats - 1));
  assign snap_beat_valid_o = copy_q;
  assign snap_busy_o = copy_q;

  // reads
  for (genvar k = 0; k < 4; k++) begin : g_read
    assign rd_state_o[k] = active_states[rd_i[k].addr];
  end

  `SLP_ASSERT(no_swap_while_loading, swap_i |-> !loading)
  `SLP_ASSERT(no_swap_while_copying, swap_i |-> !copy_q)
  `SLP_ASSERT(no_write_while_copying, copy_q |-> !wr_i[0].valid && !wr_i[1].valid)
  `SLP_ASSERT(snap_beats_back_to_back, snap_beat_valid_o |-> snap_beat_ready_i)
  `SLP_ASSERT(init_beat_needs_start, init_valid_i |-> loading || init_start_i)
  `SLP_ASSERT(init_last_on_final_beat, beat_take |-> (init_beat_i.last == (beat_q == '1)))
  `SLP_ASSERT_KNOWN(idle_state_known, idle_state_o)
  `SLP_ASSERT_KNOWN(init_ready_known, init_ready_o)
  `SLP_ASSERT_KNOWN(snap_ready_known, snap_ready_o)
  `SLP_ASSERT_KNOWN(snap_busy_known, snap_busy_o)

endmodule
