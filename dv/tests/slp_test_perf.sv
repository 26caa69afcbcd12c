module slp_test_perf;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
  localparam real Target = 1.8;
`else
  localparam bit Encoder = 1'b0;
  localparam real Target = 1.4;
`endif

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "perf_dec", "perf_enc": perf(name);
      default: found = 0;
    endcase
  endtask

  // H.265 16x16 and 32x32 residual jobs at QP 22, 100-cycle memory, back to back
  task automatic perf(string name);
    slp_tb_job jobs[$];
    slp_job script;
    int unsigned count;
    real rate;

    if (name != (Encoder ? "perf_enc" : "perf_dec")) begin
      fail($sformatf("%s runs on the %s build only", name, Encoder ? "decoder" : "encoder"));
      return;
    end
    if (!$value$plusargs("JOBS=%d", count)) count = 16;
    tb_top.u_env.start();
    mem_fixed_latency(100);
    syn_cfg = '{0, 1, 100};
    foreach (stall_cycles[cause]) stall_cycles[cause] = 0;

    // slices of 6 to 20 blocks, about 2 to 12 KB of slice data
    for (int unsigned i = 0; i < count; i++) begin
      script = tb_top.u_env.gen.hevc_throughput_job(tb_top.u_env.gen.range(6, 20));
      jobs.push_back(tb_top.u_env.make_job(script));
    end
    foreach (jobs[i]) tb_top.u_env.submit(jobs[i]);
    tb_top.u_env.finish_all(20_000_000);

    rate = measure(jobs);
    note($sformatf("throughput: %0.3f bins per cycle, target %0.1f", rate, Target));
    check(rate >= Target, $sformatf("%0.3f bins per cycle, below the target %0.1f", rate, Target));
    stall_breakdown(jobs);
  endtask

  // bins per cycle from the first begin to the last end, with the totals noted
  function automatic real measure(slp_tb_job jobs[$]);
    longint unsigned bin_total;
    longint unsigned blocks;
    longint unsigned bytes;
    longint unsigned first;
    longint unsigned last;
    longint unsigned span;
    real rate;

    bin_total = 0;
    blocks = 0;
    bytes = 0;
    foreach (jobs[i]) begin
      bin_total += jobs[i].got.regular_bins + jobs[i].got.bypass_bins + jobs[i].got.term_bins;
      blocks += jobs[i].got.blocks;
      bytes += jobs[i].got.stream_bytes;
    end
    first = tb_top.u_syn.begin_cycle.exists(jobs[0].tag()) ?
        tb_top.u_syn.begin_cycle[jobs[0].tag()] : 0;
    last = tb_top.u_syn.end_cycle.exists(jobs[$].tag()) ? tb_top.u_syn.end_cycle[jobs[$].tag()] :
        cycle;
    span = (last > first) ? last - first : 1;
    rate = real'(bin_total) / real'(span);
    note($sformatf(
         "throughput: %0d jobs, %0d blocks, %0d slice bytes, %0d bins in %0d cycles",
         jobs.size(),
         blocks,
         bytes,
         bin_total,
         span
         ));
    return rate;
  endfunction

  // Each running cycle has exactly one cause, so the causes must add up to the cycles
  // that the completion records report for the jobs.
  task automatic stall_breakdown(slp_tb_job jobs[$]);
    string causes[7] = '{"issue", "window", "forward", "memory", "init", "walk", "syntax"};
    longint unsigned record_cycles;
    longint unsigned cause_cycles;
    longint unsigned count;

    record_cycles = 0;
    foreach (jobs[i]) record_cycles += jobs[i].got.cycles;
    cause_cycles = 0;
    foreach (causes[i]) begin
      count = stall_cycles.exists(causes[i]) ? stall_cycles[causes[i]] : 0;
      cause_cycles += count;
      note($sformatf(
           "stall breakdown: %-8s %8d cycles %5.1f%%",
           causes[i],
           count,
           (record_cycles == 0) ? 0.0 : 100.0 * real'(count) / real'(record_cycles)
           ));
    end
    note($sformatf(
         "stall breakdown: %0d cycles by cause, %0d in the completion records",
         cause_cycles,
         record_cycles
         ));
    check(cause_cycles == record_cycles, $sformatf(
          "stall causes add up to %0d cycles, the completion records to %0d",
          cause_cycles,
          record_cycles
          ));
  endtask

endmodule
