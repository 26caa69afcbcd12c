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
    output logic w_valid_o,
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
    output logic hdr_done_o,
    output logic hdr_fits_o,
    output logic [JobRing-1:0] pending_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned BeatAddrW = AddrW - 4;
  localparam int unsigned CountW = $clog2(BufDepth + 1);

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
  logic data_ready;
  logic [CountW-1:0] unused_count;
  logic [JobRing-1:0] issue_pending;
  logic issue_idle;
  logic unused_busy;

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
  logic [4:0] entry_beats;
  logic [BeatAddrW-1:0] entry_hdr_addr;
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

  assign entry_beats = place_hdr ? open_q : open_next;
  assign entry_hdr_addr = block_start ? pos_q : hdr_pos_q;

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

  slp_axi_wr_issue #(
      .DataW     (AxiDataW),
      .BufDepth  (BufDepth),
      .QueueDepth(QueueDepth),
      .TrackDepth(TrackDepth)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drain_i         (drain_i),
      .burst_push_i    (push_entry),
      .burst_start_i   (open_start_next),
      .burst_beats_i   (entry_beats),
      .burst_hdr_i     (place_hdr),
      .burst_hdr_addr_i(entry_hdr_addr),
      .burst_slot_i    (slot_q),
      .burst_full_o    (queue_full),
      .data_push_i     (data_push),
      .data_i          (beat_i.data),
      .data_ready_o    (data_ready),
      .data_count_o    (unused_count),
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
      .busy_o          (unused_busy),
      .idle_o          (issue_idle)
  );

  // A header beat taken closes its block's capacity check, since the block's sub-block beats were
  // taken before it. The result is registered on its way to the syntax port.
  logic hdr_done_q;
  logic hdr_fits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_done_q <= 1'b0;
      hdr_fits_q <= 1'b0;
    end else begin
      hdr_done_q <= take && beat_i.hdr;
      hdr_fits_q <= place_hdr;
    end
  end

  // slots with buffered data or a burst without its B
  always_comb begin
    pending_o = issue_pending;
    if ((open_q != '0) && (slot_q < SlotW'(JobRing))) begin
      pending_o[slot_q[$clog2(JobRing)-1:0]] = 1'b1;
    end
  end

  assign bytes_o = bytes_q;
  assign overflow_o = overflow_q;
  assign hdr_done_o = hdr_done_q;
  assign hdr_fits_o = hdr_fits_q;
  assign idle_o = (open_q == '0) && issue_idle;

  `SLP_ASSERT(rec_run_length, open_q <= 5'd16)

endmodule
