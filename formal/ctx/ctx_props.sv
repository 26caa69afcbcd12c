module ctx_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [CtxW-1:0] watch_ctx_i,
    input logic swap_i,
    input slp_ctx_rd_t [3:0] rd_i,
    input slp_ctx_wr_t [1:0] wr_i,
    input logic init_start_i,
    input slp_rd_beat_t init_beat_i,
    input logic init_valid_i,
    input logic snap_valid_i,
    input logic snap_room_i
);

  localparam int unsigned LoadBeats = NumCtx / StatesPerBeat;

  logic [3:0][StateW-1:0] rd_state;
  logic init_ready;
  slp_idle_e idle_state;
  logic snap_ready;
  logic snap_busy;
  slp_snap_beat_t snap_beat;
  logic snap_beat_valid;

  slp_ctx u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .swap_i           (swap_i),
      .rd_i             (rd_i),
      .rd_state_o       (rd_state),
      .wr_i             (wr_i),
      .init_start_i     (init_start_i),
      .init_beat_i      (init_beat_i),
      .init_valid_i     (init_valid_i),
      .init_ready_o     (init_ready),
      .idle_state_o     (idle_state),
      .snap_valid_i     (snap_valid_i),
      .snap_ready_o     (snap_ready),
      .snap_busy_o      (snap_busy),
      .snap_room_i      (snap_room_i),
      .snap_beat_o      (snap_beat),
      .snap_beat_valid_o(snap_beat_valid),
      .snap_beat_ready_i(1'b1)
  );

  // start in reset, watched context held constant, no swap during a load, and neither a write
  // nor a swap while a copy runs, because the port holds later requests
  logic first_cycle_q = 1'b1;
  logic [CtxW-1:0] watch_hold_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    watch_hold_q  <= watch_ctx_i;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_ctx_i == watch_hold_q);
    end
    if (rst_ni) begin
      assume (!(swap_i && idle_state == IdleLoading));
      assume (!(snap_busy && (swap_i || wr_i[0].valid || wr_i[1].valid)));
    end
  end

  // expected idle bank state and load progress
  slp_idle_e idle_q;
  slp_idle_e idle_d;
  logic [5:0] beats_q;
  logic upper_q;
  logic load_err_q;
  logic beat_take;
  logic load_done;

  assign beat_take = init_valid_i && init_ready;
  assign load_done = upper_q && (beats_q == 6'(LoadBeats));

  always_comb begin
    idle_d = idle_q;
    if (swap_i) begin
      idle_d = init_start_i ? IdleLoading : IdleEmpty;
    end else if (init_start_i) begin
      idle_d = IdleLoading;
    end else if (idle_q == IdleLoading) begin
      if (load_done) begin
        idle_d = load_err_q ? IdleEmpty : IdleTable;
      end
    end
  end

  // copy-out: 32 beats on consecutive cycles after the handshake
  logic copy_q;
  logic [5:0] copy_beat_q;
  logic copy_take;

  assign copy_take = snap_valid_i && snap_room_i && !copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
      copy_beat_q <= '0;
    end else if (copy_take) begin
      copy_q <= 1'b1;
      copy_beat_q <= '0;
    end else if (copy_q) begin
      copy_q <= (copy_beat_q != 6'(SnapBeats - 1));
      copy_beat_q <= copy_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= IdleEmpty;
      beats_q <= '0;
      upper_q <= 1'b0;
      load_err_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
      if (init_start_i) begin
        beats_q <= '0;
        upper_q <= 1'b0;
        load_err_q <= 1'b0;
      end else if (idle_q == IdleLoading) begin
        upper_q <= beat_take;
        if (beat_take) begin
          beats_q <= beats_q + 1'b1;
          load_err_q <= load_err_q || init_beat_i.err;
        end
      end
    end
  end

  // the watched context in both banks
  logic active_valid_q;
  logic [StateW-1:0] active_q;
  logic active_valid_d;
  logic [StateW-1:0] active_d;
  logic after_write_valid;
  logic [StateW-1:0] after_write;
  logic idle_valid_q;
  logic [StateW-1:0] idle_state_q;
  logic watch_beat;
  logic [StateW-1:0] beat_state;

  assign watch_beat = beat_take && (beats_q[4:0] == watch_ctx_i[CtxW-1:4]);
  assign beat_state = init_beat_i.data[8*watch_ctx_i[3:0]+:StateW];

  // the writes of this cycle
  always_comb begin
    after_write_valid = active_valid_q;
    after_write = active_q;
    if (wr_i[1].valid && wr_i[1].addr == watch_ctx_i) begin
      after_write_valid = 1'b1;
      after_write = wr_i[1].state;
    end else if (wr_i[0].valid && wr_i[0].addr == watch_ctx_i) begin
      after_write_valid = 1'b1;
      after_write = wr_i[0].state;
    end
  end

  // a swap loads the idle bank and overrides the writes of its cycle
  always_comb begin
    active_valid_d = after_write_valid;
    active_d = after_write;
    if (swap_i) begin
      active_valid_d = idle_valid_q && (idle_q == IdleTable);
      active_d = idle_state_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q <= 1'b0;
      active_q <= '0;
      idle_valid_q <= 1'b0;
      idle_state_q <= '0;
    end else begin
      active_valid_q <= active_valid_d;
      active_q <= active_d;
      if (swap_i || init_start_i) begin
        idle_valid_q <= 1'b0;
      end else if (watch_beat) begin
        idle_valid_q <= 1'b1;
        idle_state_q <= beat_state;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      // every read port returns the last value written to the watched context
      for (int k = 0; k < 4; k++) begin
        if (rd_i[k].addr == watch_ctx_i && active_valid_q) begin
          assert (rd_state[k] == active_q);
        end
      end

      // idle bank state follows its priority table
      assert (idle_state == idle_q);

      // the copy: handshake, busy, beat order and the watched context's byte
      assert (snap_ready == (snap_room_i && !copy_q));
      assert (snap_busy == copy_q);
      assert (snap_beat_valid == copy_q);
      if (copy_q) begin
        assert (snap_beat.last == (copy_beat_q == 6'(SnapBeats - 1)));
        if (active_valid_q && copy_beat_q[4:0] == watch_ctx_i[CtxW-1:4]) begin
          assert (snap_beat.data[8*watch_ctx_i[3:0]+:8] == {1'b0, active_q});
        end
      end

      // auxiliary invariants: both banks, load progress
      if (active_valid_q) begin
        assert (u_ctx.u_active.states_q[watch_ctx_i] == active_q);
      end
      if (idle_valid_q) begin
        if (u_ctx.upper_q && u_ctx.group == watch_ctx_i[CtxW-1:3]) begin
          assert (u_ctx.upper_states_q[watch_ctx_i[2:0]] == idle_state_q);
        end else begin
          assert (u_ctx.u_idle.states_q[watch_ctx_i] == idle_state_q);
        end
      end
      if (idle_q == IdleLoading) begin
        assert (u_ctx.beat_q == beats_q[4:0]);
        assert (u_ctx.upper_q == upper_q);
        assert (u_ctx.load_err_q == load_err_q);
        assert (beats_q <= 6'(LoadBeats));
        assert (!upper_q || beats_q != '0);
        assert (beats_q != 6'(LoadBeats) || upper_q);
        if (beats_q > 6'(watch_ctx_i[CtxW-1:4])) begin
          assert (idle_valid_q);
        end
      end
      if (idle_q != IdleLoading) begin
        assert (!u_ctx.upper_q && !upper_q);
      end
      if (idle_q == IdleTable) begin
        assert (idle_valid_q);
      end
      assert (u_ctx.copy_q == copy_q);
      if (copy_q) begin
        assert (u_ctx.copy_beat_q == copy_beat_q[4:0]);
        assert (copy_beat_q < 6'(SnapBeats));
      end
    end
  end

  // reachability of the cases above
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      cover (swap_i && active_valid_q && wr_i[0].valid && wr_i[0].addr == watch_ctx_i);
      cover (copy_take && wr_i[1].valid && wr_i[1].addr == watch_ctx_i &&
             wr_i[1].state != active_q);
      cover (copy_q && copy_beat_q[4:0] == watch_ctx_i[CtxW-1:4] && idle_q == IdleLoading);
      cover (rd_i[0].addr == watch_ctx_i && active_valid_q && wr_i[0].valid &&
             wr_i[0].addr == watch_ctx_i && wr_i[0].state != active_q);
      cover (watch_beat && watch_ctx_i[3]);
    end
  end

endmodule
