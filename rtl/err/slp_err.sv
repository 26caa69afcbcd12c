module slp_err
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic job_active_i,
    input logic job_end_i,
    input slp_err_ev_t [ErrSrcN-1:0] ev_i,
    input logic [31:0] byte_pos_i,
    input logic [31:0] wdog_base_i,
    input logic [31:0] wdog_per_byte_i,
    input logic [31:0] wdog_per_block_i,
    input logic [LenW-1:0] slice_len_i,
    input logic [15:0] blocks_i,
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

  logic err_valid_q;
  slp_err_e err_code_q;
  logic [31:0] err_pos_q;

  logic [ByteBudgetW-1:0] mcand_q;
  logic [LenW-1:0] mplier_q;
  logic [ByteBudgetW-1:0] byte_budget_q;
  logic [BlockBudgetW-1:0] block_budget_q;
  logic [15:0] blocks_prev_q;
  logic [BudgetW-1:0] budget_q;
  logic [ElapsedW-1:0] elapsed_q;
  logic armed_q;
  logic fire_q;

  logic host_abort;
  logic ev_any;
  slp_err_e ev_code;
  logic counting;
  logic over_budget;

  // lowest source index wins, then the watchdog, then a host abort
  always_comb begin
    host_abort = ev_i[ErrSrcJob].valid && (ev_i[ErrSrcJob].code == ErrHostAbort);
    ev_any = host_abort || fire_q;
    ev_code = fire_q ? ErrWatchdog : host_abort ? ErrHostAbort : ErrNone;
    for (int i = ErrSrcN - 1; i >= 0; i--) begin
      if (ev_i[i].valid && !((i == ErrSrcJob) && host_abort)) begin
        ev_any  = 1'b1;
        ev_code = ev_i[i].code;
      end
    end
  end

  // first error of the job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_code_q  <= ErrNone;
      err_pos_q   <= '0;
    end else if (job_active_i && ev_any && (job_start_i || !err_valid_q)) begin
      err_valid_q <= 1'b1;
      err_code_q  <= ev_code;
      // an overflow is found at the end of the slice; its position is the first byte that did not fit
      err_pos_q   <= (ev_code == ErrStreamOverflow) ? slice_len_i + 32'd1 : byte_pos_i;
    end else if (job_start_i) begin
      err_valid_q <= 1'b0;
      err_code_q  <= ErrNone;
      err_pos_q   <= '0;
    end
  end

  assign abort_o = err_valid_q;
  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;
  assign err_pos_o = err_pos_q;

  // watchdog budget
  // The per-byte term is a shift-and-add product built one bit per cycle after job start, so the
  // watchdog is armed only once the last partial product has reached budget_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcand_q <= '0;
      mplier_q <= '0;
      byte_budget_q <= '0;
      block_budget_q <= '0;
      blocks_prev_q <= '0;
      budget_q <= '0;
      armed_q <= 1'b0;
    end else if (job_start_i) begin
      mcand_q <= ByteBudgetW'(wdog_per_byte_i);
      mplier_q <= slice_len_i;
      byte_budget_q <= '0;
      block_budget_q <= '0;
      blocks_prev_q <= '0;
      budget_q <= '0;
      armed_q <= 1'b0;
    end else begin
      if (mplier_q != '0) begin
        if (mplier_q[0]) begin
          byte_budget_q <= byte_budget_q + mcand_q;
        end
        mcand_q  <= mcand_q << 1;
        mplier_q <= mplier_q >> 1;
      end
      if (blocks_i == blocks_prev_q + 16'd1) begin
        block_budget_q <= block_budget_q + BlockBudgetW'(wdog_per_block_i);
      end
      blocks_prev_q <= blocks_i;
      budget_q <= BudgetW'(wdog_base_i) + BudgetW'(byte_budget_q) + BudgetW'(block_budget_q);
      armed_q <= (mplier_q == '0);
    end
  end

  // elapsed job cycles, not counting waits
  assign counting = job_active_i && !job_end_i && !wait_i && !err_valid_q;
  assign over_budget = (budget_q[BudgetW-1:ElapsedW] == '0) && (elapsed_q > budget_q[ElapsedW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      fire_q <= 1'b0;
    end else if (job_start_i) begin
      elapsed_q <= ElapsedW'(!wait_i);
      fire_q <= 1'b0;
    end else begin
      if (counting && (elapsed_q != '1)) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      fire_q <= armed_q && counting && over_budget && !fire_q;
    end
  end

  `SLP_ASSERT(start_is_active, job_start_i |-> job_active_i)
  `SLP_ASSERT(error_held, err_valid_q && !job_start_i |=> err_valid_q && $stable(err_code_q))
  `SLP_ASSERT(error_has_code, err_valid_q |-> (err_code_q != ErrNone))
  `SLP_ASSERT(event_has_code, job_active_i && ev_any |-> (ev_code != ErrNone))
  `SLP_ASSERT_KNOWN(abort_known, abort_o)

endmodule
