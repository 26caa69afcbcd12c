module slp_job_rin
  import slp_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         job_start_i,
    input  logic         job_end_i,
    input  logic         abort_i,
    input  logic         drop_i,
    input  slp_rd_beat_t beat_i,
    input  logic         valid_i,
    output logic         ready_o,
    output slp_rd_beat_t beat_o,
    output logic         valid_o,
    input  logic         ready_i
);

`include "slp_assert.svh"

  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // disposition of each packet in stream order: pass to the walks or skip
  logic push;
  logic push_skip;
  logic pop;
  logic head_valid;
  logic head_skip;
  logic push_ready;
  logic [CountW-1:0] count;
  logic ended_q;
  logic discard;
  logic take;

  assign push = job_start_i || drop_i;
  assign push_skip = drop_i && !job_start_i;

  slp_fifo #(
      .Width(1),
      .Depth(Depth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_skip),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head_skip),
      .count_o     (count)
  );

  // the running job's packet is passed on, a packet that nobody will read is
  // emptied here, and records left over at a clean job end are emptied too
  assign discard = head_valid && (head_skip || ended_q);
  assign valid_o = valid_i && head_valid && !discard;
  assign beat_o = beat_i;
  assign ready_o = head_valid && (discard || ready_i);
  assign take = valid_i && ready_o;
  assign pop = take && beat_i.last;

  // walks empty their own packet after an abort, so only a clean end is marked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else if (pop) begin
      ended_q <= 1'b0;
    end else if (job_end_i && !abort_i && head_valid && !head_skip) begin
      ended_q <= 1'b1;
    end
  end

  logic unused_count;
  assign unused_count = ^count;

  `SLP_ASSERT(order_room, push |-> push_ready)
  `SLP_ASSERT(start_and_drop_apart, !(job_start_i && drop_i))
  `SLP_ASSERT(beat_out_hold, valid_o && !ready_i |=> valid_o || ended_q || abort_i)
  `SLP_ASSERT(beat_out_stable, valid_o && !ready_i |=> $stable(beat_o) || ended_q || abort_i)

endmodule
