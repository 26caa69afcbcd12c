module slp_axi_wr_slice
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
    input slp_byte_beat_t beat_i,
    input logic valid_i,
    output logic ready_o,
    output logic aw_req_o,
    output logic [AddrW-1:0] aw_addr_o,
    output logic [AxiLenW-1:0] aw_len_o,
    input logic aw_grant_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,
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
  localparam int unsigned CountW = $clog2(BufDepth + 1);

  logic live_q;
  logic active_q;
  logic [SlotW-1:0] slot_q;
  logic [BeatAddrW-1:0] beat_addr_q;
  logic [3:0] lane_q;
  logic [AxiDataW-1:0] acc_q;
  logic [AxiStrbW-1:0] strb_q;
  logic [4:0] open_q;
  logic [BeatAddrW-1:0] open_start_q;
  logic tail_q;

  logic queue_full;
  logic [CountW-1:0] data_count;
  logic data_ready;
  logic [JobRing-1:0] issue_pending;
  logic issue_idle;
  logic unused_busy;

  logic take;
  logic cmd_take;
  logic [LenW-1:0] unused_len;
  logic tail_go;
  logic data_room;

  // a last beat can complete one beat and leave a partial one, so two entries of room are kept
  assign data_room = (32'(data_count) + 2 <= BufDepth);
  assign cmd_ready_o = live_q && (drain_i || !active_q);
  assign ready_o = live_q && (drain_i || (active_q && !tail_q && !queue_full && data_room));
  assign take = valid_i && ready_o && !drain_i;
  assign cmd_take = cmd_valid_i && cmd_ready_o && !drain_i;
  assign unused_len = cmd_i.len;
  assign tail_go = tail_q && !queue_full && !drain_i;

  // place the incoming bytes at the current lane
  logic [AxiDataW-1:0] rotated;
  logic [4:0] lane_sum;
  logic [AxiStrbW-1:0] cur_mask;
  logic [AxiStrbW-1:0] next_mask;
  logic [AxiDataW-1:0] merged;
  logic [AxiStrbW-1:0] merged_strb;
  logic beat_full;

  assign lane_sum  = {1'b0, lane_q} + beat_i.count;
  assign beat_full = lane_sum[4];

  always_comb begin
    logic [3:0] source;
    for (int unsigned i = 0; i < AxiStrbW; i++) begin
      source = 4'(i) - lane_q;
      rotated[8*i+:8] = beat_i.data[8*source+:8];
      cur_mask[i] = (4'(i) >= lane_q) && (5'(i) < lane_sum);
      next_mask[i] = (5'(i) + 5'd16 < lane_sum) && beat_full;
      merged[8*i+:8] = cur_mask[i] ? rotated[8*i+:8] : acc_q[8*i+:8];
    end
    merged_strb = strb_q | cur_mask;
  end

  // at most one beat leaves the packer per cycle
  logic emit;
  logic [AxiDataW-1:0] emit_data;
  logic [AxiStrbW-1:0] emit_strb;
  logic final_emit;
  logic tail_next;

  assign tail_next = take && beat_i.last && beat_full && (next_mask != '0);

  always_comb begin
    emit = 1'b0;
    emit_data = merged;
    emit_strb = merged_strb;
    final_emit = 1'b0;
    if (tail_go) begin
      emit = 1'b1;
      emit_data = acc_q;
      emit_strb = strb_q;
      final_emit = 1'b1;
    end else if (take && beat_full) begin
      emit = 1'b1;
      final_emit = beat_i.last && !tail_next;
    end else if (take && beat_i.last && (merged_strb != '0)) begin
      emit = 1'b1;
      final_emit = 1'b1;
    end
  end

  // bursts of packed beats
  logic [4:0] open_next;
  logic [BeatAddrW-1:0] open_start_next;
  logic close_run;
  logic close_idle;
  logic push_entry;

  always_comb begin
    open_next = open_q;
    open_start_next = open_start_q;
    if (emit) begin
      open_next = open_q + 5'd1;
      if (open_q == '0) begin
        open_start_next = beat_addr_q;
      end
    end
  end

  assign close_run  = emit && (final_emit || (open_next == 5'd16) || (beat_addr_q[7:0] == 8'hFF));
  assign close_idle = take && beat_i.last && !emit && (open_q != '0);
  assign push_entry = close_run || close_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      active_q <= 1'b0;
      slot_q <= '0;
      beat_addr_q <= '0;
      lane_q <= '0;
      acc_q <= '0;
      strb_q <= '0;
      open_q <= '0;
      open_start_q <= '0;
      tail_q <= 1'b0;
    end else if (drain_i) begin
      live_q   <= 1'b1;
      active_q <= 1'b0;
      strb_q   <= '0;
      open_q   <= '0;
      tail_q   <= 1'b0;
    end else begin
      live_q <= 1'b1;

      if (cmd_take) begin
        active_q <= 1'b1;
        slot_q <= cmd_i.slot;
        beat_addr_q <= cmd_i.addr[AddrW-1:4];
        lane_q <= cmd_i.addr[3:0];
        strb_q <= '0;
      end else if (tail_go) begin
        tail_q <= 1'b0;
        active_q <= 1'b0;
        strb_q <= '0;
        beat_addr_q <= beat_addr_q + BeatAddrW'(1);
      end else if (take) begin
        lane_q <= lane_sum[3:0];
        if (beat_full) begin
          acc_q <= rotated;
          strb_q <= next_mask;
          beat_addr_q <= beat_addr_q + BeatAddrW'(1);
        end else begin
          acc_q  <= merged;
          strb_q <= merged_strb;
        end
        if (beat_i.last) begin
          tail_q   <= tail_next;
          active_q <= tail_next;
          if (!tail_next) begin
            strb_q <= '0;
          end
        end
      end

      open_q <= push_entry ? 5'd0 : open_next;
      open_start_q <= open_start_next;
    end
  end

  logic [AxiDataW+AxiStrbW-1:0] data_head;

  slp_axi_wr_issue #(
      .DataW     (AxiDataW + AxiStrbW),
      .BufDepth  (BufDepth),
      .QueueDepth(QueueDepth),
      .TrackDepth(TrackDepth)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drain_i         (drain_i),
      .burst_push_i    (push_entry),
      .burst_start_i   (open_start_next),
      .burst_beats_i   (open_next),
      .burst_hdr_i     (1'b0),
      .burst_hdr_addr_i('0),
      .burst_slot_i    (slot_q),
      .burst_full_o    (queue_full),
      .data_push_i     (emit),
      .data_i          ({emit_strb, emit_data}),
      .data_ready_o    (data_ready),
      .data_count_o    (data_count),
      .aw_req_o        (aw_req_o),
      .aw_addr_o       (aw_addr_o),
      .aw_len_o        (aw_len_o),
      .aw_grant_i      (aw_grant_i),
      .w_data_o        (data_head),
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

  assign w_data_o = data_head[AxiDataW-1:0];
  assign w_strb_o = data_head[AxiDataW+:AxiStrbW];

  always_comb begin
    pending_o = issue_pending;
    if (((open_q != '0) || (strb_q != '0)) && (slot_q < SlotW'(JobRing))) begin
      pending_o[slot_q[$clog2(JobRing)-1:0]] = 1'b1;
    end
  end

  assign idle_o = (open_q == '0) && (strb_q == '0) && issue_idle;

  `SLP_ASSERT(slice_count_range, valid_i |-> beat_i.count <= 5'd16)
  `SLP_ASSERT(slice_emit_room, emit |-> data_ready)

endmodule
