module slp_hevc_dec_rec
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic sb_valid_i,
    input slp_hevc_sb_t sb_i,
    input slp_rem_raw_t [15:0] sb_rem_i,
    input logic hdr_valid_i,
    input slp_rec_hdr_t hdr_i,
    input logic hdr_blk_id_i,
    input logic [1:0] busy_blk_i,
    output slp_rec_beat_t rec_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output logic done_valid_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output logic [5:0] used_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned CountW = $clog2(Depth + 1);

  // stage a: the decoded sub-block as it closed
  logic a_valid_q;
  logic a_sb_q;
  slp_hevc_sb_t a_q;
  slp_rem_raw_t [15:0] a_rem_q;
  logic a_hdr_q;
  slp_rec_hdr_t a_hdr_data_q;
  logic a_id_q;

  // stage v: magnitudes formed
  logic v_valid_q;
  logic v_sb_q;
  slp_hevc_sb_t v_q;
  logic [15:0][15:0] v_rem_q;
  logic [15:0] v_need_q;
  logic [15:0][3:0] v_order_q;
  logic v_hdr_q;
  slp_rec_hdr_t v_hdr_data_q;
  logic v_id_q;

  // stage b: signed levels by rank
  logic b_valid_q;
  logic b_sb_q;
  logic [15:0] b_sig_q;
  logic [1:0] b_scan_q;
  logic [15:0][15:0] b_level_q;
  logic b_hdr_q;
  slp_rec_hdr_t b_hdr_data_q;
  logic b_id_q;

  // stage c: beats in raster order, sent one per cycle
  logic c_valid_q;
  logic c_sb_q;
  logic [1:0][AxiDataW-1:0] c_beat_q;
  logic c_hdr_q;
  slp_rec_hdr_t c_hdr_data_q;
  logic c_id_q;
  logic [1:0] c_step_q;

  logic [15:0][15:0] level;
  logic range_err;
  logic [15:0][15:0] coef;
  logic [1:0][AxiDataW-1:0] beat;

  logic [15:0][15:0] rem_v;
  logic [15:0] need;
  logic [15:0][3:0] order;
  logic a_move;
  logic v_move;
  logic b_move;
  logic c_last;
  logic push_valid;
  logic push_ready;
  slp_rec_beat_t push_beat;
  logic [CountW-1:0] fifo_count;
  logic err_q;

  always_comb begin
    for (int j = 0; j < 16; j++) begin
      rem_v[j] = rem_value(a_rem_q[j].ones, a_rem_q[j].rice, a_rem_q[j].acc);
    end
  end

  // which coefficients have a remaining level, and its place in the list, formed in
  // stage a so that the range check of stage v, which raises the error event, is short
  always_comb begin
    logic in_range;
    logic first;
    need = '0;
    for (int k = 0; k < 16; k++) begin
      in_range = (5'(k) < a_q.sig_count);
      first = (k < 8) && (3'(k) == a_q.g2_rank);
      if (k < 8) begin
        need[k] = in_range && a_q.gt1[k] && (!first || a_q.gt2);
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
    logic [16:0] mag;
    logic [15:0][16:0] mags;
    logic parity;
    logic in_range;
    logic neg;
    logic first;

    parity = 1'b0;
    range_err = 1'b0;
    mags = '0;
    for (int k = 0; k < 16; k++) begin
      in_range = (5'(k) < v_q.sig_count);
      first = (k < 8) && (3'(k) == v_q.g2_rank);
      mag = 17'd1;
      if (k < 8) begin
        mag = mag + 17'(v_q.gt1[k]) + 17'(first && v_q.gt2);
      end
      if (v_need_q[k]) begin
        mag = mag + 17'(v_rem_q[v_order_q[k]]);
      end
      mags[k] = in_range ? mag : 17'd0;
      parity  = parity ^ (in_range && mag[0]);
    end
    for (int k = 0; k < 16; k++) begin
      in_range = (5'(k) < v_q.sig_count);
      neg = (v_q.hidden && 5'(k) + 5'd1 == v_q.sig_count) ? parity : v_q.sign[k];
      if (in_range && (mags[k] > 17'd32768 || (mags[k] == 17'd32768 && !neg))) begin
        range_err = 1'b1;
      end
      level[k] = neg ? 16'(-mags[k]) : mags[k][15:0];
    end
  end

  // levels by rank go to their positions, then to raster order
  always_comb begin
    logic [3:0] rank;
    logic [3:0] rast;
    coef = '0;
    for (int n = 0; n < 16; n++) begin
      rank = '0;
      for (int m = n + 1; m < 16; m++) begin
        rank = rank + 4'(b_sig_q[m]);
      end
      rast = raster4(b_scan_q, 4'(n));
      if (b_sig_q[n]) begin
        coef[rast] = b_level_q[rank];
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int m = 0; m < 8; m++) begin
        beat[h][16*m+:16] = coef[8*h+m];
      end
    end
  end

  // beat order: two coefficient beats, then the header when the block ends; the header
  // and done wait until every request of the block, dropped ones too, has its result
  always_comb begin
    push_valid = c_valid_q;
    if ((c_step_q == 2'd2 || !c_sb_q) && busy_blk_i[c_id_q]) begin
      push_valid = 1'b0;
    end
    push_beat = '0;
    c_last = 1'b0;
    case (c_step_q)
      2'd0: begin
        push_beat.data = c_sb_q ? c_beat_q[0] : AxiDataW'(c_hdr_data_q);
        push_beat.hdr = !c_sb_q;
        c_last = !c_sb_q;
      end
      2'd1: begin
        push_beat.data = c_beat_q[1];
        c_last = !c_hdr_q;
      end
      default: begin
        push_beat.data = AxiDataW'(c_hdr_data_q);
        push_beat.hdr = 1'b1;
        c_last = 1'b1;
      end
    endcase
    c_last = c_last && push_ready && push_valid;
  end

  assign b_move = b_valid_q && (!c_valid_q || (c_last && push_valid));
  assign v_move = v_valid_q && (!b_valid_q || b_move);
  assign a_move = a_valid_q && (!v_valid_q || v_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      v_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      c_step_q <= '0;
      err_q <= 1'b0;
      v_sb_q <= 1'b0;
      v_hdr_q <= 1'b0;
      a_sb_q <= 1'b0;
      a_hdr_q <= 1'b0;
      b_sb_q <= 1'b0;
      b_hdr_q <= 1'b0;
      c_sb_q <= 1'b0;
      c_hdr_q <= 1'b0;
    end else if (flush_i) begin
      a_valid_q <= 1'b0;
      v_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      c_step_q <= '0;
      err_q <= 1'b0;
    end else begin
      if (sb_valid_i || hdr_valid_i) begin
        a_valid_q <= 1'b1;
        a_sb_q <= sb_valid_i;
        a_hdr_q <= hdr_valid_i;
      end else if (a_move) begin
        a_valid_q <= 1'b0;
      end

      if (a_move) begin
        v_valid_q <= 1'b1;
        v_sb_q <= a_sb_q;
        v_hdr_q <= a_hdr_q;
      end else if (v_move) begin
        v_valid_q <= 1'b0;
      end

      // a level out of range is never written, and nothing after it
      if (v_move && v_sb_q && range_err) begin
        err_q <= 1'b1;
      end
      if (v_move && !(v_sb_q && range_err) && !err_q) begin
        b_valid_q <= 1'b1;
        b_sb_q <= v_sb_q;
        b_hdr_q <= v_hdr_q;
      end else if (b_move) begin
        b_valid_q <= 1'b0;
      end

      if (b_move) begin
        c_valid_q <= 1'b1;
        c_sb_q <= b_sb_q;
        c_hdr_q <= b_hdr_q;
        c_step_q <= '0;
      end else if (push_valid && push_ready) begin
        if (c_last) begin
          c_valid_q <= 1'b0;
        end
        c_step_q <= c_step_q + 2'd1;
      end
    end
  end

  // payload registers carry data only
  always_ff @(posedge clk_i) begin
    if (sb_valid_i || hdr_valid_i) begin
      a_q <= sb_i;
      a_id_q <= hdr_blk_id_i;
      a_rem_q <= sb_rem_i;
      a_hdr_data_q <= hdr_i;
    end
    if (a_move) begin
      v_q <= a_q;
      v_id_q <= a_id_q;
      v_rem_q <= rem_v;
      v_need_q <= need;
      v_order_q <= order;
      v_hdr_data_q <= a_hdr_data_q;
    end
    if (v_move) begin
      b_sig_q <= v_q.sig;
      b_id_q <= v_id_q;
      b_scan_q <= v_q.scan_idx;
      b_level_q <= level;
      b_hdr_data_q <= v_hdr_data_q;
    end
    if (b_move) begin
      c_beat_q <= beat;
      c_id_q <= b_id_q;
      c_hdr_data_q <= b_hdr_data_q;
    end
  end

  // The beats of a block whose header is in the queue were answered RspOk, so an abort keeps
  // them for the writer. The queue is empty at every job start, because a job starts only on an
  // idle engine.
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

  assign done_valid_o = push_valid && push_ready && push_beat.hdr;
  assign done_sb_count_o = c_hdr_data_q.sb_count;
  assign used_o = 6'(fifo_count) +
      6'd3 * (6'(a_valid_q) + 6'(v_valid_q) + 6'(b_valid_q) + 6'(c_valid_q));
  assign err_o.valid = v_move && v_sb_q && range_err && !err_q;
  assign err_o.code = ErrLevelRange;
  assign idle_o = !a_valid_q && !v_valid_q && !b_valid_q && !c_valid_q && (fifo_count == '0);

  `SLP_ASSERT(stage_a_free, (sb_valid_i || hdr_valid_i) |-> !a_valid_q || a_move)
  `SLP_ASSERT(push_never_blocked_long, c_valid_q && !push_ready |-> fifo_count == CountW'(Depth))

endmodule
