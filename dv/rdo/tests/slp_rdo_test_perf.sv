`ifndef SLP_RDO_STALL
`define SLP_RDO_STALL tb_rdo.u_dut.stall_cause
`endif

module slp_rdo_test_perf;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

  initial rdo_test_modules++;

  initial begin
    bit found;
    wait (rdo_test_go);
    run(rdo_test_name, found);
    if (found) rdo_test_claims++;
    rdo_test_done++;
  end

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "rdo_perf": perf(64);
      default: found = 0;
    endcase
  endtask

  // stall causes of the cost engine's input while the measurement runs
  bit measuring = 0;
  longint unsigned cause_cycles[6];
  longint unsigned span_cycles = 0;
  slp_rdo_stall_t cause;

  // a netlist has no stall cause net, so its counts stay zero
`ifndef SLP_GATES
  assign cause = `SLP_RDO_STALL;
`endif

  always @(posedge tb_rdo.clk_i) begin
    if (measuring && tb_rdo.rst_ni) begin
      span_cycles++;
      if (cause.request) cause_cycles[0]++;
      if (cause.walk) cause_cycles[1]++;
      if (cause.overlay) cause_cycles[2]++;
      if (cause.merge) cause_cycles[3]++;
      if (cause.command) cause_cycles[4]++;
      if (cause.pick) cause_cycles[5]++;
    end
  end

  // H.265 16x16 and 32x32 blocks at QP 22 as candidates, 100-cycle memory, no gaps
  task automatic perf(int unsigned candidates);
    string names[6] = '{"request", "walk", "overlay", "merge", "command", "pick"};
    slp_rdo_cand cands[$];
    slp_rdo_cand cand;
    slp_rdo_item list[$];
    slp_gen gen;
    longint unsigned bin_total;
    longint unsigned first;
    longint unsigned last;
    longint unsigned gaps;
    longint unsigned widest;
    real rate;
    string line;

    mem_fixed_latency(100);
    req_cfg.gap_pct = 0;
    rsp_cfg.ready_pct = 100;
    tb_rdo.u_env.host.load_tables();
    gen = tb_rdo.u_env.stim.gen;
    tb_rdo.u_env.host.setup_init(StdHevc, 0, 22, 1, 0);
    tb_rdo.u_env.host.drain();
    bin_total = tb_rdo.u_env.model.regular_count + tb_rdo.u_env.model.bypass_count +
        tb_rdo.u_env.model.term_count;

    for (int unsigned d = 0; d < candidates / 4; d++) begin
      cands.delete();
      for (int unsigned i = 0; i < 4; i++) begin
        cand = new(StdHevc);
        cand.distortion = gen.below(1 << 16);
        cand.block(gen.hevc_block(gen.chance(50) ? 4 : 5, 0, 0, 0, 1, 22, i));
        cands.push_back(cand);
      end
      list.delete();
      decision_items(tb_rdo.u_env.host.take_tag(), 1 << 12, gen.chance(50), cands, list);
      tb_rdo.u_env.host.send(list);
    end
    bin_total = tb_rdo.u_env.model.regular_count + tb_rdo.u_env.model.bypass_count +
        tb_rdo.u_env.model.term_count - bin_total;

    tb_rdo.u_rsp.candidate_cycles.delete();
    tb_rdo.u_rsp.record_cycles = 1;
    @(posedge tb_rdo.clk_i iff tb_rdo.req_valid && tb_rdo.req_ready);
    first = cycle;
    measuring = 1;
    tb_rdo.u_env.host.drain();
    measuring = 0;
    last = tb_rdo.u_rsp.last_result;
    tb_rdo.u_rsp.record_cycles = 0;

    gaps = 0;
    widest = 0;
    for (int unsigned i = 1; i < tb_rdo.u_rsp.candidate_cycles.size(); i++) begin
      gaps += tb_rdo.u_rsp.candidate_cycles[i] - tb_rdo.u_rsp.candidate_cycles[i-1];
      if (tb_rdo.u_rsp.candidate_cycles[i] - tb_rdo.u_rsp.candidate_cycles[i-1] > widest)
        widest = tb_rdo.u_rsp.candidate_cycles[i] - tb_rdo.u_rsp.candidate_cycles[i-1];
    end
    rate = real'(bin_total) / real'((last > first) ? last - first : 1);
    line = "";
    foreach (names[i]) line = {line, $sformatf(" %s %0d", names[i], cause_cycles[i])};
    note($sformatf(
         "rdo throughput: %0d candidates, %0d bins in %0d cycles, %0.3f bins per cycle, %0.1f cycles between candidate results (widest %0d); stall cycles of %0d:%s",
         candidates, bin_total, last - first, rate,
         real'(gaps) / real'((tb_rdo.u_rsp.candidate_cycles.size() > 1) ?
                             tb_rdo.u_rsp.candidate_cycles.size() - 1 : 1), widest, span_cycles,
         line));
    check(bin_total != 0 && tb_rdo.u_rsp.candidate_cycles.size() == candidates, $sformatf(
          "%0d candidate results timed of %0d", tb_rdo.u_rsp.candidate_cycles.size(), candidates));
  endtask

endmodule

bind tb_rdo slp_rdo_test_perf u_slp_rdo_test_perf ();
