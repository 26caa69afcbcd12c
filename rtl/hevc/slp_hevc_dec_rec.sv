module slp_hevc_dec_rec
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    input logic sub_block_valid_i,
    input slp_hevc_sb_t sub_block_i,
    input slp_rem_raw_t [15:0] sub_block_rem_i,
    input logic hdr_valid_i,
    input slp_rec_hdr_t hdr_i,
    input logic hdr_blk_id_i,
    input logic [1:0] busy_blk_i,
    input logic [LenW-1:0] room_i,
    output slp_rec_beat_t rec_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output logic done_valid_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output logic [5:0] used_o,
    output logic range_risk_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned CountW = $clog2(Depth + 1);

  // the decoded sub-block as it closed
  logic closed_valid_q;
  logic closed_has_sb_q;
  slp_hevc_sb_t closed_q;
  slp_rem_raw_t [15:0] closed_rem_q;
  logic closed_has_hdr_q;
  slp_rec_hdr_t closed_hdr_q;
  logic closed_blk_id_q;
  logic closed_kept_q;

  // remaining values formed
  logic value_valid_q;
  logic value_has_sb_q;
  slp_hevc_sb_t value_q;
  logic [15:0][15:0] value_rem_q;
  logic [15:0] value_need_q;
  logic [15:0][3:0] value_order_q;
  logic value_has_hdr_q;
  slp_rec_hdr_t value_hdr_q;
  logic value_blk_id_q;
  logic value_kept_q;

  // signed levels by rank
  logic level_valid_q;
  logic level_has_sb_q;
  logic [15:0] level_sig_q;
  logic [1:0] level_scan_q;
  logic [15:0][15:0] level_q;
  logic level_has_hdr_q;
  slp_rec_hdr_t level_hdr_q;
  logic level_blk_id_q;
  logic level_kept_q;

  // beats in raster order, sent one per cycle
  logic beat_valid_q;
  logic beat_has_sb_q;
  logic [1:0][AxiDataW-1:0] beat_q;
  logic beat_has_hdr_q;
  slp_rec_hdr_t beat_hdr_q;
  logic beat_blk_id_q;
  logic [1:0] beat_step_q;
  logic beat_kept_q;

  // done of the block whose header is the newest entry, one cycle after it is known
  logic done_q;
  logic done_late_q;
  logic [SbCountW-1:0] done_sb_count_q;
  logic close_done;
  logic check_done;
  logic no_room;

  logic [15:0][15:0] signed_level;
  logic range_err;
  logic [15:0][15:0] raster_coef;
  logic [1:0][AxiDataW-1:0] beat_data;

  logic [15:0][15:0] rem_values;
  logic [15:0] need;
  logic [15:0][3:0] order;
  logic closed_move;
  logic value_move;
  logic level_load;
  logic level_move;
  logic closed_valid_d;
  logic value_valid_d;
  logic level_valid_d;
  logic beat_valid_d;
  logic closed_kept_d;
  logic value_kept_d;
  logic level_kept_d;
  logic beat_kept_d;
  logic beat_last;
  logic push_valid;
  logic push_ready;
  slp_rec_beat_t push_beat;
  logic [CountW-1:0] fifo_count;
  logic err_q;

  always_comb begin
    for (int j = 0; j < 16; j++) begin
      rem_values[j] = rem_value(closed_rem_q[j].ones, closed_rem_q[j].rice, closed_rem_q[j].acc);
    end
  end

  // which coefficients have a remaining level, and its place in the list, formed in the
  // closed stage so that the range check of the value stage, which raises the error event,
  // is short
  always_comb begin
    logic in_range;
    logic first;
    need = '0;
    for (int k = 0; k < 16; k++) begin
      in_range = (5'(k) < closed_q.sig_count);
      first = (k < 8) && (3'(k) == closed_q.gt2_rank);
      if (k < 8) begin
        need[k] = in_range && closed_q.gt1[k] && (!first || closed_q.gt2);
      end else begin
        need[k] = in_range;
      end
    end
    for (int k = 0; k < 16; k++) begin
      order[k] = '0;
      for (int i = 0; i < k; i++) begin
        order[k] = order[k] + 4'(need[i]);
      end
    end
  end

  // levels: 1 + greater1 + greater2 + remaining, with the hidden sign from parity
  always_comb begin
    logic [16:0] magnitude;
    logic [15:0][16:0] magnitudes;
    logic parity;
    logic in_range;
    logic negative;
    logic first;

    parity = 1'b0;
    range_err = 1'b0;
    magnitudes = '0;
    for (int k = 0; k < 16; k++) begin
      in_range = (5'(k) < value_q.sig_count);
      first = (k < 8) && (3'(k) == value_q.gt2_rank);
      magnitude = 17'd1;
      if (k < 8) begin
        magnitude = magnitude + 17'(value_q.gt1[k]) + 17'(first && value_q.gt2);
      end
      if (value_need_q[k]) begin
        magnitude = magnitude + 17'(value_rem_q[value_order_q[k]]);
      end
      magnitudes[k] = in_range ? magnitude : 17'd0;
      parity = parity ^ (in_range && magnitude[0]);
    end
    for (int k = 0; k < 16; k++) begin
      in_range = (5'(k) < value_q.sig_count);
      negative = (value_q.hidden && 5'(k) + 5'd1 == value_q.sig_count) ? parity : value_q.sign[k];
      if (in_range &&
          (magnitudes[k] > 17'd32768 || (magnitudes[k] == 17'd32768 && !negative))) begin
        range_err = 1'b1;
      end
      signed_level[k] = negative ? 16'(-magnitudes[k]) : magnitudes[k][15:0];
    end
  end

  // levels by rank go to their positions, then to raster order
  always_comb begin
    logic [3:0] rank;
    logic [3:0] raster;
    raster_coef = '0;
    for (int n = 0; n < 16; n++) begin
      rank = '0;
      for (int m = n + 1; m < 16; m++) begin
        rank = rank + 4'(level_sig_q[m]);
      end
      raster = raster4(level_scan_q, 4'(n));
      if (level_sig_q[n]) begin
        raster_coef[raster] = level_q[rank];
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int m = 0; m < 8; m++) begin
        beat_data[h][16*m+:16] = raster_coef[8*h+m];
      end
    end
  end

  // beat order: two coefficient beats, then the header when the block ends; the header
  // waits until every request of the block, dropped ones too, has its result
  always_comb begin
    push_valid = beat_valid_q && (beat_kept_q || !abort_i);
    if ((beat_step_q == 2'd2 || !beat_has_sb_q) && busy_blk_i[beat_blk_id_q]) begin
      push_valid = 1'b0;
    end
    push_beat = '0;
    beat_last = 1'b0;
    case (beat_step_q)
      2'd0: begin
        push_beat.data = beat_has_sb_q ? beat_q[0] : AxiDataW'(beat_hdr_q);
        push_beat.hdr = !beat_has_sb_q;
        beat_last = !beat_has_sb_q;
      end
      2'd1: begin
        push_beat.data = beat_q[1];
        beat_last = !beat_has_hdr_q;
      end
      default: begin
        push_beat.data = AxiDataW'(beat_hdr_q);
        push_beat.hdr = 1'b1;
        beat_last = 1'b1;
      end
    endcase
    beat_last = beat_last && push_ready && push_valid;
  end

  assign level_move = level_valid_q && (!beat_valid_q || (beat_last && push_valid));
  assign value_move = value_valid_q && (!level_valid_q || level_move);
  assign closed_move = closed_valid_q && (!value_valid_q || value_move);

  // A level out of range is never written, and nothing after it. The records of a block whose
  // last sub-block was flagged are judged against the room left after its range check.
  assign no_room = value_has_hdr_q && value_q.range_risk && (room_i < block_record_bytes(
      value_hdr_q.sb_count
  ));
  assign level_load = value_move && !(value_has_sb_q && range_err) && !no_room && !err_q;

  // A block is done once no error of its own can follow: at the close of its last sub-block, or
  // after the range check of that sub-block when it may hold a level out of range. The walk
  // holds later bins while such a sub-block waits, so its header is the newest entry at the
  // done pulse, and every entry then held belongs to a done block.
  assign close_done = hdr_valid_i && !sub_block_i.range_risk;
  assign check_done = level_load && value_has_hdr_q && value_q.range_risk;
  assign done_valid_o = done_q && !abort_i;

  // An abort keeps the entries of done blocks, which the port answers after their capacity
  // check, and drops those of the open block.
  always_comb begin
    closed_valid_d = closed_valid_q;
    closed_kept_d  = closed_kept_q || done_valid_o;
    if (sub_block_valid_i || hdr_valid_i) begin
      closed_valid_d = 1'b1;
      closed_kept_d  = 1'b0;
    end else if (closed_move) begin
      closed_valid_d = 1'b0;
    end

    value_valid_d = value_valid_q;
    value_kept_d  = value_kept_q || done_valid_o;
    if (closed_move) begin
      value_valid_d = 1'b1;
      value_kept_d  = closed_kept_q || done_valid_o;
    end else if (value_move) begin
      value_valid_d = 1'b0;
    end

    level_valid_d = level_valid_q;
    level_kept_d  = level_kept_q || done_valid_o;
    if (level_load) begin
      level_valid_d = 1'b1;
      level_kept_d  = value_kept_q || done_valid_o;
    end else if (level_move) begin
      level_valid_d = 1'b0;
    end

    beat_valid_d = beat_valid_q;
    beat_kept_d  = beat_kept_q || done_valid_o;
    if (level_move) begin
      beat_valid_d = 1'b1;
      beat_kept_d  = level_kept_q || done_valid_o;
    end else if (beat_last) begin
      beat_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_valid_q <= 1'b0;
      value_valid_q <= 1'b0;
      level_valid_q <= 1'b0;
      beat_valid_q <= 1'b0;
      closed_kept_q <= 1'b0;
      value_kept_q <= 1'b0;
      level_kept_q <= 1'b0;
      beat_kept_q <= 1'b0;
      beat_step_q <= '0;
      err_q <= 1'b0;
      done_q <= 1'b0;
      done_late_q <= 1'b0;
      done_sb_count_q <= '0;
      value_has_sb_q <= 1'b0;
      value_has_hdr_q <= 1'b0;
      closed_has_sb_q <= 1'b0;
      closed_has_hdr_q <= 1'b0;
      level_has_sb_q <= 1'b0;
      level_has_hdr_q <= 1'b0;
      beat_has_sb_q <= 1'b0;
      beat_has_hdr_q <= 1'b0;
    end else if (flush_i) begin
      closed_valid_q <= 1'b0;
      value_valid_q <= 1'b0;
      level_valid_q <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_step_q <= '0;
      err_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      closed_valid_q <= closed_valid_d && (closed_kept_d || !abort_i);
      value_valid_q <= value_valid_d && (value_kept_d || !abort_i);
      level_valid_q <= level_valid_d && (level_kept_d || !abort_i);
      beat_valid_q <= beat_valid_d && (beat_kept_d || !abort_i);
      closed_kept_q <= closed_kept_d;
      value_kept_q <= value_kept_d;
      level_kept_q <= level_kept_d;
      beat_kept_q <= beat_kept_d;

      if (sub_block_valid_i || hdr_valid_i) begin
        closed_has_sb_q  <= sub_block_valid_i;
        closed_has_hdr_q <= hdr_valid_i;
      end
      if (closed_move) begin
        value_has_sb_q  <= closed_has_sb_q;
        value_has_hdr_q <= closed_has_hdr_q;
      end
      if (level_load) begin
        level_has_sb_q  <= value_has_sb_q;
        level_has_hdr_q <= value_has_hdr_q;
      end
      if (level_move) begin
        beat_has_sb_q  <= level_has_sb_q;
        beat_has_hdr_q <= level_has_hdr_q;
        beat_step_q    <= '0;
      end else if (push_valid && push_ready) begin
        beat_step_q <= beat_step_q + 2'd1;
      end

      if (abort_i) begin
        err_q <= 1'b0;
      end else if (value_move && ((value_has_sb_q && range_err) || no_room)) begin
        err_q <= 1'b1;
      end

      done_q <= (close_done || check_done) && !abort_i;
      done_late_q <= check_done;
      if (close_done) begin
        done_sb_count_q <= hdr_i.sb_count;
      end else if (check_done) begin
        done_sb_count_q <= value_hdr_q.sb_count;
      end
    end
  end

  // payload registers carry data only
  always_ff @(posedge clk_i) begin
    if (sub_block_valid_i || hdr_valid_i) begin
      closed_q <= sub_block_i;
      closed_blk_id_q <= hdr_blk_id_i;
      closed_rem_q <= sub_block_rem_i;
      closed_hdr_q <= hdr_i;
    end
    if (closed_move) begin
      value_q <= closed_q;
      value_blk_id_q <= closed_blk_id_q;
      value_rem_q <= rem_values;
      value_need_q <= need;
      value_order_q <= order;
      value_hdr_q <= closed_hdr_q;
    end
    if (value_move) begin
      level_sig_q <= value_q.sig;
      level_blk_id_q <= value_blk_id_q;
      level_scan_q <= value_q.scan_idx;
      level_q <= signed_level;
      level_hdr_q <= value_hdr_q;
    end
    if (level_move) begin
      beat_q <= beat_data;
      beat_blk_id_q <= level_blk_id_q;
      beat_hdr_q <= level_hdr_q;
    end
  end

  // An abort leaves the queue to drain, because the port answers a done block once its header
  // has passed the writer's capacity check. The queue is empty at every job start, because a
  // job starts only on an idle engine.
  slp_fifo #(
      .Width($bits(slp_rec_beat_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_beat),
      .pop_valid_o (rec_valid_o),
      .pop_ready_i (rec_ready_i),
      .pop_data_o  (rec_o),
      .count_o     (fifo_count)
  );

  assign done_sb_count_o = done_sb_count_q;
  assign used_o = 6'(fifo_count) +
      6'd3 * (6'(closed_valid_q) + 6'(value_valid_q) + 6'(level_valid_q) + 6'(beat_valid_q));
  assign err_o.valid = value_move && ((value_has_sb_q && range_err) || no_room) && !err_q &&
      !abort_i;
  assign range_risk_o = (closed_valid_q && closed_q.range_risk) ||
      (value_valid_q && value_q.range_risk);
  assign err_o.code = (value_has_sb_q && range_err) ? ErrLevelRange : ErrRecordOverflow;
  assign idle_o = !closed_valid_q && !value_valid_q && !level_valid_q && !beat_valid_q &&
      (fifo_count == '0);

  `SLP_ASSERT(closed_stage_free,
              (sub_block_valid_i || hdr_valid_i) |-> !closed_valid_q || closed_move)
  `SLP_ASSERT(push_never_blocked_long, beat_valid_q && !push_ready |-> fifo_count == CountW'(Depth))
  `SLP_ASSERT(range_error_flagged,
              value_valid_q && value_has_sb_q && range_err |-> value_q.range_risk)
  `SLP_ASSERT(no_close_while_flagged, sub_block_valid_i || hdr_valid_i |-> !range_risk_o)
  `SLP_ASSERT(
      done_header_newest,
      done_valid_o |-> (done_late_q ? (!closed_valid_q && !value_valid_q && level_valid_q && level_has_hdr_q) : (closed_valid_q && closed_has_hdr_q)))
  `SLP_ASSERT(kept_entries_in_range,
              value_valid_q && value_kept_q |-> !(value_has_sb_q && range_err))

endmodule
