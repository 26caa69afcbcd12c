module slp_axi_wr_issue
  import slp_pkg::*;
#(
    parameter  int unsigned DataW      = AxiDataW,
    parameter  int unsigned BufDepth   = 32,
    parameter  int unsigned QueueDepth = 4,
    parameter  int unsigned TrackDepth = 8,
    localparam int unsigned BeatAddrW  = AddrW - 4,
    localparam int unsigned CountW     = $clog2(BufDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic burst_push_i,
    input logic [BeatAddrW-1:0] burst_start_i,
    input logic [4:0] burst_beats_i,
    input logic burst_hdr_i,
    input logic [BeatAddrW-1:0] burst_hdr_addr_i,
    input logic [SlotW-1:0] burst_slot_i,
    output logic burst_full_o,
    input logic data_push_i,
    input logic [DataW-1:0] data_i,
    output logic data_ready_o,
    output logic [CountW-1:0] data_count_o,
    output logic aw_req_o,
    output logic [AddrW-1:0] aw_addr_o,
    output logic [AxiLenW-1:0] aw_len_o,
    input logic aw_grant_i,
    output logic [DataW-1:0] w_data_o,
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
    output logic busy_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  // a closed run of beats, optionally followed by a one-beat header burst
  typedef struct packed {
    logic [BeatAddrW-1:0] start;
    logic [4:0] beats;
    logic hdr;
    logic [BeatAddrW-1:0] hdr_addr;
    logic [SlotW-1:0] slot;
  } burst_t;

  localparam int unsigned EntryW = $bits(burst_t);

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // closed bursts waiting for their address
  burst_t entry;
  burst_t queue_head;
  burst_t queue_entry[QueueDepth];
  logic [QueueDepth-1:0] queue_entry_valid;
  logic queue_valid;
  logic queue_pop;
  logic part_q;
  logic data_part;
  logic track_full;
  logic track_empty;
  logic [JobRing-1:0] track_slots;
  logic track_unexpired;

  assign entry.start = burst_start_i;
  assign entry.beats = burst_beats_i;
  assign entry.hdr = burst_hdr_i;
  assign entry.hdr_addr = burst_hdr_addr_i;
  assign entry.slot = burst_slot_i;

  slp_axi_queue #(
      .Width(EntryW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (drain_i),
      .push_i       (burst_push_i && !drain_i),
      .push_data_i  (entry),
      .pop_i        (queue_pop),
      .head_o       (queue_head),
      .valid_o      (queue_valid),
      .full_o       (burst_full_o),
      .entry_o      (queue_entry),
      .entry_valid_o(queue_entry_valid)
  );

  // an entry with a header gives two bursts, the run first
  assign data_part = (queue_head.beats != '0) && !part_q;
  assign aw_req_o  = live_q && !drain_i && queue_valid && !track_full;
  assign aw_addr_o = {data_part ? queue_head.start : queue_head.hdr_addr, 4'h0};
  assign aw_len_o  = data_part ? AxiLenW'(queue_head.beats - 5'd1) : '0;
  assign queue_pop = aw_grant_i && !(data_part && queue_head.hdr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= 1'b0;
    end else if (drain_i) begin
      part_q <= 1'b0;
    end else if (aw_grant_i) begin
      part_q <= data_part && queue_head.hdr;
    end
  end

  // beats of issued bursts still owed to W
  logic [CountW-1:0] owed_q;
  logic [4:0] grant_beats;

  assign grant_beats = data_part ? queue_head.beats : 5'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (aw_grant_i ? CountW'(grant_beats) : '0) - CountW'(w_pop_i);
    end
  end

  // data in arrival order; unissued data is cleared only once the owed W beats are gone
  slp_axi_fifo #(
      .Width(DataW),
      .Depth(BufDepth)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (drain_i && (owed_q == '0)),
      .push_valid_i(data_push_i),
      .push_ready_o(data_ready_o),
      .push_data_i (data_i),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_pop_i),
      .pop_data_o  (w_data_o),
      .count_o     (data_count_o)
  );

  slp_axi_track #(
      .Depth(TrackDepth)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (aw_grant_i),
      .push_slot_i   (queue_head.slot),
      .pop_i         (b_valid_i),
      .now_i         (now_i),
      .timeout_i     (timeout_i),
      .full_o        (track_full),
      .empty_o       (track_empty),
      .head_slot_o   (b_slot_o),
      .slot_mask_o   (track_slots),
      .unexpired_o   (track_unexpired),
      .expired_o     (tmo_req_o),
      .expired_slot_o(tmo_slot_o),
      .expired_ack_i (tmo_ack_i)
  );

  // slots with a closed burst or a burst without its B
  always_comb begin
    pending_o = track_slots;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (queue_entry_valid[i] && (queue_entry[i].slot < SlotW'(JobRing))) begin
        pending_o[queue_entry[i].slot[$clog2(JobRing)-1:0]] = 1'b1;
      end
    end
  end

  // a burst reported by the bus timeout no longer keeps the stream busy
  assign busy_o = queue_valid || (data_count_o != '0) || (owed_q != '0) || track_unexpired;
  assign idle_o = !queue_valid && !w_valid_o && track_empty && (owed_q == '0);

  `SLP_ASSERT(issue_grant_requested, aw_grant_i |-> aw_req_o)
  `SLP_ASSERT(issue_data_buffered,
              aw_grant_i |-> 32'(data_count_o) >= 32'(owed_q) + 32'(grant_beats))
  `SLP_ASSERT(issue_pop_owed, w_pop_i |-> (owed_q != '0) && w_valid_o)
  `SLP_ASSERT(issue_b_outstanding, b_valid_i |-> !track_empty)
  `SLP_ASSERT(issue_push_room, burst_push_i && !drain_i |-> !burst_full_o)
  `SLP_ASSERT(issue_no_page_cross, aw_req_o |-> 32'(aw_addr_o[11:4]) + 32'(aw_len_o) <= 255)

endmodule
