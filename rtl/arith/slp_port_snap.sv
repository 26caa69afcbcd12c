module slp_port_snap
  import slp_pkg::*;
#(
    parameter int unsigned RobW = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic running_i,
    input logic kill_i,
    input logic own_new_i,
    input logic start_i,
    input slp_snap_e start_kind_i,
    input logic start_owed_i,
    input logic start_first_i,
    input logic [RobW-1:0] start_idx_i,
    input logic save_start_i,
    input logic [RobW-1:0] save_idx_i,
    output logic snap_valid_o,
    output slp_snap_e snap_kind_o,
    input logic snap_ready_i,
    input logic snap_busy_i,
    output logic idle_o,
    output logic owed_done_o,
    output logic save_done_o,
    output logic [RobW-1:0] idx_o,
    output logic end_saved_o
);

  `include "slp_assert.svh"

  typedef enum logic [1:0] {
    SnapNone,
    SnapOffer,
    SnapCopy
  } snap_phase_e;

  // offered to the context store, then held until its last beat is sent
  snap_phase_e phase_q;
  slp_snap_e kind_q;
  logic [RobW-1:0] rob_idx_q;
  logic rsp_owed_q;
  logic after_term_q;
  logic before_term_q;
  logic end_saved_q;
  logic done;

  assign idle_o = (phase_q == SnapNone);
  assign done   = (phase_q == SnapCopy) && !snap_busy_i && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= SnapNone;
      kind_q <= SnapWpp;
      rob_idx_q <= '0;
      rsp_owed_q <= 1'b0;
      after_term_q <= 1'b0;
      before_term_q <= 1'b0;
      end_saved_q <= 1'b0;
    end else begin
      unique case (phase_q)
        SnapNone: begin
          if (start_i || save_start_i) begin
            phase_q <= SnapOffer;
            kind_q <= save_start_i ? SnapDep : start_kind_i;
            rob_idx_q <= save_start_i ? save_idx_i : start_idx_i;
            rsp_owed_q <= start_owed_i;
            after_term_q <= save_start_i;
            before_term_q <= start_first_i;
          end
        end
        SnapOffer: begin
          // an offer not yet taken is withdrawn on abort or drain
          if (kill_i) begin
            phase_q <= SnapNone;
          end else if (snap_ready_i) begin
            phase_q <= SnapCopy;
          end
        end
        default: begin
          // a copy that has started always completes
          if (!snap_busy_i) begin
            phase_q <= SnapNone;
          end
        end
      endcase
      if (kill_i) begin
        rsp_owed_q <= 1'b0;
        after_term_q <= 1'b0;
        before_term_q <= 1'b0;
      end

      if (done && before_term_q) begin
        end_saved_q <= 1'b1;
      end
      if (own_new_i || kill_i || job_start_i) begin
        end_saved_q <= 1'b0;
      end
    end
  end

  assign snap_valid_o = (phase_q == SnapOffer);
  assign snap_kind_o = kind_q;
  assign owed_done_o = done && rsp_owed_q;
  assign save_done_o = done && after_term_q && running_i;
  assign idx_o = rob_idx_q;
  assign end_saved_o = end_saved_q;

  // checks
  `SLP_ASSERT(snap_one_at_a_time, !(start_i && save_start_i))
  `SLP_ASSERT(save_after_terminate, save_start_i |-> idle_o && running_i)
  `SLP_ASSERT(start_when_idle, start_i |-> idle_o)

endmodule
