module slp_axi_wr_snap
  import slp_pkg::*;
#(
    parameter int unsigned TrackDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input slp_stream_cmd_t cmd_i,
    input slp_snap_beat_t beat_i,
    input logic valid_i,
    output logic ready_o,
    output logic room_o,
    output logic snap_pending_o,
    output logic aw_req_o,
    output logic [AddrW-1:0] aw_addr_o,
    output logic [AxiLenW-1:0] aw_len_o,
    input logic aw_grant_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic w_valid_o,
    input logic w_pop_i,
    input logic b_valid_i,
    output logic [SlotW-1:0] b_slot_o,
    input logic [31:0] now_i,
    input logic [31:0] timeout_i,
    output logic tmo_req_o,
    output logic [SlotW-1:0] tmo_slot_o,
    input logic tmo_ack_i,
    output logic [JobRing-1:0] pending_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned BeatAddrW = AddrW - 4;
  localparam int unsigned HalfBeats = SnapBeats / 2;
  localparam int unsigned BeatW = $clog2(SnapBeats);
  localparam int unsigned CountW = $clog2(SnapBeats + 1);

  logic live_q;
  logic held_q;
  logic [BeatAddrW-1:0] base_q;
  logic [SlotW-1:0] slot_q;
  logic [BeatW-1:0] beat_q;

  logic queue_full;
  logic data_ready;
  logic [CountW-1:0] data_count;
  logic [JobRing-1:0] issue_pending;
  logic issue_busy;
  logic issue_idle;

  // the set buffer is free once the previous set has left on W
  assign room_o = live_q && !drain_i && !held_q && (data_count == '0);
  assign cmd_ready_o = live_q && (drain_i || !held_q);
  assign ready_o = live_q && (drain_i || (held_q && data_ready && !queue_full));

  logic cmd_take;
  logic take;
  logic half_end;
  logic set_end;

  assign cmd_take = cmd_valid_i && cmd_ready_o && !drain_i;
  assign take = valid_i && ready_o && !drain_i;
  assign half_end = take && (beat_q[BeatW-2:0] == '1);
  assign set_end = take && (beat_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      held_q <= 1'b0;
      base_q <= '0;
      slot_q <= '0;
      beat_q <= '0;
    end else if (drain_i) begin
      live_q <= 1'b1;
      held_q <= 1'b0;
      beat_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (cmd_take) begin
        held_q <= 1'b1;
        base_q <= cmd_i.addr[AddrW-1:4];
        slot_q <= cmd_i.slot;
        beat_q <= '0;
      end else if (take) begin
        beat_q <= beat_q + 1'b1;
        if (set_end) begin
          held_q <= 1'b0;
        end
      end
    end
  end

  // each half of the set closes as one 16-beat burst
  logic [BeatAddrW-1:0] half_start;

  assign half_start = base_q + (beat_q[BeatW-1] ? BeatAddrW'(HalfBeats) : '0);

  slp_axi_wr_issue #(
      .DataW     (AxiDataW),
      .BufDepth  (SnapBeats),
      .QueueDepth(2),
      .TrackDepth(TrackDepth)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drain_i         (drain_i),
      .burst_push_i    (half_end),
      .burst_start_i   (half_start),
      .burst_beats_i   (5'(HalfBeats)),
      .burst_hdr_i     (1'b0),
      .burst_hdr_addr_i('0),
      .burst_slot_i    (slot_q),
      .burst_full_o    (queue_full),
      .data_push_i     (take),
      .data_i          (beat_i.data),
      .data_ready_o    (data_ready),
      .data_count_o    (data_count),
      .aw_req_o        (aw_req_o),
      .aw_addr_o       (aw_addr_o),
      .aw_len_o        (aw_len_o),
      .aw_grant_i      (aw_grant_i),
      .w_data_o        (w_data_o),
      .w_valid_o       (w_valid_o),
      .w_pop_i         (w_pop_i),
      .b_valid_i       (b_valid_i),
      .b_slot_o        (b_slot_o),
      .now_i           (now_i),
      .timeout_i       (timeout_i),
      .tmo_req_o       (tmo_req_o),
      .tmo_slot_o      (tmo_slot_o),
      .tmo_ack_i       (tmo_ack_i),
      .pending_o       (issue_pending),
      .busy_o          (issue_busy),
      .idle_o          (issue_idle)
  );

  // the command counts from the cycle it is offered, which is the cycle the copy is taken
  assign snap_pending_o = cmd_valid_i || held_q || issue_busy;

  always_comb begin
    pending_o = issue_pending;
    if (held_q && (slot_q < SlotW'(JobRing))) begin
      pending_o[slot_q[$clog2(JobRing)-1:0]] = 1'b1;
    end
  end

  assign idle_o = !held_q && issue_idle;

  logic [LenW-1:0] unused_len;
  assign unused_len = cmd_i.len;

  `SLP_ASSERT(snap_cmd_aligned, cmd_take |-> cmd_i.addr[SavedAlignBits-1:0] == '0)
  `SLP_ASSERT(snap_cmd_length, cmd_take |-> cmd_i.len == LenW'(SnapBytes))
  `SLP_ASSERT(snap_last_beat, take |-> beat_i.last == (beat_q == '1))
  `SLP_ASSERT(snap_beat_not_stalled, valid_i && held_q |-> ready_o)

endmodule
