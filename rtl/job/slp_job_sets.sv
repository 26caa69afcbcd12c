module slp_job_sets
  import slp_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   cmd_i,
    input  slp_snap_e              kind_i,
    input  logic      [ SlotW-1:0] slot_i,
    input  logic                   b_valid_i,
    input  logic                   b_ready_i,
    input  logic      [AxiIdW-1:0] b_id_i,
    input  logic      [       1:0] b_resp_i,
    output logic                   err_valid_o,
    output slp_snap_e              err_kind_o,
    output logic      [ SlotW-1:0] err_slot_o
);

  `include "slp_assert.svh"

  // Sets are written in command order as two bursts each, all with one ID, so their B
  // responses come back in that order too. The error report of slp_axi names the stream and
  // the slot but not the kind, which is taken from here. A burst reported by the bus timeout
  // keeps its place until it answers, as in slp_axi, so a late or lost response shifts this
  // order in both until the pin reset that the host must then give.
  localparam int unsigned Depth = 4;

  typedef struct packed {
    slp_snap_e kind;
    logic [SlotW-1:0] slot;
  } set_t;

  logic push_ready;
  logic head_valid;
  set_t entry;
  set_t head;
  logic b_take;
  logic half_q;
  logic pop;
  logic [$clog2(Depth+1)-1:0] count;

  assign entry.kind = kind_i;
  assign entry.slot = slot_i;
  assign b_take = b_valid_i && b_ready_i && (b_id_i == IdSnapWr);
  assign pop = b_take && half_q;

  slp_fifo #(
      .PushUnchecked(1'b1),
      .PopUnchecked(1'b1),
      .Width($bits(set_t)),
      .Depth(Depth)
  ) u_sets (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cmd_i),
      .push_ready_o(push_ready),
      .push_data_i (entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (b_take && head_valid) begin
      half_q <= !half_q;
    end
  end

  assign err_valid_o = b_take && head_valid && b_resp_i[1];
  assign err_kind_o  = head.kind;
  assign err_slot_o  = head.slot;

  // SLVERR and DECERR both have bit 1 set
  logic unused_bits;
  assign unused_bits = ^{count, b_resp_i[0]};

  `SLP_ASSERT(set_room, cmd_i |-> push_ready)

endmodule
