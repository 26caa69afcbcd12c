module slp_rdo_tb_rsp
  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         rsp_valid_i,
    output logic         rsp_ready_o,
    input  slp_rdo_rsp_t rsp_i
);

  slp_rng rng = new(64'h7E50);
  slp_stretcher stretcher = new(64'h7E51);
  longint unsigned last_result = 0;
  longint unsigned candidate_cycles[$];
  bit record_cycles = 0;

  function automatic void seed(longint unsigned value);
    rng = new(value ^ 64'h7E50_0001);
    stretcher = new(value ^ 64'h7E50_0002);
  endfunction

  initial rsp_ready_o = 0;

  logic held_q;
  slp_rdo_rsp_t rsp_q;

  always @(posedge clk_i) begin
    slp_rdo_result_t want;
    string diff;
    bit ready;
    if (!rst_ni) begin
      rsp_ready_o <= 0;
      held_q <= 0;
    end else begin
      check(!$isunknown(rsp_valid_i), "result valid unknown");

      // a result stays on the stream until it is taken
      if (held_q) begin
        check(rsp_valid_i === 1'b1, "result valid dropped before ready");
        check(rsp_i === rsp_q, $sformatf(
              "result changed while waiting for ready: %s, then %s", rsp_image(rsp_q), rsp_image(
              rsp_i)));
      end

      if (rsp_valid_i && rsp_ready_o) begin
        last_result = cycle;
        if (rdo_model == null || rdo_model.expected.size() == 0) begin
          fail($sformatf("result that the model does not expect: %s", rsp_image(rsp_i)));
        end else begin
          want = rdo_model.expected.pop_front();
          diff = rsp_diff(want, rsp_i);
          check(diff == "", $sformatf("result %0d: %s", results_checked, diff));
          results_checked++;
          results_seen[int'(rsp_i.kind)]++;
          if (record_cycles && rsp_i.kind == RspCandidate) candidate_cycles.push_back(cycle);
        end
      end
      held_q <= rsp_valid_i && !rsp_ready_o;
      rsp_q  <= rsp_i;

      ready = rng.below(100) < rsp_cfg.ready_pct;
      rsp_ready_o <= ready && !stretcher.held(StretchRsp);
    end
  end

endmodule
