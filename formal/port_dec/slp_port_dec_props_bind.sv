module slp_port_dec_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic syn_req_valid_i,
    input logic syn_req_ready_o,
    input slp_syn_req_t syn_req_i,
    input logic syn_rsp_valid_o,
    input logic syn_rsp_ready_i,
    input slp_syn_rsp_t syn_rsp_o,
    input logic drain_i,
    input logic idle_o,
    input logic head_valid_i,
    input logic begin_o,
    input logic job_start_i,
    input logic abort_i,
    input slp_bin_req_t bin_req_o,
    input logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input logic bin_res_valid_i,
    input slp_bin_req_t avc_bin_req_i,
    input logic avc_bin_req_valid_i,
    input logic avc_bin_req_ready_o,
    input slp_bin_req_t hevc_bin_req_i,
    input logic hevc_bin_req_valid_i,
    input logic hevc_bin_req_ready_o
);

  // owed responses never exceed the input queue, reorder buffer and response register
  localparam int unsigned OwedMax = 11;
  localparam int unsigned Slots = 16;

  logic req_take;
  logic rsp_take;
  logic avc_take;
  logic hevc_take;
  logic walk_take;
  logic own_take;

  assign req_take = syn_req_valid_i && syn_req_ready_o;
  assign rsp_take = syn_rsp_valid_o && syn_rsp_ready_i;
  assign avc_take = avc_bin_req_valid_i && avc_bin_req_ready_o;
  assign hevc_take = hevc_bin_req_valid_i && hevc_bin_req_ready_o;
  assign walk_take = (avc_take || hevc_take) && !abort_i;
  assign own_take = bin_req_valid_o && bin_req_ready_i && !abort_i && !avc_take && !hevc_take;

  // ops of the owed requests, oldest first
  slp_syn_op_e op_q[Slots];
  int unsigned head_q;
  int unsigned owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= 0;
      owed_q <= 0;
    end else begin
      if (req_take) begin
        op_q[(head_q + owed_q) % Slots] <= syn_req_i.op;
      end
      if (rsp_take && owed_q != 0) begin
        head_q <= (head_q + 1) % Slots;
      end
      owed_q <= owed_q + 32'(req_take) - 32'(rsp_take && owed_q != 0);
    end
  end

  // engine results in flight per requester
  int unsigned own_out_q;
  int unsigned walk_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_out_q  <= 0;
      walk_out_q <= 0;
    end else if (job_start_i || abort_i) begin
      own_out_q  <= 0;
      walk_out_q <= 0;
    end else begin
      own_out_q <= own_out_q + 32'(own_take) - 32'(bin_res_valid_i && own_out_q != 0);
      walk_out_q <= walk_out_q + 32'(walk_take) -
          32'(bin_res_valid_i && own_out_q == 0 && walk_out_q != 0);
    end
  end

  // neighbor state
  logic begin_taken_q;
  logic drain_q;
  logic drain_low_seen_q;
  logic abort_q;
  logic job_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begin_taken_q <= 1'b0;
      drain_q <= 1'b0;
      drain_low_seen_q <= 1'b0;
      abort_q <= 1'b0;
      job_start_q <= 1'b0;
    end else begin
      begin_taken_q <= begin_o && head_valid_i;
      drain_q <= drain_i;
      drain_low_seen_q <= drain_low_seen_q || !drain_i;
      abort_q <= abort_i;
      job_start_q <= job_start_i;
    end
  end

  // a response only for an owed request, and none forgotten in a drain
  owed_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= OwedMax)
  else $error("%m: owed_bounded");

  response_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) syn_rsp_valid_o |-> owed_q != 0)
  else $error("%m: response_owed");

  drain_idle_owes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o && drain_i |-> owed_q == 0)
  else $error("%m: drain_idle_owes_nothing");

  // each response echoes the op of the oldest owed request
  response_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_take && owed_q != 0 |-> syn_rsp_o.op == op_q[head_q])
  else $error("%m: response_in_order");

  // engine requests come from one requester at a time
  one_walk_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(avc_take && hevc_take))
  else $error("%m: one_walk_granted");

  own_after_walk_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_take |-> walk_out_q == 0)
  else $error("%m: own_after_walk_results");

  walk_after_own_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_take |-> own_out_q == 0)
  else $error("%m: walk_after_own_results");

  walk_request_forwarded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_take |-> bin_req_valid_o &&
                   bin_req_o == (avc_take ? avc_bin_req_i : hevc_bin_req_i))
  else $error("%m: walk_request_forwarded");

  // neighbor contracts the proof assumes
  start_after_begin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i == begin_taken_q)
  else $error("%m: start_after_begin");

  drain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_q && drain_low_seen_q |-> drain_i)
  else $error("%m: drain_held");

  abort_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_q && !job_start_q |-> abort_i)
  else $error("%m: abort_held");

  result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bin_res_valid_i |-> own_out_q + walk_out_q != 0)
  else $error("%m: result_expected");

  engine_holds_three :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bin_req_ready_i && !abort_i |-> own_out_q + walk_out_q <= 2)
  else $error("%m: engine_holds_three");

endmodule

`ifndef SLP_GATES
bind slp_port_dec slp_port_dec_props u_port_dec_props (.*);
`endif
