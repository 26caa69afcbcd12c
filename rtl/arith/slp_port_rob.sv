module slp_port_rob
  import slp_pkg::*;
#(
    parameter int unsigned RobDepth = 8,
    parameter bit RecordCheck = 1'b0,
    localparam int unsigned RobW = $clog2(RobDepth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic kill_i,
    input logic job_start_i,
    input logic push_i,
    input slp_syn_op_e push_op_i,
    input logic push_done_i,
    input logic push_held_i,
    input slp_rsp_status_e push_status_i,
    input logic [15:0] push_value_i,
    output logic free_o,
    output logic empty_o,
    output logic [RobW-1:0] wr_idx_o,
    input logic update_valid_i,
    input logic [RobW-1:0] update_idx_i,
    input logic update_done_i,
    input slp_rsp_status_e update_status_i,
    input logic [15:0] update_value_i,
    output slp_syn_op_e update_op_o,
    output logic [15:0] update_value_o,
    input logic snap_done_i,
    input logic [RobW-1:0] snap_idx_i,
    input logic block_push_i,
    input logic block_done_i,
    input logic block_cbf_i,
    input logic [SbCountW-1:0] block_sb_count_i,
    input logic check_valid_i,
    input logic check_fits_i,
    output logic check_open_o,
    output logic check_failed_o,
    input logic end_i,
    input logic [RobW-1:0] end_idx_i,
    output logic syn_rsp_valid_o,
    input logic syn_rsp_ready_i,
    output slp_syn_rsp_t syn_rsp_o
);

  `include "slp_assert.svh"

  localparam int unsigned RobCountW = $clog2(RobDepth + 1);

  // one owed response, completed in place and retired in request order
  typedef struct packed {
    slp_syn_op_e op;
    logic done;
    slp_rsp_status_e status;
    logic [15:0] value;
    logic cbf;
    logic [SbCountW-1:0] sb_count;
    logic checking;
    logic held;
    logic prior;
  } rob_entry_t;

  logic unused_done_idx_ready;
  logic [RobCountW-1:0] unused_done_idx_count;
  logic unused_check_idx_ready;
  logic [RobCountW-1:0] unused_check_idx_count;

  rob_entry_t rob_q[RobDepth];
  rob_entry_t rob_d[RobDepth];
  logic [RobW-1:0] rob_wr_q;
  logic [RobW-1:0] rob_rd_q;
  logic [RobCountW-1:0] rob_count_q;
  logic rob_pop;

  logic rsp_valid_q;
  logic rsp_fresh_q;
  logic rsp_held;
  slp_syn_rsp_t rsp_q;

  logic done_idx_valid;
  logic [RobW-1:0] done_idx;
  logic block_ends;
  logic check_push;
  logic check_pop;
  logic check_idx_valid;
  logic [RobW-1:0] check_idx;
  logic check_failed_q;

  // entries answered by the port, held until the entries ahead of them are complete
  logic [RobW-1:0] age[RobDepth];
  logic [RobDepth-1:0] owed_ahead;
  logic [RobDepth-1:0] aborted_ahead;
  logic held_any;

  // the oldest residual block still owed
  slp_fifo #(
      .PushUnchecked(1'b1),
      .PopUnchecked(1'b1),
      .Width(RobW),
      .Depth(RobDepth)
  ) u_done_idx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || job_start_i),
      .push_valid_i(block_push_i),
      .push_ready_o(unused_done_idx_ready),
      .push_data_i (rob_wr_q),
      .pop_valid_o (done_idx_valid),
      .pop_ready_i (block_done_i),
      .pop_data_o  (done_idx),
      .count_o     (unused_done_idx_count)
  );

  assign block_ends = block_done_i && done_idx_valid && !drain_i;

  // Decoder blocks past their walk, oldest first. Each is answered when its header beat has
  // passed the record capacity check, and a kill leaves it to that check, because its records
  // are written all the same.
  assign check_push = RecordCheck && block_ends && !kill_i;
  assign check_pop  = RecordCheck && check_valid_i && check_idx_valid && !drain_i;

  slp_fifo #(
      .PushUnchecked(1'b1),
      .Width(RobW),
      .Depth(RobDepth)
  ) u_check_idx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (drain_i || job_start_i),
      .push_valid_i(check_push),
      .push_ready_o(unused_check_idx_ready),
      .push_data_i (done_idx),
      .pop_valid_o (check_idx_valid),
      .pop_ready_i (check_pop),
      .pop_data_o  (check_idx),
      .count_o     (unused_check_idx_count)
  );

  // what lies ahead of each entry
  always_comb begin
    for (int i = 0; i < RobDepth; i++) begin
      age[i] = RobW'(i) - rob_rd_q;
    end
    for (int i = 0; i < RobDepth; i++) begin
      owed_ahead[i] = 1'b0;
      aborted_ahead[i] = 1'b0;
      for (int j = 0; j < RobDepth; j++) begin
        if (age[j] < age[i]) begin
          owed_ahead[i] = owed_ahead[i] || (!rob_q[j].done && !rob_q[j].held);
          aborted_ahead[i] = aborted_ahead[i] ||
              (rob_q[j].done && !rob_q[j].prior && rob_q[j].status == RspAborted);
        end
      end
    end
  end

  // A failed check answers its block before the abort that it causes reaches the port, so the
  // port writes later held entries as aborted until the next job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_failed_q <= 1'b0;
    end else if (job_start_i) begin
      check_failed_q <= 1'b0;
    end else if (check_pop && !check_fits_i) begin
      check_failed_q <= 1'b1;
    end
  end

  // entry update
  always_comb begin
    for (int i = 0; i < RobDepth; i++) begin
      rob_d[i] = rob_q[i];
    end

    // responses still owed to earlier jobs do not cut the new one
    if (job_start_i) begin
      for (int i = 0; i < RobDepth; i++) begin
        rob_d[i].prior = 1'b1;
      end
    end

    // held entries, once nothing ahead is owed or as soon as an entry ahead was aborted
    for (int i = 0; i < RobDepth; i++) begin
      if (rob_q[i].held && (!owed_ahead[i] || aborted_ahead[i])) begin
        rob_d[i].held = 1'b0;
        rob_d[i].done = 1'b1;
        if (aborted_ahead[i]) begin
          rob_d[i].status = RspAborted;
        end
      end
    end

    // results completed by the variant
    if (update_valid_i) begin
      rob_d[update_idx_i].done   = update_done_i;
      rob_d[update_idx_i].status = update_status_i;
      rob_d[update_idx_i].value  = update_value_i;
    end

    // snapshot copy complete
    if (snap_done_i) begin
      rob_d[snap_idx_i].done = 1'b1;
    end

    // residual blocks done
    if (block_ends) begin
      rob_d[done_idx].done = !RecordCheck;
      rob_d[done_idx].checking = RecordCheck;
      rob_d[done_idx].cbf = block_cbf_i;
      rob_d[done_idx].sb_count = block_sb_count_i;
    end

    // records of the oldest checking block past the capacity check
    if (check_pop) begin
      rob_d[check_idx].done = 1'b1;
      rob_d[check_idx].checking = 1'b0;
      if (!check_fits_i) begin
        rob_d[check_idx].status = RspAborted;
      end
    end

    // regular end of the job
    if (end_i) begin
      rob_d[end_idx_i].done   = 1'b1;
      rob_d[end_idx_i].status = RspEnded;
    end

    if (kill_i) begin
      for (int i = 0; i < RobDepth; i++) begin
        if (!rob_q[i].done && ((!rob_q[i].checking && !rob_q[i].held) || drain_i)) begin
          rob_d[i].done = 1'b1;
          rob_d[i].status = RspAborted;
          rob_d[i].checking = 1'b0;
          rob_d[i].held = 1'b0;
        end
      end
    end

    if (push_i) begin
      rob_d[rob_wr_q] = '{
          op: push_op_i,
          done: push_done_i,
          status: push_status_i,
          value: push_value_i,
          cbf: 1'b0,
          sb_count: '0,
          checking: 1'b0,
          held: push_held_i,
          prior: 1'b0
      };
      if (kill_i || (push_held_i && check_failed_q)) begin
        rob_d[rob_wr_q].done   = 1'b1;
        rob_d[rob_wr_q].status = RspAborted;
        rob_d[rob_wr_q].held   = 1'b0;
      end
    end
  end

  assign rob_pop = rob_q[rob_rd_q].done && (rob_count_q != '0) && (!rsp_valid_q || syn_rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RobDepth; i++) begin
        rob_q[i] <= '0;
      end
      rob_wr_q <= '0;
      rob_rd_q <= '0;
      rob_count_q <= '0;
    end else begin
      for (int i = 0; i < RobDepth; i++) begin
        rob_q[i] <= rob_d[i];
      end
      if (push_i) begin
        rob_wr_q <= rob_wr_q + 1'b1;
      end
      if (rob_pop) begin
        rob_rd_q <= rob_rd_q + 1'b1;
      end
      rob_count_q <= rob_count_q + RobCountW'(push_i) - RobCountW'(rob_pop);
    end
  end

  // response output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_fresh_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_fresh_q <= rob_pop;
      if (rob_pop) begin
        rsp_valid_q <= 1'b1;
        rsp_q.op <= rob_q[rob_rd_q].op;
        rsp_q.status <= drain_i ? RspAborted : rob_q[rob_rd_q].status;
        rsp_q.value <= rob_q[rob_rd_q].value;
        rsp_q.cbf <= rob_q[rob_rd_q].cbf;
        rsp_q.sb_count <= rob_q[rob_rd_q].sb_count;
      end else begin
        if (syn_rsp_ready_i) begin
          rsp_valid_q <= 1'b0;
        end
        if (drain_i && rsp_fresh_q) begin
          rsp_q.status <= RspAborted;
        end
      end
    end
  end

  // a response loaded in the cycle before the drain is first shown in it, so it leaves as
  // RspAborted; only a response shown before the drain keeps its status
  always_comb begin
    syn_rsp_o = rsp_q;
    if (drain_i && rsp_fresh_q) begin
      syn_rsp_o.status = RspAborted;
    end
  end

  assign syn_rsp_valid_o = rsp_valid_q;
  assign rsp_held = rsp_valid_q && !syn_rsp_ready_i;

  assign free_o = (rob_count_q != RobCountW'(RobDepth));
  assign empty_o = (rob_count_q == '0);
  assign wr_idx_o = rob_wr_q;
  assign update_op_o = rob_q[update_idx_i].op;
  assign update_value_o = rob_q[update_idx_i].value;
  assign check_open_o = check_idx_valid;
  assign check_failed_o = check_failed_q;

  always_comb begin
    held_any = 1'b0;
    for (int i = 0; i < RobDepth; i++) begin
      held_any = held_any || rob_q[i].held;
    end
  end

`ifndef SYNTHESIS
  // an aborted response since the last begin response
  logic rsp_cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_cut_q <= 1'b0;
    end else if (syn_rsp_valid_o && syn_rsp_ready_i) begin
      if (syn_rsp_o.op == SynBegin) begin
        rsp_cut_q <= (syn_rsp_o.status == RspAborted);
      end else if (syn_rsp_o.status == RspAborted) begin
        rsp_cut_q <= 1'b1;
      end
    end
  end
`endif

  // checks
  `SLP_ASSERT_HANDSHAKE(syn_rsp, syn_rsp_valid_o, syn_rsp_ready_i, syn_rsp_o)
  `SLP_ASSERT(no_held_at_start, job_start_i |-> !held_any)
  `SLP_ASSERT(
      no_ok_after_abort,
      syn_rsp_valid_o && rsp_cut_q && syn_rsp_o.op != SynBegin |-> syn_rsp_o.status != RspOk)
  `SLP_ASSERT(drain_new_rsp_aborted, drain_i && syn_rsp_valid_o && !$past(rsp_held)
                                     |-> syn_rsp_o.status == RspAborted)
  `SLP_ASSERT(rob_in_range, rob_count_q <= RobCountW'(RobDepth))
  `SLP_ASSERT(done_has_block, block_done_i && !drain_i |-> done_idx_valid)
  `SLP_ASSERT(check_entry_waits, check_idx_valid |-> rob_q[check_idx].checking)
  `SLP_ASSERT(update_owed, update_valid_i |-> rob_count_q != '0)
  `SLP_ASSERT_KNOWN(rsp_valid_known, syn_rsp_valid_o)

endmodule
