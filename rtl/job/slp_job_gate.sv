module slp_job_gate
  import slp_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         job_start_i,
    input  logic         run_end_i,
    input  logic         abort_i,
    input  logic         drop_i,
    input  logic         drain_i,
    input  slp_rd_beat_t beat_i,
    input  logic         valid_i,
    output logic         ready_o,
    output slp_rd_beat_t beat_o,
    output logic         valid_o,
    input  logic         ready_i
);

  `include "slp_assert.svh"

  localparam int unsigned SkipW = $clog2(JobRing + 2);

  // Packets arrive in job order and every job is either started or retired in that order, so
  // a count of packets to discard ahead of the running job's own packet is enough. The running
  // job's packet is always the last one decided, because nothing is decided while it runs.
  logic [SkipW-1:0] skip_q;
  logic own_q;

  logic discard;
  logic stop;
  logic pass;
  logic take;
  logic skip_end;
  logic own_end;
  logic own_stopped;

  // the error flag of slp_err still belongs to the previous job in the start cycle
  assign stop = (abort_i || run_end_i) && !job_start_i;

  assign discard = (skip_q != '0);
  assign pass = !discard && own_q && !stop;
  // the bus drain takes every beat itself and the engine reset follows
  assign valid_o = valid_i && pass && !drain_i;
  assign beat_o = beat_i;
  assign ready_o = discard || (pass && ready_i);
  assign take = valid_i && ready_o && !drain_i;
  assign skip_end = take && discard && beat_i.last;
  assign own_end = take && pass && beat_i.last;
  assign own_stopped = own_q && stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
      own_q  <= 1'b0;
    end else begin
      skip_q <= skip_q - SkipW'(skip_end) + SkipW'(drop_i) + SkipW'(own_stopped);
      if (job_start_i) begin
        own_q <= 1'b1;
      end else if (own_end || own_stopped) begin
        own_q <= 1'b0;
      end
    end
  end

  `SLP_ASSERT(start_and_drop_apart, !(job_start_i && drop_i))
  `SLP_ASSERT(start_after_own, job_start_i |-> !own_q)
  `SLP_ASSERT(drop_after_own, drop_i |-> !own_q)
  `SLP_ASSERT(skip_bounded, skip_q <= SkipW'(JobRing + 1))
  `SLP_ASSERT(beat_out_hold, valid_o && !ready_i |=> valid_o || abort_i || run_end_i || drain_i)
  `SLP_ASSERT(beat_out_stable, valid_o && !ready_i |=> $stable(beat_o)
                               || abort_i || run_end_i || drain_i)

endmodule
