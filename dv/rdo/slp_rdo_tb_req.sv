module slp_rdo_tb_req
  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         req_valid_o,
    input  logic         req_ready_i,
    output slp_rdo_req_t req_o
);

  slp_rdo_req_t queue[$];
  longint unsigned accepted = 0;
  longint unsigned first_accept = 0;
  longint unsigned last_accept = 0;
  int unsigned gap = 0;
  slp_rng rng = new(64'h5EC0);
  slp_stretcher stretcher = new(64'h5EC1);

  function automatic void seed(longint unsigned value);
    rng = new(value ^ 64'h5EC0_0001);
    stretcher = new(value ^ 64'h5EC0_0002);
  endfunction

  function automatic bit idle();
    return queue.size() == 0 && !req_valid_o;
  endfunction

  initial begin
    req_valid_o = 0;
    req_o = '0;
  end

  // The requester is reset with the block, so its queue is abandoned.
  always @(posedge clk_i) begin
    bit held;
    if (!rst_ni) begin
      queue.delete();
      req_valid_o <= 0;
      gap = 0;
    end else begin
      held = stretcher.held(StretchReq);
      if (req_valid_o && req_ready_i) begin
        void'(queue.pop_front());
        if (accepted == 0) first_accept = cycle;
        accepted++;
        last_accept = cycle;
      end
      if (!req_valid_o || req_ready_i) begin
        if (gap == 0 && queue.size() != 0 && req_cfg.gap_pct != 0 && rng.chance(req_cfg.gap_pct))
          gap = rng.range(1, req_cfg.gap_max);
        if (gap != 0 || held || queue.size() == 0) begin
          if (gap != 0) gap--;
          req_valid_o <= 0;
        end else begin
          req_valid_o <= 1;
          req_o <= queue[0];
        end
      end
    end
  end

endmodule
