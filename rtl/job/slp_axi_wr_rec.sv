module slp_axi_wr_rec
  import slp_pkg::*;
#(
    parameter int unsigned BufDepth   = 32,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned TrackDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input slp_stream_cmd_t cmd_i,
    input slp_rec_beat_t beat_i,
    input logic valid_i,
    output logic ready_o,
    input logic end_i,
    output logic aw_req_o,
    output logic [AddrW-1:0] aw_addr_o,
    output logic [AxiLenW-1:0] aw_len_o,
    input logic aw_grant_i,
    output logic [AxiDataW-1:0] w_data_o,
    input logic w_pop_i,
    input logic b_valid_i,
    output logic [SlotW-1:0] b_slot_o,
    input logic [31:0] now_i,
    input logic [31:0] timeout_i,
    output logic tmo_req_o,
    output logic [SlotW-1:0] tmo_slot_o,
    input logic tmo_ack_i,
    output logic [31:0] bytes_o,
    output logic overflow_o,
    output logic [JobRing-1:0] pending_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned BeatAddrW = AddrW - 4;
  localparam int unsigned CountW = $clog2(BufDepth + 1);
  localparam int unsigned OwedW = $clog2(BufDepth + 1);

  // a closed run of sub-block beats, optionally followed by the block header
  typedef struct packed {
    logic [BeatAddrW-1:0] start;
    logic [4:0] beats;
    logic hdr;
    logic [BeatAddrW-1:0] hdr_addr;
    logic [SlotW-1:0] slot;
  } rec_burst_t;

  localparam int unsigned EntryW = $bits(rec_burst_t);

  logic live_q;
  logic active_q;
  logic [SlotW-1:0] slot_q;
  logic [31:0] room_q;
  logic [31:0] bytes_q;
  logic overflow_q;
  logic in_block_q;
  logic [BeatAddrW-1:0] pos_q;
  logic [BeatAddrW-1:0] hdr_pos_q;
  logic [4:0] open_q;
  logic [BeatAddrW-1:0] open_start_q;
  logic end_pend_q;

  logic queue_full;
  logic queue_valid;
  rec_burst_t queue_head;
  rec_burst_t queue_entry[QueueDepth];
  logic [QueueDepth-1:0] queue_entry_valid;
  logic data_ready;
  logic data_valid;
  logic [CountW-1:0] data_count;
  logic [OwedW-1:0] owed_q;
  logic track_full;
  logic track_empty;
  logic [JobRing-1:0] track_slots;

  // a new command first closes the open run, and takes effect alone
  logic take;
  logic cmd_take;
  logic flush_req;

  assign cmd_ready_o = live_q && (drain_i || ((open_q == '0) && !end_pend_q));
  assign cmd_take = cmd_valid_i && cmd_ready_o && !drain_i;
  assign ready_o = live_q && (drain_i || (active_q && !cmd_valid_i && !end_pend_q &&
      !queue_full && data_ready));
  assign take = valid_i && ready_o && !drain_i;
  assign flush_req = end_i || end_pend_q || (cmd_valid_i && (open_q != '0));

  // placement of the accepted beat
  logic block_start;
  logic fits;
  logic drop;
  logic place_sub;
  logic place_hdr;
  logic [BeatAddrW-1:0] sub_addr;
  logic [4:0] open_next;
  logic [BeatAddrW-1:0] open_start_next;
  logic close_run;
  logic push_entry;
  rec_burst_t entry;
  logic data_push;

  assign block_start = !in_block_q;

  always_comb begin
    if (beat_i.hdr) begin
      fits = !block_start || (room_q >= 32'd16);
    end else if (block_start) begin
      fits = (room_q >= 32'd32);
    end else begin
      fits = (room_q >= 32'd16);
    end
  end

  assign drop = take && (overflow_q || !fits);
  assign place_sub = take && !drop && !beat_i.hdr;
  assign place_hdr = take && !drop && beat_i.hdr;
  assign data_push = place_sub || place_hdr;

  // sums from registers only, so an accepted beat just selects among them
  logic [BeatAddrW-1:0] pos_plus1;
  logic [BeatAddrW-1:0] pos_plus2;
  logic [31:0] room_less16;
  logic [31:0] room_less32;
  logic advance;
  logic two_slots;

  assign pos_plus1 = pos_q + BeatAddrW'(1);
  assign pos_plus2 = pos_q + BeatAddrW'(2);
  assign room_less16 = room_q - 32'd16;
  assign room_less32 = room_q - 32'd32;
  assign advance = place_sub || (place_hdr && block_start);
  assign two_slots = place_sub && block_start;

  // the header slot is reserved at a block's first beat, so its sub-blocks start one beat later
  assign sub_addr = block_start ? pos_plus1 : pos_q;

  always_comb begin
    open_next = open_q;
    open_start_next = open_start_q;
    if (place_sub) begin
      open_next = open_q + 5'd1;
      if (open_q == '0) begin
        open_start_next = sub_addr;
      end
    end
  end

  // runs close at 16 beats, before a 4 KB page, at the header, and on a flush
  assign close_run = place_sub && ((open_next == 5'd16) || (sub_addr[7:0] == 8'hFF));

  logic flush_now;
  assign flush_now = !place_hdr && !close_run && (open_next != '0) &&
      (flush_req || drop) && !queue_full;

  assign push_entry = place_hdr || close_run || flush_now;

  always_comb begin
    entry.start = open_start_next;
    entry.beats = place_hdr ? open_q : open_next;
    entry.hdr = place_hdr;
    entry.hdr_addr = block_start ? pos_q : hdr_pos_q;
    entry.slot = slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      active_q <= 1'b0;
      slot_q <= '0;
      room_q <= '0;
      overflow_q <= 1'b0;
      in_block_q <= 1'b0;
      pos_q <= '0;
      hdr_pos_q <= '0;
      open_q <= '0;
      open_start_q <= '0;
      end_pend_q <= 1'b0;
    end else if (drain_i) begin
      live_q <= 1'b1;
      active_q <= 1'b0;
      overflow_q <= 1'b0;
      in_block_q <= 1'b0;
      open_q <= '0;
      end_pend_q <= 1'b0;
    end else begin
      live_q <= 1'b1;

      if (cmd_take) begin
        active_q <= 1'b1;
        slot_q <= cmd_i.slot;
        room_q <= cmd_i.len;
        overflow_q <= 1'b0;
        in_block_q <= 1'b0;
        pos_q <= cmd_i.addr[AddrW-1:4];
      end else begin
        if (drop) begin
          overflow_q <= 1'b1;
        end
        if (advance) begin
          pos_q  <= two_slots ? pos_plus2 : pos_plus1;
          room_q <= two_slots ? room_less32 : room_less16;
        end
        if (place_sub && block_start) begin
          hdr_pos_q  <= pos_q;
          in_block_q <= 1'b1;
        end else if (place_hdr) begin
          in_block_q <= 1'b0;
        end
      end

      if (push_entry) begin
        open_q <= '0;
      end else begin
        open_q <= open_next;
      end
      open_start_q <= open_start_next;

      end_pend_q   <= (end_i || end_pend_q) && !push_entry && (open_next != '0);
    end
  end

  // byte count, one cycle behind the placement to keep the input out of its adder
  logic counted_q;
  logic counted_two_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      counted_two_q <= 1'b0;
      bytes_q <= '0;
    end else begin
      counted_q <= advance;
      counted_two_q <= two_slots;
      if (cmd_take || drain_i) begin
        bytes_q <= '0;
      end else if (counted_q) begin
        bytes_q <= bytes_q + (counted_two_q ? 32'd32 : 32'd16);
      end
    end
  end

  // closed runs waiting for their address
  logic part_q;
  logic data_part;
  logic queue_pop;

  slp_axi_queue #(
      .Width(EntryW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (drain_i),
      .push_i       (push_entry && !drain_i),
      .push_data_i  (entry),
      .pop_i        (queue_pop),
      .head_o       (queue_head),
      .valid_o      (queue_valid),
      .full_o       (queue_full),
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
  logic [4:0] grant_beats;
  assign grant_beats = data_part ? queue_head.beats : 5'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (aw_grant_i ? OwedW'(grant_beats) : '0) - OwedW'(w_pop_i);
    end
  end

  // data in arrival order; unissued data is cleared only once the owed W beats are gone
  logic [AxiDataW-1:0] data_head;

  slp_axi_fifo #(
      .Width(AxiDataW),
      .Depth(BufDepth)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (drain_i && (owed_q == '0)),
      .push_valid_i(data_push),
      .push_ready_o(data_ready),
      .push_data_i (beat_i.data),
      .pop_valid_o (data_valid),
      .pop_ready_i (w_pop_i),
      .pop_data_o  (data_head),
      .count_o     (data_count)
  );

  assign w_data_o = data_head;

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
      .expired_o     (tmo_req_o),
      .expired_slot_o(tmo_slot_o),
      .expired_ack_i (tmo_ack_i)
  );

  // slots with buffered data or a burst without its B
  always_comb begin
    pending_o = track_slots;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (queue_entry_valid[i] && (queue_entry[i].slot < SlotW'(JobRing))) begin
        pending_o[queue_entry[i].slot[$clog2(JobRing)-1:0]] = 1'b1;
      end
    end
    if ((open_q != '0) && (slot_q < SlotW'(JobRing))) begin
      pending_o[slot_q[$clog2(JobRing)-1:0]] = 1'b1;
    end
  end

  assign bytes_o = bytes_q;
  assign overflow_o = overflow_q;
  assign idle_o = (open_q == '0) && !queue_valid && !data_valid && track_empty && (owed_q == '0);

  `SLP_ASSERT(rec_grant_requested, aw_grant_i |-> aw_req_o)
  `SLP_ASSERT(rec_data_buffered, aw_grant_i |-> 32'(data_count) >= 32'(owed_q) + 32'(grant_beats))
  `SLP_ASSERT(rec_pop_owed, w_pop_i |-> (owed_q != '0) && data_valid)
  `SLP_ASSERT(rec_b_outstanding, b_valid_i |-> !track_empty)
  `SLP_ASSERT(rec_push_room, push_entry && !drain_i |-> !queue_full)
  `SLP_ASSERT(rec_run_length, open_q <= 5'd16)
  `SLP_ASSERT(rec_no_page_cross, aw_req_o |-> 32'(aw_addr_o[11:4]) + 32'(aw_len_o) <= 255)

endmodule
