module slp_err
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic job_active_i,
    input logic job_end_i,
    input slp_err_ev_t [ErrSrcN-1:0] ev_i,
    input logic [ErrSrcN-1:0] ev_take_i,
    input logic [31:0] byte_pos_i,
    input logic [31:0] wdog_base_i,
    input logic [31:0] wdog_per_byte_i,
    input logic [31:0] wdog_per_block_i,
    input logic [LenW-1:0] slice_len_i,
    input logic block_i,
    input logic wait_i,
    output logic abort_o,
    output logic err_valid_o,
    output slp_err_e err_code_o,
    output logic [31:0] err_pos_o
);

  `include "slp_assert.svh"

  localparam int unsigned ElapsedW = 48;
  localparam int unsigned ByteBudgetW = 64;
  localparam int unsigned BlockBudgetW = 48;
  localparam int unsigned BudgetW = 65;
  localparam int unsigned HalfW = 32;
  localparam int unsigned ByteHighW = ByteBudgetW - HalfW;
  localparam int unsigned BlockHighW = BlockBudgetW - HalfW;
  localparam int unsigned SumHighW = BudgetW - HalfW;
  localparam int unsigned SumLag = 3;
  localparam int unsigned CountLag = 3;

  logic err_valid_q;
  slp_err_e err_code_q;
  logic [31:0] err_pos_q;
  logic pos_follow_q;

  logic [ByteBudgetW-1:0] mcand_q;
  logic [LenW-1:0] mplier_q;
  logic [HalfW-1:0] byte_low_q;
  logic byte_carry_q;
  logic [ByteHighW-1:0] byte_high_q;
  logic [HalfW-1:0] block_low_q;
  logic block_carry_q;
  logic [BlockHighW-1:0] block_high_q;
  logic [HalfW:0] byte_low_add;
  logic [HalfW:0] block_low_add;

  logic [HalfW:0] sum_low_q;
  logic [ByteHighW-1:0] sum_byte_high_q;
  logic [BlockHighW-1:0] sum_block_high_q;
  logic [1:0] sum_carries_q;
  logic [31:0] sum_base_q;
  logic [HalfW:0] total_low_q;
  logic [SumHighW-1:0] total_high_q;
  logic [BudgetW-1:0] budget_q;
  logic [SumLag-1:0] product_done_q;

  logic [ElapsedW-1:0] elapsed_q;
  logic [CountLag-1:0][ElapsedW-1:0] elapsed_late_q;
  logic [CountLag-1:0] counting_late_q;
  logic fire_q;

  logic host_abort;
  logic ev_any;
  slp_err_e ev_code;
  logic ev_take;
  logic counting;
  logic over_budget;

  // lowest source index wins, then the watchdog, then a host abort
  always_comb begin
    host_abort = ev_i[ErrSrcJob].valid && (ev_i[ErrSrcJob].code == ErrHostAbort);
    ev_any = host_abort || fire_q;
    ev_code = fire_q ? ErrWatchdog : host_abort ? ErrHostAbort : ErrNone;
    ev_take = 1'b0;
    for (int i = ErrSrcN - 1; i >= 0; i--) begin
      if (ev_i[i].valid && !((i == ErrSrcJob) && host_abort)) begin
        ev_any  = 1'b1;
        ev_code = ev_i[i].code;
        ev_take = ev_take_i[i];
      end
    end
  end

  // first error of the job
  // An event with ev_take_i comes in the cycle in which the bits of the failing step are
  // taken, so its position is read again in the next cycle. The abort stops the bit window
  // from then on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q  <= 1'b0;
      err_code_q   <= ErrNone;
      err_pos_q    <= '0;
      pos_follow_q <= 1'b0;
    end else if (job_active_i && ev_any && (job_start_i || !err_valid_q)) begin
      err_valid_q  <= 1'b1;
      err_code_q   <= ev_code;
      // an overflow is found at the end of the slice; its position is the first byte that did not fit
      err_pos_q    <= (ev_code == ErrStreamOverflow) ? slice_len_i + 32'd1 : byte_pos_i;
      pos_follow_q <= ev_take;
    end else if (job_start_i) begin
      err_valid_q  <= 1'b0;
      err_code_q   <= ErrNone;
      err_pos_q    <= '0;
      pos_follow_q <= 1'b0;
    end else begin
      if (pos_follow_q) begin
        err_pos_q <= byte_pos_i;
      end
      pos_follow_q <= 1'b0;
    end
  end

  assign abort_o = err_valid_q;
  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;
  assign err_pos_o = pos_follow_q ? byte_pos_i : err_pos_q;

  // watchdog budget
  // The per-byte term is a shift-and-add product built one bit per cycle after job start, so the
  // watchdog is armed only once the last partial product has reached budget_q. Every add is at
  // most 33 bits wide for timing: the accumulators pass the carry out of their low half on
  // to the next cycle, and the budget sum takes three cycles. A block pulse comes with the
  // block's first counted cycle and reaches budget_q four cycles later, so the count is
  // delayed by three cycles to meet the budget that holds its blocks.
  assign byte_low_add = (HalfW + 1)'(byte_low_q) +
      ((mplier_q != '0 && mplier_q[0]) ? (HalfW + 1)'(mcand_q[HalfW-1:0]) : '0);
  assign block_low_add = (HalfW + 1)'(block_low_q) +
      (block_i ? (HalfW + 1)'(wdog_per_block_i) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcand_q <= '0;
      mplier_q <= '0;
      byte_low_q <= '0;
      byte_carry_q <= 1'b0;
      byte_high_q <= '0;
      block_low_q <= '0;
      block_carry_q <= 1'b0;
      block_high_q <= '0;
    end else if (job_start_i) begin
      mcand_q <= ByteBudgetW'(wdog_per_byte_i);
      mplier_q <= slice_len_i;
      byte_low_q <= '0;
      byte_carry_q <= 1'b0;
      byte_high_q <= '0;
      block_low_q <= '0;
      block_carry_q <= 1'b0;
      block_high_q <= '0;
    end else begin
      if (mplier_q != '0) begin
        mcand_q  <= mcand_q << 1;
        mplier_q <= mplier_q >> 1;
      end
      byte_low_q <= byte_low_add[HalfW-1:0];
      byte_carry_q <= byte_low_add[HalfW];
      byte_high_q <= byte_high_q + ByteHighW'(byte_carry_q) +
          ((mplier_q != '0 && mplier_q[0]) ? mcand_q[ByteBudgetW-1:HalfW] : '0);
      block_low_q <= block_low_add[HalfW-1:0];
      block_carry_q <= block_low_add[HalfW];
      block_high_q <= block_high_q + BlockHighW'(block_carry_q);
    end
  end

  // budget sum in three steps: the low halves, then the base and the high halves, then the
  // carry between them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_low_q <= '0;
      sum_byte_high_q <= '0;
      sum_block_high_q <= '0;
      sum_carries_q <= '0;
      sum_base_q <= '0;
      total_low_q <= '0;
      total_high_q <= '0;
      budget_q <= '0;
      product_done_q <= '0;
    end else if (job_start_i) begin
      sum_low_q <= '0;
      sum_byte_high_q <= '0;
      sum_block_high_q <= '0;
      sum_carries_q <= '0;
      sum_base_q <= '0;
      total_low_q <= '0;
      total_high_q <= '0;
      budget_q <= '0;
      product_done_q <= '0;
    end else begin
      sum_low_q <= (HalfW + 1)'(byte_low_q) + (HalfW + 1)'(block_low_q);
      sum_byte_high_q <= byte_high_q;
      sum_block_high_q <= block_high_q;
      sum_carries_q <= {byte_carry_q, block_carry_q};
      sum_base_q <= wdog_base_i;

      total_low_q <= (HalfW + 1)'(sum_low_q[HalfW-1:0]) + (HalfW + 1)'(sum_base_q);
      total_high_q <= SumHighW'(sum_byte_high_q) + SumHighW'(sum_block_high_q) +
          SumHighW'(sum_low_q[HalfW]) + SumHighW'(sum_carries_q[0]) + SumHighW'(sum_carries_q[1]);

      budget_q <= {total_high_q + SumHighW'(total_low_q[HalfW]), total_low_q[HalfW-1:0]};
      product_done_q <= {product_done_q[SumLag-2:0], mplier_q == '0};
    end
  end

  // elapsed job cycles, not counting waits
  assign counting = job_active_i && !job_end_i && !wait_i && !err_valid_q;
  assign over_budget = (budget_q[BudgetW-1:ElapsedW] == '0) &&
      (elapsed_late_q[CountLag-1] > budget_q[ElapsedW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      elapsed_late_q <= '0;
      counting_late_q <= '0;
      fire_q <= 1'b0;
    end else if (job_start_i) begin
      elapsed_q <= ElapsedW'(!wait_i);
      elapsed_late_q <= '0;
      counting_late_q <= '0;
      fire_q <= 1'b0;
    end else begin
      if (counting && (elapsed_q != '1)) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      elapsed_late_q <= {elapsed_late_q[CountLag-2:0], elapsed_q};
      counting_late_q <= {counting_late_q[CountLag-2:0], counting};
      fire_q <= product_done_q[SumLag-1] && counting_late_q[CountLag-1] && job_active_i &&
          !job_end_i && !err_valid_q && over_budget && !fire_q;
    end
  end

  `SLP_ASSERT(start_is_active, job_start_i |-> job_active_i)
  `SLP_ASSERT(error_held, err_valid_q && !job_start_i |=> err_valid_q && $stable(err_code_q))
  `SLP_ASSERT(error_has_code, err_valid_q |-> (err_code_q != ErrNone))
  `SLP_ASSERT(event_has_code, job_active_i && ev_any |-> (ev_code != ErrNone))
  `SLP_ASSERT_KNOWN(abort_known, abort_o)

endmodule
