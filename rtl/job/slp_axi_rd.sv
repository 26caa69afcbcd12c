module slp_axi_rd
  import slp_pkg::*;
#(
    parameter int unsigned BufDepth = 64,
    parameter int unsigned InfoDepth = 8,
    parameter int unsigned TrackDepth = 8,
    localparam int unsigned CreditW = $clog2(BufDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input slp_stream_cmd_t cmd_i,
    input logic cancel_i,
    input logic [SlotW-1:0] cancel_slot_i,
    output logic ar_req_o,
    output logic [AddrW-1:0] ar_addr_o,
    output logic [AxiLenW-1:0] ar_len_o,
    input logic ar_grant_i,
    input logic r_valid_i,
    input logic [AxiDataW-1:0] r_data_i,
    input logic r_err_i,
    input logic r_last_i,
    output logic err_o,
    output logic [SlotW-1:0] err_slot_o,
    input logic [31:0] now_i,
    input logic [31:0] timeout_i,
    output logic tmo_req_o,
    output logic [SlotW-1:0] tmo_slot_o,
    input logic tmo_ack_i,
    output slp_rd_beat_t beat_o,
    output logic valid_o,
    input logic ready_i,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned BeatAddrW = AddrW - 4;
  localparam int unsigned BeatsW = LenW - 3;
  localparam int unsigned DataCountW = $clog2(BufDepth + 1);
  localparam int unsigned InfoCountW = $clog2(InfoDepth + 1);
  localparam int unsigned BurstMax = (BufDepth < MaxBurstBeats) ? BufDepth : MaxBurstBeats;

  typedef struct packed {
    logic [BeatAddrW-1:0] beat_addr;
    logic [BeatsW-1:0] beats;
    logic [3:0] first_lane;
    logic [3:0] last_lane;
    logic empty;
    logic started;
    logic cancel;
    logic [SlotW-1:0] slot;
  } cmd_entry_t;

  // one issued burst, or a zero-beat entry for an empty last beat
  typedef struct packed {
    logic [4:0] beats;
    logic first;
    logic [3:0] first_lane;
    logic last;
    logic [3:0] last_lane;
  } burst_info_t;

  localparam int unsigned InfoW = $bits(burst_info_t);
  localparam int unsigned DataW = AxiDataW + 1;

  logic live_q;

  // command queue
  cmd_entry_t cmd_q[2];
  cmd_entry_t cmd_d[2];
  logic [1:0] cmd_valid_q;
  logic [1:0] cmd_valid_d;
  cmd_entry_t head;
  cmd_entry_t incoming;
  logic cmd_take;

  assign head = cmd_q[0];
  assign cmd_ready_o = live_q && (drain_i || !cmd_valid_q[1]);
  assign cmd_take = cmd_valid_i && cmd_ready_o && !drain_i;

  always_comb begin
    incoming.beat_addr = cmd_i.addr[AddrW-1:4];
    incoming.beats = BeatsW'(({1'b0, cmd_i.len} + (LenW + 1)'(cmd_i.addr[3:0]) + (LenW + 1)'(15)) >> 4);
    incoming.first_lane = cmd_i.addr[3:0];
    incoming.last_lane = cmd_i.addr[3:0] + cmd_i.len[3:0] - 4'd1;
    incoming.empty = (cmd_i.len == '0);
    incoming.started = 1'b0;
    incoming.cancel = 1'b0;
    incoming.slot = cmd_i.slot;
  end

  // burst split: at most 16 beats, no more than the buffer holds, and never across a 4 KB page
  logic [8:0] to_page;
  logic [4:0] limit;
  logic [4:0] split_beats;
  logic split_last;
  logic finish;
  logic pop_cmd;
  logic [CreditW-1:0] credit_q;
  logic info_ready;
  logic track_full;

  assign to_page = 9'd256 - {1'b0, head.beat_addr[7:0]};
  assign limit = (to_page >= 9'(BurstMax)) ? 5'(BurstMax) : to_page[4:0];
  assign split_beats = ((|head.beats[BeatsW-1:5]) || (head.beats[4:0] >= limit)) ?
      limit : head.beats[4:0];
  assign split_last = (head.beats == BeatsW'(split_beats));

  // the split of the head is registered to keep it out of the arbitration path, so it is
  // stale, and no burst is requested, in the cycle after the head changes
  logic split_valid_q;
  logic [4:0] burst_beats;
  logic burst_last;
  logic head_load;

  assign head_load = cmd_take && !cmd_valid_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      burst_beats <= '0;
      burst_last <= 1'b0;
    end else begin
      split_valid_q <= !(ar_grant_i || pop_cmd || head_load || drain_i);
      burst_beats <= split_beats;
      burst_last <= split_last;
    end
  end

  assign ar_req_o = live_q && !drain_i && split_valid_q && cmd_valid_q[0] && !head.empty &&
      !head.cancel && (credit_q >= CreditW'(burst_beats)) && info_ready && !track_full;
  assign ar_addr_o = {head.beat_addr, 4'h0};
  assign ar_len_o = AxiLenW'(burst_beats - 5'd1);

  // an empty or cancelled command ends with one empty last beat
  assign finish = live_q && !drain_i && cmd_valid_q[0] && (head.empty || head.cancel) && info_ready;
  assign pop_cmd = (ar_grant_i && burst_last) || finish;

  always_comb begin
    cmd_d = cmd_q;
    cmd_valid_d = cmd_valid_q;

    if (ar_grant_i) begin
      cmd_d[0].beat_addr = head.beat_addr + BeatAddrW'(burst_beats);
      cmd_d[0].beats = head.beats - BeatsW'(burst_beats);
      cmd_d[0].started = 1'b1;
    end

    if (pop_cmd) begin
      cmd_d[0] = cmd_q[1];
      cmd_valid_d[0] = cmd_valid_q[1];
      cmd_valid_d[1] = 1'b0;
    end

    if (cmd_take) begin
      if (!cmd_valid_d[0]) begin
        cmd_d[0] = incoming;
        cmd_valid_d[0] = 1'b1;
      end else begin
        cmd_d[1] = incoming;
        cmd_valid_d[1] = 1'b1;
      end
    end

    for (int unsigned i = 0; i < 2; i++) begin
      if (cancel_i && cmd_valid_d[i] && (cmd_d[i].slot == cancel_slot_i)) begin
        cmd_d[i].cancel = 1'b1;
      end
    end

    if (drain_i) begin
      cmd_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      cmd_q[0] <= '0;
      cmd_q[1] <= '0;
      cmd_valid_q <= '0;
    end else begin
      live_q <= 1'b1;
      cmd_q <= cmd_d;
      cmd_valid_q <= cmd_valid_d;
    end
  end

  // burst records in issue order
  burst_info_t info_push;
  burst_info_t info_head;
  logic info_valid;
  logic info_pop;
  logic [InfoCountW-1:0] info_count;

  always_comb begin
    info_push.beats = finish ? 5'd0 : burst_beats;
    info_push.first = !head.started;
    info_push.first_lane = head.first_lane;
    info_push.last = finish || burst_last;
    info_push.last_lane = head.last_lane;
  end

  slp_fifo #(
      .Width(InfoW),
      .Depth(InfoDepth)
  ) u_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (drain_i),
      .push_valid_i(ar_grant_i || finish),
      .push_ready_o(info_ready),
      .push_data_i (info_push),
      .pop_valid_o (info_valid),
      .pop_ready_i (info_pop),
      .pop_data_o  (info_head),
      .count_o     (info_count)
  );

  // in-flight bursts
  logic track_empty;
  logic unused_unexpired;
  logic [JobRing-1:0] unused_slots;

  slp_axi_track #(
      .Depth(TrackDepth)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (ar_grant_i),
      .push_slot_i   (head.slot),
      .pop_i         (r_valid_i && r_last_i),
      .now_i         (now_i),
      .timeout_i     (timeout_i),
      .full_o        (track_full),
      .empty_o       (track_empty),
      .head_slot_o   (err_slot_o),
      .slot_mask_o   (unused_slots),
      .unexpired_o   (unused_unexpired),
      .expired_o     (tmo_req_o),
      .expired_slot_o(tmo_slot_o),
      .expired_ack_i (tmo_ack_i)
  );

  // error once per burst, at its first error beat
  logic err_seen_q;

  assign err_o = r_valid_i && r_err_i && !err_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q <= 1'b0;
    end else if (r_valid_i) begin
      err_seen_q <= !r_last_i && (err_seen_q || r_err_i);
    end
  end

  // data buffer; R data is dropped while draining
  logic [DataW-1:0] data_head;
  logic data_valid;
  logic data_ready;
  logic data_pop;
  logic [DataCountW-1:0] data_count;

  slp_axi_fifo #(
      .Width(DataW),
      .Depth(BufDepth)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (drain_i),
      .push_valid_i(r_valid_i && !drain_i),
      .push_ready_o(data_ready),
      .push_data_i ({r_err_i, r_data_i}),
      .pop_valid_o (data_valid),
      .pop_ready_i (data_pop),
      .pop_data_o  (data_head),
      .count_o     (data_count)
  );

  // buffer credit, taken at issue and returned when a beat leaves the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(BufDepth);
    end else if (drain_i) begin
      credit_q <= CreditW'(BufDepth);
    end else begin
      credit_q <= credit_q - (ar_grant_i ? CreditW'(burst_beats) : '0) + CreditW'(data_pop);
    end
  end

  // packet beats
  logic [3:0] index_q;
  logic out_valid_q;
  slp_rd_beat_t out_q;
  slp_rd_beat_t out_d;
  logic empty_entry;
  logic entry_end;
  logic first_beat;
  logic last_beat;
  logic [3:0] lo_lane;
  logic [3:0] hi_lane;
  logic can_emit;
  logic out_load;

  assign empty_entry = (info_head.beats == 5'd0);
  assign entry_end = empty_entry || ({1'b0, index_q} == info_head.beats - 5'd1);
  assign first_beat = info_head.first && (index_q == '0);
  assign last_beat = info_head.last && entry_end;
  assign lo_lane = first_beat ? info_head.first_lane : 4'd0;
  assign hi_lane = last_beat ? info_head.last_lane : 4'd15;
  assign can_emit = info_valid && (empty_entry || data_valid);
  assign out_load = !drain_i && can_emit && (!out_valid_q || ready_i);
  assign data_pop = out_load && !empty_entry;
  assign info_pop = out_load && entry_end;

  always_comb begin
    out_d.data = empty_entry ? '0 : data_head[AxiDataW-1:0];
    out_d.lo = empty_entry ? 4'd0 : lo_lane;
    out_d.count = empty_entry ? 5'd0 : {1'b0, hi_lane} - {1'b0, lo_lane} + 5'd1;
    out_d.last = last_beat;
    out_d.err = !empty_entry && data_head[AxiDataW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (drain_i) begin
      index_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        index_q <= entry_end ? 4'd0 : index_q + 4'd1;
        out_q <= out_d;
        out_valid_q <= 1'b1;
      end else if (ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign beat_o  = out_q;
  assign valid_o = out_valid_q;

  assign idle_o  = !(|cmd_valid_q) && !info_valid && !data_valid && !out_valid_q && track_empty;

  `SLP_ASSERT(rd_grant_requested, ar_grant_i |-> ar_req_o)
  `SLP_ASSERT(rd_split_current,
              ar_req_o |-> (burst_beats == split_beats) && (burst_last == split_last))
  `SLP_ASSERT(rd_beat_has_burst, r_valid_i |-> !track_empty)
  `SLP_ASSERT(rd_beat_not_dropped, r_valid_i && !drain_i |-> data_ready)
  `SLP_ASSERT(rd_credit_covers_buffer, 32'(credit_q) + 32'(data_count) <= BufDepth)
  `SLP_ASSERT(rd_info_in_range, 32'(info_count) <= InfoDepth)
  `SLP_ASSERT(rd_beat_count,
              valid_o |-> (beat_o.count <= 5'd16) && (32'(beat_o.lo) + 32'(beat_o.count) <= 16))
  `SLP_ASSERT(rd_out_hold, valid_o && !ready_i && !drain_i |=> valid_o && $stable(beat_o))
  `SLP_ASSERT(rd_no_page_cross, ar_req_o |-> 32'(head.beat_addr[7:0]) + 32'(burst_beats) <= 256)
  `SLP_ASSERT_KNOWN(rd_valid_known, valid_o)

endmodule
