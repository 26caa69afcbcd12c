module slp_ctx_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic swap_i,
    input slp_ctx_rd_t [3:0] rd_i,
    input logic [3:0][StateW-1:0] rd_state_o,
    input slp_ctx_wr_t [1:0] wr_i,
    input logic init_start_i,
    input slp_rd_beat_t init_beat_i,
    input logic init_valid_i,
    input logic init_ready_o,
    input slp_idle_e idle_state_o,
    input logic snap_valid_i,
    input logic snap_ready_o,
    input logic snap_busy_o,
    input logic snap_room_i,
    input slp_snap_beat_t snap_beat_o,
    input logic snap_beat_valid_o,
    input logic snap_beat_ready_i
);

  localparam int unsigned LoadBeats = NumCtx / StatesPerBeat;

  // expected idle bank state and load progress
  slp_idle_e idle_q;
  slp_idle_e idle_d;
  int unsigned beats_q;
  logic upper_q;
  logic load_err_q;
  logic beat_take;
  logic load_done;

  assign beat_take = init_valid_i && init_ready_o;
  assign load_done = upper_q && (beats_q == LoadBeats);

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= IdleEmpty;
      beats_q <= 0;
      upper_q <= 1'b0;
      load_err_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
      if (init_start_i) begin
        beats_q <= 0;
        upper_q <= 1'b0;
        load_err_q <= 1'b0;
      end else if (idle_q == IdleLoading) begin
        upper_q <= beat_take;
        if (beat_take) begin
          beats_q <= beats_q + 1;
          load_err_q <= load_err_q || init_beat_i.err;
        end
      end
    end
  end

  // both banks, with the writes of this cycle
  logic [StateW-1:0] active_q[NumCtx];
  logic [NumCtx-1:0] active_valid_q;
  logic [StateW-1:0] idle_bank_q[NumCtx];
  logic [NumCtx-1:0] idle_valid_q;
  logic [StateW-1:0] after_write[NumCtx];
  logic [NumCtx-1:0] after_write_valid;

  always_comb begin
    for (int e = 0; e < NumCtx; e++) begin
      after_write[e] = active_q[e];
      after_write_valid[e] = active_valid_q[e];
    end
    if (wr_i[0].valid) begin
      after_write[wr_i[0].addr] = wr_i[0].state;
      after_write_valid[wr_i[0].addr] = 1'b1;
    end
    if (wr_i[1].valid) begin
      after_write[wr_i[1].addr] = wr_i[1].state;
      after_write_valid[wr_i[1].addr] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q <= '0;
      idle_valid_q   <= '0;
    end else begin
      // a swap loads the idle bank and overrides the writes of its cycle
      for (int e = 0; e < NumCtx; e++) begin
        if (swap_i) begin
          active_q[e] <= idle_bank_q[e];
          active_valid_q[e] <= idle_valid_q[e] && (idle_q == IdleTable);
        end else begin
          active_q[e] <= after_write[e];
          active_valid_q[e] <= after_write_valid[e];
        end
      end

      if (swap_i || init_start_i) begin
        idle_valid_q <= '0;
      end else if (beat_take) begin
        for (int i = 0; i < StatesPerBeat; i++) begin
          idle_bank_q[StatesPerBeat*(beats_q%LoadBeats)+i]  <= init_beat_i.data[8*i+:StateW];
          idle_valid_q[StatesPerBeat*(beats_q%LoadBeats)+i] <= 1'b1;
        end
      end
    end
  end

  // copy-out: the set as the active bank holds it after the handshake, one row a beat
  logic [StateW-1:0] copy_set_q[NumCtx];
  logic [NumCtx-1:0] copy_valid_q;
  logic copy_q;
  int unsigned copy_beat_q;
  logic copy_take;

  assign copy_take = snap_valid_i && snap_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
      copy_beat_q <= 0;
      copy_valid_q <= '0;
    end else if (copy_take) begin
      copy_q <= 1'b1;
      copy_beat_q <= 0;
      for (int e = 0; e < NumCtx; e++) begin
        copy_set_q[e] <= after_write[e];
      end
      copy_valid_q <= after_write_valid;
    end else if (snap_beat_valid_o && snap_beat_ready_i) begin
      copy_q <= (copy_beat_q != SnapBeats - 1);
      copy_beat_q <= copy_beat_q + 1;
    end
  end

  copy_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_ready_o == (snap_room_i && !copy_q))
  else $error("%m: copy_ready_rule");

  copy_busy_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snap_busy_o == copy_q && snap_beat_valid_o == copy_q)
  else $error("%m: copy_busy_rule");

  copy_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   copy_q |-> snap_beat_o.last == (copy_beat_q == SnapBeats - 1))
  else $error("%m: copy_last_beat");

  for (genvar b = 0; b < StatesPerBeat; b++) begin : g_copy
    copy_byte :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     copy_q && copy_valid_q[StatesPerBeat*copy_beat_q+b] |->
                     snap_beat_o.data[8*b+:8] == {1'b0, copy_set_q[StatesPerBeat*copy_beat_q+b]})
    else $error("%m: copy_byte");
  end

  // every read port returns the last value written to its context in the active bank
  for (genvar k = 0; k < 4; k++) begin : g_read
    read_last_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     active_valid_q[rd_i[k].addr] |-> rd_state_o[k] == active_q[rd_i[k].addr])
    else $error("%m: read_last_written");
  end

  // the idle bank state follows its priority table
  idle_state_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_state_o == idle_q)
  else $error("%m: idle_state_expected");

  // contract the proof assumes
  no_swap_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(swap_i && idle_q == IdleLoading))
  else $error("%m: no_swap_in_load");

endmodule

`ifndef SLP_GATES
bind slp_ctx slp_ctx_props u_ctx_props (.*);
`endif
