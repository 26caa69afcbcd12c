module slp_test_perf_avc;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  localparam int unsigned PictureWidth = 22;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "perf_avc_dec", "perf_avc_enc": perf(name);
      default: found = 0;
    endcase
  endtask

  // a 4x4 block with many nonzero coefficients and levels of a low QP
  function automatic slp_block dense_block(slp_gen gen, int unsigned cat, int unsigned blk_idx,
                                           int unsigned c_idx, int unsigned blk_tag, bit field);
    slp_block blk;
    int unsigned max_coeff;
    int unsigned weight;

    blk = slp_block::avc(cat, blk_idx, c_idx, blk_tag);
    max_coeff = avc_max_coeff(cat);
    for (int unsigned i = 0; i < max_coeff; i++) begin
      weight = (i * 128) / max_coeff;
      if (gen.chance(95 - (i * 50) / max_coeff))
        blk.coef[avc_slot(cat, field, i)] = (gen.chance(50) ? -1 : 1) * int'(gen.magnitude(weight));
    end
    if (blk.nonzero_count() == 0) blk.coef[avc_slot(cat, field, 0)] = gen.chance(50) ? -1 : 1;
    return blk;
  endfunction

  // coded macroblocks of one slice, every luma and chroma block present
  function automatic slp_job dense_job(slp_gen gen, int unsigned macroblocks);
    slp_job job;
    slp_unit_t unit;
    int unsigned first;
    int unsigned addr;

    job = new(StdAvc, gen.range(0, 3), 22);
    job.field_pic = gen.chance(30);
    job.add_begin();
    first = gen.below(2 * PictureWidth);

    for (int unsigned j = 0; j < macroblocks; j++) begin
      addr = first + j;
      unit = '0;
      unit.mb_x = 9'(addr % PictureWidth);
      unit.left_avail = (addr % PictureWidth != 0) && (j != 0);
      unit.above_avail = (addr >= first + PictureWidth);
      unit.intra = (job.init_type == 0) || gen.chance(40);
      unit.intra16x16 = unit.intra && gen.chance(40);
      unit.cbp = 6'h2F;

      if (j != 0) job.add_terminate(TermEndOfSlice, 0);
      job.add_unit(unit);
      if (unit.intra16x16) begin
        job.add_residual(dense_block(gen, 0, 0, 0, job.block_count(), job.field_pic));
        for (int unsigned b = 0; b < 16; b++)
        job.add_residual(dense_block(gen, 1, b, 0, job.block_count(), job.field_pic));
      end else begin
        for (int unsigned b = 0; b < 16; b++)
        job.add_residual(dense_block(gen, 2, b, 0, job.block_count(), job.field_pic));
      end
      for (int unsigned c = 1; c <= 2; c++)
      job.add_residual(dense_block(gen, 3, 0, c, job.block_count(), job.field_pic));
      for (int unsigned c = 1; c <= 2; c++)
      for (int unsigned b = 0; b < 4; b++)
      job.add_residual(dense_block(gen, 4, b, c, job.block_count(), job.field_pic));
    end
    job.add_terminate(TermMustEnd, 1);
    return job;
  endfunction

  // H.264 4:2:0 macroblocks with dense statistics, 100-cycle memory, back to back
  task automatic perf(string name);
    slp_tb_job jobs[$];
    slp_job script;
    int unsigned count;
    real rate;

    if (name != (Encoder ? "perf_avc_enc" : "perf_avc_dec")) begin
      fail($sformatf("%s runs on the %s build only", name, Encoder ? "decoder" : "encoder"));
      return;
    end
    if (!$value$plusargs("JOBS=%d", count)) count = 12;
    tb_top.u_env.start();
    mem_fixed_latency(100);
    syn_cfg = '{0, 1, 100};
    foreach (stall_cycles[cause]) stall_cycles[cause] = 0;

    for (int unsigned i = 0; i < count; i++) begin
      script = dense_job(tb_top.u_env.gen, tb_top.u_env.gen.range(2, 6));
      jobs.push_back(tb_top.u_env.make_job(script));
    end
    foreach (jobs[i]) tb_top.u_env.submit(jobs[i]);
    tb_top.u_env.finish_all(20_000_000);

    foreach (jobs[i])
      check(jobs[i].got.code == ErrNone, $sformatf(
            "job %0d ended with %s", jobs[i].tag(), err_name(jobs[i].got.code)));
    rate = tb_top.u_test_perf.measure(jobs);
    note($sformatf("throughput: %0.3f bins per cycle, no target is set for H.264", rate));
    tb_top.u_test_perf.stall_breakdown(jobs);
  endtask

endmodule
