module slp_axi_track
  import slp_pkg::*;
#(
    parameter  int unsigned Depth = 8,
    localparam int unsigned IdxW  = $clog2(Depth),
    localparam int unsigned PtrW  = IdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [SlotW-1:0] push_slot_i,
    input logic pop_i,
    input logic [31:0] now_i,
    input logic [31:0] timeout_i,
    output logic full_o,
    output logic empty_o,
    output logic [SlotW-1:0] head_slot_o,
    output logic [JobRing-1:0] slot_mask_o,
    output logic unexpired_o,
    output logic expired_o,
    output logic [SlotW-1:0] expired_slot_o,
    input logic expired_ack_i
);

  `include "slp_assert.svh"

  logic [SlotW-1:0] slot_q[Depth];
  logic [31:0] stamp_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] chk_ptr_q;
  logic [PtrW-1:0] count;
  logic chk_pending;
  logic chk_advance;
  logic [IdxW-1:0] chk_idx;

  // stage registers of the age check: stamp, age, compare
  logic stamp_valid_q;
  logic [PtrW-1:0] stamp_ptr_q;
  logic [31:0] stamp_sel_q;
  logic age_valid_q;
  logic [PtrW-1:0] age_ptr_q;
  logic [31:0] age_q;
  logic hit_q;
  logic [PtrW-1:0] hit_ptr_q;

  assign count = wr_ptr_q - rd_ptr_q;
  assign full_o = (count == PtrW'(Depth));
  assign empty_o = (count == '0);
  assign head_slot_o = slot_q[rd_ptr_q[IdxW-1:0]];
  assign chk_idx = chk_ptr_q[IdxW-1:0];
  assign chk_pending = (chk_ptr_q != wr_ptr_q);

  // the check pointer walks the entries not yet reported, and never falls behind the head
  assign chk_advance = expired_ack_i || (pop_i && (chk_ptr_q == rd_ptr_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      chk_ptr_q <= '0;
      stamp_valid_q <= 1'b0;
      stamp_ptr_q <= '0;
      stamp_sel_q <= '0;
      age_valid_q <= 1'b0;
      age_ptr_q <= '0;
      age_q <= '0;
      hit_q <= 1'b0;
      hit_ptr_q <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (chk_advance) begin
        chk_ptr_q <= chk_ptr_q + 1'b1;
      end

      stamp_valid_q <= chk_pending && !chk_advance && (timeout_i != '0);
      stamp_ptr_q <= chk_ptr_q;
      stamp_sel_q <= stamp_q[chk_idx];

      age_valid_q <= stamp_valid_q && (stamp_ptr_q == chk_ptr_q) && !chk_advance;
      age_ptr_q <= stamp_ptr_q;
      age_q <= now_i - stamp_sel_q;

      hit_q <= age_valid_q && (age_ptr_q == chk_ptr_q) && !chk_advance && (age_q >= timeout_i);
      hit_ptr_q <= age_ptr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      slot_q[wr_ptr_q[IdxW-1:0]]  <= push_slot_i;
      stamp_q[wr_ptr_q[IdxW-1:0]] <= now_i;
    end
  end

  assign expired_o = hit_q && (hit_ptr_q == chk_ptr_q) && chk_pending;
  assign unexpired_o = chk_pending;
  assign expired_slot_o = slot_q[chk_idx];

  // slots with an entry
  always_comb begin
    logic [IdxW-1:0] offset;
    slot_mask_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      offset = IdxW'(i) - rd_ptr_q[IdxW-1:0];
      if (({1'b0, offset} < count) && (slot_q[i] < SlotW'(JobRing))) begin
        slot_mask_o[slot_q[i][$clog2(JobRing)-1:0]] = 1'b1;
      end
    end
  end

  `SLP_ASSERT(track_no_overflow, push_i |-> !full_o || pop_i)
  `SLP_ASSERT(track_no_underflow, pop_i |-> !empty_o)
  `SLP_ASSERT(track_check_in_range, (chk_ptr_q - rd_ptr_q) <= count)
  `SLP_ASSERT(track_ack_when_expired, expired_ack_i |-> expired_o)

endmodule
