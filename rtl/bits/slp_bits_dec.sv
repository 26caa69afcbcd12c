module slp_bits_dec
  import slp_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            job_start_i,
    input  slp_job_cfg_t                    job_cfg_i,
    input  logic                            abort_i,
    input  slp_rd_beat_t                    slice_beat_i,
    input  logic                            slice_valid_i,
    output logic                            slice_ready_o,
    output logic         [     WindowW-1:0] win_bits_o,
    output logic         [WindowCountW-1:0] win_count_o,
    output logic                            win_final_o,
    input  logic         [       TakeW-1:0] win_take_i,
    output logic         [             2:0] win_bitpos_o,
    input  logic                            trail_check_i,
    output logic                            trail_done_o,
    output slp_err_ev_t                     err_o,
    output logic         [            31:0] byte_pos_o,
    output logic         [            31:0] stream_bytes_o,
    output logic                            starved_o,
    output logic                            idle_o
);

  `include "slp_assert.svh"

  // the store keeps a full window after the largest take
  localparam int unsigned StoreW = WindowW + TakeMax;
  localparam int unsigned FeedBytes = 4;
  localparam int unsigned FeedW = 8 * FeedBytes;
  localparam int unsigned StageBytes = 2 * FeedBytes;
  localparam int unsigned TagN = StoreW / 8;
  localparam int unsigned HoldW = $clog2(BeatBytes + 1);
  localparam int unsigned FeedCountW = $clog2(FeedBytes + 1);
  localparam int unsigned StageCountW = $clog2(StageBytes + 1);
  localparam int unsigned StagePtrW = $clog2(StageBytes);
  localparam int unsigned TrailW = 24;
  localparam int unsigned PosLowW = 5;

  // packet state
  logic own_wait_q;
  logic own_live_q;
  logic own_done_q;

  // beat remainder and payload stage
  logic [BeatBytes-1:0][7:0] hold_q;
  logic [HoldW-1:0] hold_count_q;
  logic [1:0] zeros_q;
  logic ep_pending_q;
  logic [StageBytes-1:0][7:0] stage_q;
  logic [StageBytes-1:0] stage_tag_q;
  logic [StageCountW-1:0] stage_count_q;
  logic [StagePtrW-1:0] stage_wr_q;
  logic [StagePtrW-1:0] stage_rd_q;

  // window
  logic [StoreW-1:0] store_q;
  logic last_bit_q;
  logic [WindowCountW-1:0] count_q;
  logic [2:0] bitpos_q;
  logic [TagN-1:0] tag_q;
  logic [31:0] byte_pos_q;
  logic [31-PosLowW:0] pos_high_inc_q;

  // trailing check
  logic trail_q;
  logic trail_first_q;
  logic trail_apply_q;
  logic trail_bad_q;
  logic [TakeW-1:0] trail_take_q;
  logic trail_fail_q;
  logic trail_pass_q;
  logic trail_done_q;
  logic err_q;

  logic own_pending;
  logic clear;
  logic beat_take;

  logic [FeedCountW-1:0] room;
  logic [FeedCountW-1:0] insert;
  logic feed_open;
  logic [HoldW:0] avail;
  logic [FeedCountW-1:0] feed_count;
  logic [FeedBytes-1:0][7:0] beat_bytes;
  logic [FeedBytes-1:0][7:0] feed;
  logic [HoldW-1:0] beat_used;
  logic [BeatBytes-1:0][7:0] hold_d;
  logic [HoldW-1:0] hold_count_d;
  logic [1:0] zeros_d;
  logic ep_pending_d;
  logic [FeedBytes-1:0][7:0] pay;
  logic [FeedBytes-1:0] pay_tag;
  logic [FeedCountW-1:0] pay_count;

  logic [FeedBytes-1:0][7:0] ins_bytes;
  logic [FeedBytes-1:0] ins_tag;
  logic [StoreW-1:0] placed;
  logic [StoreW-1:0] stretched;
  logic [StoreW:0] shifted;
  logic [3:0] tag_base;
  logic [TagN-1:0] tag_new;
  logic [TakeW-1:0] take;
  logic [TakeW:0] take_end;
  logic [1:0] tag_step;
  logic [1:0] touched;
  logic first_touched;
  logic [3:0][2:0] pos_inc;
  logic [PosLowW:0] pos_low;

  logic [2:0] align;
  logic [TrailW-1:0] trail_top;
  logic [15:0] trail_lead;
  logic [6:0] align_mask;
  logic nz_align;
  logic nz_first;
  logic nz_second;
  logic stop_zero;
  logic trail_eval;
  logic trail_pass;
  logic [TakeW-1:0] trail_take;

  assign clear = job_start_i || abort_i;
  assign own_pending = own_wait_q || own_live_q;

  // stage to window, as many bytes as the store has room for
  // the feed opens on the registered stage level rather than the level after this cycle's
  // insert, which keeps the room logic off the feed path and still refills three bytes a
  // cycle.
  assign room = (count_q <= WindowCountW'(StoreW - FeedW)) ? FeedCountW'(FeedBytes) :
      FeedCountW'((WindowCountW'(StoreW) - count_q) >> 3);
  assign insert = (stage_count_q < StageCountW'(room)) ? FeedCountW'(stage_count_q) : room;
  assign feed_open = !abort_i && (stage_count_q <= StageCountW'(FeedBytes));

  // beat to stage, the hold first
  assign slice_ready_o = own_pending && !abort_i && ((hold_count_q == '0) ||
      (feed_open && (hold_count_q <= HoldW'(FeedBytes))));
  assign beat_take = slice_valid_i && slice_ready_o;

  assign avail = (HoldW + 1)'(hold_count_q) + (beat_take ? (HoldW + 1)'(slice_beat_i.count) : '0);
  assign feed_count = !feed_open ? '0 :
      ((avail < (HoldW + 1)'(FeedBytes)) ? FeedCountW'(avail) : FeedCountW'(FeedBytes));

  for (genvar m = 0; m < FeedBytes; m++) begin : g_beat_byte
    logic [3:0] lane;
    assign lane = slice_beat_i.lo + 4'(m);
    assign beat_bytes[m] = slice_beat_i.data[8*lane+:8];
  end

  for (genvar j = 0; j < FeedBytes; j++) begin : g_feed
    logic [1:0] from_beat;
    assign from_beat = 2'(HoldW'(j) - hold_count_q);
    assign feed[j]   = (HoldW'(j) < hold_count_q) ? hold_q[j] : beat_bytes[from_beat];
  end

  assign beat_used = HoldW'(feed_count) - hold_count_q;

  always_comb begin
    hold_d = hold_q >> (8 * feed_count);
    hold_count_d = hold_count_q - HoldW'(feed_count);
    if (beat_take) begin
      hold_d = slice_beat_i.data >> (8 * (HoldW'(slice_beat_i.lo) + beat_used));
      hold_count_d = HoldW'(slice_beat_i.count) - beat_used;
    end
    if (clear) begin
      hold_count_d = '0;
    end
  end

  // emulation-prevention removal
  always_comb begin
    logic [1:0] zeros;
    logic prev_ep;
    zeros = zeros_q;
    prev_ep = ep_pending_q;
    pay = '0;
    pay_tag = '0;
    pay_count = '0;
    for (int i = 0; i < FeedBytes; i++) begin
      if (FeedCountW'(i) < feed_count) begin
        if (zeros == 2'd2 && feed[i] == 8'h03) begin
          zeros   = 2'd0;
          prev_ep = 1'b1;
        end else begin
          pay[pay_count[1:0]] = feed[i];
          pay_tag[pay_count[1:0]] = prev_ep;
          pay_count = pay_count + 1'b1;
          prev_ep = 1'b0;
          if (feed[i] != 8'h00) begin
            zeros = 2'd0;
          end else if (zeros != 2'd2) begin
            zeros = zeros + 1'b1;
          end
        end
      end
    end
    zeros_d = zeros;
    ep_pending_d = prev_ep;
  end

  always_ff @(posedge clk_i) begin
    hold_q <= hold_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
      zeros_q <= '0;
      ep_pending_q <= 1'b0;
      stage_count_q <= '0;
      stage_wr_q <= '0;
      stage_rd_q <= '0;
    end else if (clear) begin
      hold_count_q <= '0;
      stage_count_q <= '0;
      stage_wr_q <= '0;
      stage_rd_q <= '0;
      if (job_start_i) begin
        zeros_q <= (job_cfg_i.zero_prefix > 2'd2) ? 2'd2 : job_cfg_i.zero_prefix;
        ep_pending_q <= 1'b0;
      end
    end else begin
      hold_count_q <= hold_count_d;
      zeros_q <= zeros_d;
      ep_pending_q <= ep_pending_d;
      stage_count_q <= stage_count_q - StageCountW'(insert) + StageCountW'(pay_count);
      stage_wr_q <= stage_wr_q + StagePtrW'(pay_count);
      stage_rd_q <= stage_rd_q + StagePtrW'(insert);
    end
  end

  // stage ring, written at the registered write pointer
  for (genvar k = 0; k < StageBytes; k++) begin : g_stage
    logic [StagePtrW-1:0] slot;
    assign slot = StagePtrW'(k) - stage_wr_q;

    always_ff @(posedge clk_i) begin
      if (FeedCountW'(slot) < pay_count) begin
        stage_q[k] <= pay[slot[1:0]];
        stage_tag_q[k] <= pay_tag[slot[1:0]];
      end
    end
  end

  // append behind the valid bits, tags on payload byte boundaries
  for (genvar j = 0; j < FeedBytes; j++) begin : g_insert
    logic [StagePtrW-1:0] slot;
    assign slot = stage_rd_q + StagePtrW'(j);
    assign ins_bytes[j] = (FeedCountW'(j) < insert) ? stage_q[slot] : 8'h00;
    assign ins_tag[j] = (FeedCountW'(j) < insert) && stage_tag_q[slot];
  end

  assign placed = {ins_bytes[0], ins_bytes[1], ins_bytes[2], ins_bytes[3], (StoreW - FeedW)'(0)} >>
      count_q;
  assign stretched = store_q | placed;
  assign tag_base = 4'((8'(bitpos_q) + 8'(count_q)) >> 3);
  assign tag_new = tag_q | (TagN'(ins_tag) << tag_base);

  // trailing check
  // one cycle finds the bits to take (up to the byte boundary and two whole bytes) and the
  // next takes them from a register, which keeps this logic off the take path.
  assign align = 3'd0 - bitpos_q;
  assign trail_top = store_q[StoreW-1-:TrailW];
  assign trail_lead = 16'((trail_top << align) >> 8);
  assign align_mask = ~(7'h7F >> align);
  assign nz_align = |(trail_top[TrailW-1-:7] & align_mask);
  assign nz_first = |trail_lead[15:8];
  assign nz_second = |trail_lead[7:0];

  // At the first evaluation the last bit taken is the engine's last, the rbsp_stop_one_bit. A
  // zero fails the check at the stop bit's own byte, taking the alignment bits as a bad
  // alignment bit does.
  assign stop_zero = trail_first_q && !last_bit_q;

  always_comb begin
    if (stop_zero || nz_align) begin
      trail_take = TakeW'(align);
    end else if (nz_first) begin
      trail_take = TakeW'(align) + TakeW'(8);
    end else if (nz_second || (count_q > WindowCountW'(align) + WindowCountW'(16))) begin
      trail_take = TakeW'(align) + TakeW'(16);
    end else begin
      trail_take = TakeW'(count_q);
    end
  end

  // a take still landing from the terminate bin postpones the evaluation a cycle
  assign trail_eval = trail_q && !trail_apply_q && !abort_i && (win_take_i == '0);
  assign trail_pass = trail_eval && !stop_zero && (count_q == '0) && own_done_q &&
      (hold_count_q == '0) && (stage_count_q == '0);

  // take, the late input
  // win_take_i reaches only the final shift and a few small counters; the refill above is
  // computed from registers and never waits for it.
  assign take = trail_apply_q ? trail_take_q : win_take_i;
  assign take_end = (TakeW + 1)'(bitpos_q) + (TakeW + 1)'(take);
  assign tag_step = take_end[4:3];

  // one bit above the store keeps the last bit taken
  assign shifted = {last_bit_q, stretched} << take;

  // stored bytes reached by the take, each with its removed 0x03 in front
  assign first_touched = (bitpos_q != 3'd0);
  assign touched = 2'((take_end + (TakeW + 1)'(7)) >> 3) - 2'(first_touched);
  assign pos_inc[0] = 3'd0;
  for (genvar u = 1; u < 4; u++) begin : g_pos_inc
    assign pos_inc[u] = pos_inc[u-1] + 3'd1 + 3'(tag_q[32'(first_touched)+u-1]);
  end

  // a short add on the low bits, whose carry selects the high bits incremented in
  // advance. The increment is kept in its own register so that synthesis cannot fold the
  // two back into one long carry chain behind the take.
  assign pos_low = (PosLowW + 1)'(byte_pos_q[PosLowW-1:0]) + (PosLowW + 1)'(pos_inc[touched]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
      last_bit_q <= 1'b0;
      count_q <= '0;
      tag_q <= '0;
      bitpos_q <= '0;
      byte_pos_q <= '0;
      pos_high_inc_q <= 1;
    end else if (clear) begin
      store_q <= '0;
      last_bit_q <= 1'b0;
      count_q <= '0;
      tag_q <= '0;
      if (job_start_i) begin
        bitpos_q <= '0;
        byte_pos_q <= '0;
        pos_high_inc_q <= 1;
      end
    end else begin
      store_q <= shifted[StoreW-1:0];
      last_bit_q <= shifted[StoreW];
      count_q <= count_q + WindowCountW'({insert, 3'b000}) - WindowCountW'(take);
      tag_q <= tag_new >> tag_step;
      bitpos_q <= bitpos_q + take[2:0];
      byte_pos_q <= {
        pos_low[PosLowW] ? pos_high_inc_q : byte_pos_q[31:PosLowW], pos_low[PosLowW-1:0]
      };
      if (pos_low[PosLowW]) begin
        pos_high_inc_q <= pos_high_inc_q + 1'b1;
      end
    end
  end

  // packet sequencing
  // the job unit withholds the rest of an aborted job's packet, so an abort ends it here

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_wait_q <= 1'b0;
      own_live_q <= 1'b0;
      own_done_q <= 1'b0;
    end else if (job_start_i) begin
      own_wait_q <= 1'b1;
      own_live_q <= 1'b0;
      own_done_q <= 1'b0;
    end else if (abort_i) begin
      own_wait_q <= 1'b0;
      own_live_q <= 1'b0;
    end else if (beat_take) begin
      own_wait_q <= 1'b0;
      own_live_q <= !slice_beat_i.last;
      own_done_q <= slice_beat_i.last;
    end
  end

  // trailing check sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trail_q <= 1'b0;
      trail_first_q <= 1'b0;
      trail_apply_q <= 1'b0;
      trail_bad_q <= 1'b0;
      trail_take_q <= '0;
      trail_fail_q <= 1'b0;
      trail_pass_q <= 1'b0;
      trail_done_q <= 1'b0;
      err_q <= 1'b0;
    end else if (clear) begin
      trail_q <= 1'b0;
      trail_first_q <= 1'b0;
      trail_apply_q <= 1'b0;
      trail_fail_q <= 1'b0;
      trail_pass_q <= trail_pass_q && !job_start_i;
      trail_done_q <= 1'b0;
      err_q <= 1'b0;
    end else begin
      if (trail_check_i && !trail_q) begin
        trail_q <= 1'b1;
      end else if (trail_pass || (trail_apply_q && trail_bad_q)) begin
        trail_q <= 1'b0;
      end
      if (trail_check_i && !trail_q) begin
        trail_first_q <= 1'b1;
      end else if (trail_eval) begin
        trail_first_q <= 1'b0;
      end
      trail_apply_q <= trail_eval && !trail_pass;
      if (trail_eval) begin
        trail_take_q <= trail_take;
        trail_bad_q  <= stop_zero || nz_align || nz_first || nz_second;
      end
      trail_fail_q <= trail_apply_q && trail_bad_q;
      trail_pass_q <= trail_pass_q || trail_pass;
      trail_done_q <= trail_pass || trail_fail_q;
      err_q <= trail_apply_q && trail_bad_q;
    end
  end

  // outputs
  assign win_bits_o = store_q[StoreW-1-:WindowW];
  assign win_count_o = (count_q > WindowCountW'(WindowW)) ? WindowCountW'(WindowW) : count_q;
  assign win_final_o = own_done_q && (hold_count_q == '0) && (stage_count_q == '0) &&
      (count_q <= WindowCountW'(WindowW));
  assign win_bitpos_o = bitpos_q;
  assign trail_done_o = trail_done_q;
  assign err_o.valid = err_q;
  assign err_o.code = err_q ? ErrTrailing : ErrNone;
  assign byte_pos_o = byte_pos_q;
  assign stream_bytes_o = byte_pos_q + 32'(trail_pass_q && ep_pending_q);
  assign starved_o = own_pending && !abort_i && (count_q < WindowCountW'(32)) &&
      (hold_count_q == '0) && (stage_count_q == '0) && !slice_valid_i;
  assign idle_o = !own_pending && (count_q == '0) && (hold_count_q == '0) && (stage_count_q == '0);

  logic unused_in;
  assign unused_in = ^{job_cfg_i, slice_beat_i.err};

  // an abort, or the soft reset's drain that arrives as one, may withdraw a beat
  `SLP_ASSERT(slice_beat_hold, slice_valid_i && !slice_ready_o |=> slice_valid_i || abort_i)
  `SLP_ASSERT(slice_beat_stable, slice_valid_i && !slice_ready_o |=> $stable(slice_beat_i)
                                 || abort_i)
  `SLP_ASSERT(beat_in_lanes, slice_valid_i |-> (5'(slice_beat_i.lo) + slice_beat_i.count <= 5'd16))
  `SLP_ASSERT(empty_beat_is_last, slice_valid_i && (slice_beat_i.count == '0) |-> slice_beat_i.last)
  `SLP_ASSERT(take_within_window, !abort_i |-> (WindowCountW'(win_take_i) <= win_count_o))
  `SLP_ASSERT(take_at_most_max, win_take_i <= TakeW'(TakeMax))
  `SLP_ASSERT(no_take_in_trail, trail_apply_q |-> (win_take_i == '0))
  `SLP_ASSERT(no_trail_restart, trail_q |-> !trail_check_i)
  `SLP_ASSERT(start_when_idle, job_start_i |-> idle_o)
  `SLP_ASSERT(store_in_range, count_q <= WindowCountW'(StoreW))
  `SLP_ASSERT(stage_in_range, stage_count_q <= StageCountW'(StageBytes))
  `SLP_ASSERT(hold_in_range, hold_count_q <= HoldW'(BeatBytes))
  `SLP_ASSERT(store_tail_clear, (store_q & ({StoreW{1'b1}} >> count_q)) == '0)
  `SLP_ASSERT_KNOWN(ready_known, slice_ready_o)
  `SLP_ASSERT_KNOWN(count_known, win_count_o)
  `SLP_ASSERT_KNOWN(idle_known, idle_o)

endmodule
