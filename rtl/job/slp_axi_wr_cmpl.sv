module slp_axi_wr_cmpl
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input slp_stream_cmd_t cmd_i,
    input slp_cmpl_t cmpl_i,
    input logic cmpl_valid_i,
    output logic cmpl_ready_o,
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

  logic live_q;
  logic cmd_held_q;
  logic [AddrW-6:0] addr_q;
  logic [LenW+4:0] unused_cmd;
  logic [SlotW-1:0] slot_q;
  logic data_held_q;
  logic [2*AxiDataW-1:0] data_q;
  logic issued_q;
  logic beat_q;
  logic track_full;
  logic track_empty;
  logic unused_unexpired;
  logic [JobRing-1:0] track_slots;
  logic cmd_take;
  logic cmpl_take;

  assign cmd_ready_o = live_q && (drain_i || !cmd_held_q);
  assign cmpl_ready_o = live_q && (drain_i || (cmd_held_q && !data_held_q));
  assign cmd_take = cmd_valid_i && cmd_ready_o && !drain_i;
  assign cmpl_take = cmpl_valid_i && cmpl_ready_o && !drain_i;

  // the record is 32-byte aligned, so its two beats never cross a 4 KB page
  assign aw_req_o = live_q && !drain_i && cmd_held_q && data_held_q && !issued_q && !track_full;
  assign aw_addr_o = {addr_q, 5'h0};
  assign unused_cmd = {cmd_i.len, cmd_i.addr[4:0]};
  assign aw_len_o = AxiLenW'(CmplBeats - 1);
  assign w_data_o = beat_q ? data_q[AxiDataW+:AxiDataW] : data_q[AxiDataW-1:0];
  assign w_valid_o = data_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      cmd_held_q <= 1'b0;
      addr_q <= '0;
      slot_q <= '0;
      data_held_q <= 1'b0;
      data_q <= '0;
      issued_q <= 1'b0;
      beat_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (cmd_take) begin
        cmd_held_q <= 1'b1;
        addr_q <= cmd_i.addr[AddrW-1:5];
        slot_q <= cmd_i.slot;
      end
      if (cmpl_take) begin
        data_held_q <= 1'b1;
        data_q <= cmpl_i;
      end
      if (aw_grant_i) begin
        issued_q <= 1'b1;
      end
      if (w_pop_i) begin
        beat_q <= !beat_q;
      end

      // a record not yet issued is dropped by a drain, an issued one finishes
      if (b_valid_i || (drain_i && !issued_q)) begin
        cmd_held_q <= 1'b0;
        data_held_q <= 1'b0;
        issued_q <= 1'b0;
        beat_q <= 1'b0;
      end
    end
  end

  slp_axi_track #(
      .Depth(2)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (aw_grant_i),
      .push_slot_i   (slot_q),
      .pop_i         (b_valid_i),
      .now_i         (now_i),
      .timeout_i     (timeout_i),
      .full_o        (track_full),
      .empty_o       (track_empty),
      .head_slot_o   (b_slot_o),
      .slot_mask_o   (track_slots),
      .unexpired_o   (unused_unexpired),
      .expired_o     (tmo_req_o),
      .expired_slot_o(tmo_slot_o),
      .expired_ack_i (tmo_ack_i)
  );

  always_comb begin
    pending_o = track_slots;
    if (data_held_q && (slot_q < SlotW'(JobRing))) begin
      pending_o[slot_q[$clog2(JobRing)-1:0]] = 1'b1;
    end
  end

  assign idle_o = !cmd_held_q && !data_held_q && track_empty;

  `SLP_ASSERT(cmpl_grant_requested, aw_grant_i |-> aw_req_o)
  `SLP_ASSERT(cmpl_pop_issued, w_pop_i |-> issued_q && data_held_q)
  `SLP_ASSERT(cmpl_b_outstanding, b_valid_i |-> !track_empty && issued_q)

endmodule
