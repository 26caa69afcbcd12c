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
    input logic snapshot_i,
    input logic idle_reserve_i,
    input logic invalidate_i
);

  localparam int unsigned LoadBeats = NumCtx / StatesPerBeat;

  logic [3:0][StateW-1:0] rd_state;
  logic init_ready;
  slp_idle_e idle_state;

  slp_ctx u_ctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .swap_i        (swap_i),
      .rd_i          (rd_i),
      .rd_state_o    (rd_state),
      .wr_i          (wr_i),
      .init_start_i  (init_start_i),
      .init_beat_i   (init_beat_i),
      .init_valid_i  (init_valid_i),
      .init_ready_o  (init_ready),
      .snapshot_i    (snapshot_i),
      .idle_reserve_i(idle_reserve_i),
      .invalidate_i  (invalidate_i),
      .idle_state_o  (idle_state)
  );

  // start in reset, watched context held constant, no swap during a load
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
  logic snapshot_take;

  assign beat_take = init_valid_i && init_ready;
  assign load_done = upper_q && (beats_q == 6'(LoadBeats));
  assign snapshot_take = snapshot_i && !idle_reserve_i && !invalidate_i && !swap_i &&
      !init_start_i && (idle_q != IdleLoading);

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

  // the writes of this cycle, which a snapshot includes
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

  // a swap loads a table or snapshot and overrides the writes of its cycle
  always_comb begin
    active_valid_d = after_write_valid;
    active_d = after_write;
    if (swap_i) begin
      active_valid_d = idle_valid_q && (idle_q == IdleTable || idle_q == IdleSnapshot);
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
      if (swap_i || init_start_i || (invalidate_i && idle_q == IdleSnapshot)) begin
        idle_valid_q <= 1'b0;
      end else if (watch_beat) begin
        idle_valid_q <= 1'b1;
        idle_state_q <= beat_state;
      end else if (snapshot_take) begin
        idle_valid_q <= after_write_valid;
        idle_state_q <= after_write;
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
    end
  end

  // reachability of the cases above
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      cover (swap_i && idle_q == IdleSnapshot && idle_valid_q && idle_state_q != active_q);
      cover (snapshot_take && wr_i[1].valid && wr_i[1].addr == watch_ctx_i &&
             wr_i[1].state != active_q);
      cover (rd_i[0].addr == watch_ctx_i && active_valid_q && wr_i[0].valid &&
             wr_i[0].addr == watch_ctx_i && wr_i[0].state != active_q);
      cover (watch_beat && watch_ctx_i[3]);
    end
  end

endmodule
