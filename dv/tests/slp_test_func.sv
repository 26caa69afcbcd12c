module slp_test_func;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

  int unsigned job_count;

  task automatic run(input string name, output bit found);
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 0;
    found = 1;
    case (name)
      "random": random();
      "thesis": thesis();
      "avc_ctx": avc_ctx();
      "hevc_sizes": hevc_sizes();
      "sign_hiding": sign_hiding();
      "last_final": last_final();
      "escape": escape();
      "same_ctx": same_ctx();
      "all_coded": all_coded();
      "ring": ring();
      "wavefront": wavefront();
      "avc_widths": avc_widths();
      "terminate_pcm": terminate_pcm();
      "stalls": stalls();
      default: found = 0;
    endcase
  endtask

  // shorthands
  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  function automatic slp_tb_job job_of(slp_job script);
    return tb_top.u_env.make_job(script);
  endfunction

  task automatic submit(slp_tb_job job);
    tb_top.u_env.submit(job);
  endtask

  task automatic run_scripts(slp_job scripts[$], bit log_writes = 0);
    slp_tb_job jobs[$];
    string msg;

    tb_top.u_env.model.keep_trace = log_writes;
    foreach (scripts[i]) begin
      jobs.push_back(job_of(scripts[i]));
      jobs[i].log_writes = log_writes;
      submit(jobs[i]);
    end
    tb_top.u_env.finish_all();
    if (log_writes) foreach (jobs[i]) check_trace(jobs[i]);
  endtask

  // the context written for every regular bin, against the model's trace
  function automatic void check_trace(slp_tb_job job);
    string msg;
    if (!ctx_expect.exists(job.tag()) || job.check_mode != JobExact) return;
    if (!ctx_expect[job.tag()].finished) begin
      fail($sformatf("job %0d never started on the context bank", job.tag()));
      return;
    end
    msg = ctx_trace_check(job.model_result.ctx_init, job.model_result.bin_trace,
                          ctx_expect[job.tag()].writes);
    if (msg != "") fail($sformatf("job %0d context trace: %s", job.tag(), msg));
  endfunction

  // an H.265 job of the given blocks, each behind its cbf bin
  function automatic slp_job hevc_job(slp_block blocks[$], bit sign_hiding, int unsigned qp = 26,
                                      int init_type = -1);
    slp_job job;
    job = new(StdHevc, (init_type < 0) ? gen().range(0, 2) : init_type, qp);
    job.sign_hiding = sign_hiding;
    job.zero_prefix = gen().range(0, 2);
    job.add_begin();
    foreach (blocks[i]) begin
      if (i != 0) job.add_terminate(TermEndOfSlice, 0);
      if (gen().chance(30)) gen().syntax_bins(job, HevcSaoMerge, HevcTransformSkip + 1);
      job.add_regular((blocks[i].c_idx == 0) ? HevcCbfLuma : HevcCbfChroma, 1);
      blocks[i].blk_tag = i;
      if (sign_hiding) hevc_apply_sign_hiding(blocks[i]);
      job.add_residual(blocks[i]);
    end
    job.add_terminate(TermMustEnd, 1);
    return job;
  endfunction

  // one H.264 macroblock; blocks not given are drawn at random
  function automatic void avc_mb(slp_job job, slp_unit_t unit, bit first, slp_block given[string]);
    int unsigned cbp_luma;
    int unsigned cbp_chroma;
    string key;

    cbp_luma   = unit.cbp[3:0];
    cbp_chroma = unit.cbp[5:4];
    if (!first) job.add_terminate(TermEndOfSlice, 0);
    job.add_unit(unit);
    if (unit.skip || unit.ipcm) return;
    if (unit.intra16x16) begin
      add_avc(job, given, "dc", 0, 0, 0);
      if (cbp_luma == 15)
        for (int b = 0; b < 16; b++) add_avc(job, given, $sformatf("ac%0d", b), 1, b, 0);
    end else begin
      for (int b = 0; b < 16; b++)
      if ((cbp_luma >> (b / 4)) & 1) add_avc(job, given, $sformatf("l%0d", b), 2, b, 0);
    end
    if (cbp_chroma != 0)
      for (int c = 1; c <= 2; c++) add_avc(job, given, $sformatf("cdc%0d", c), 3, 0, c);
    if (cbp_chroma == 2)
      for (int c = 1; c <= 2; c++)
      for (int b = 0; b < 4; b++) add_avc(job, given, $sformatf("cac%0d_%0d", c, b), 4, b, c);
  endfunction

  function automatic void add_avc(slp_job job, slp_block given[string], string key,
                                  int unsigned cat, int unsigned blk_idx, int unsigned c_idx);
    slp_block blk;
    if (given.exists(key)) begin
      blk = given[key].copy();
      blk.cat = cat;
      blk.blk_idx = blk_idx;
      blk.c_idx = (cat >= 3) ? c_idx : 0;
    end else begin
      blk = gen().avc_block(cat, blk_idx, c_idx, 0, job.field_pic);
    end
    blk.blk_tag = job.block_count();
    job.add_residual(blk);
  endfunction

  function automatic slp_unit_t unit_of(int unsigned mb_x, bit left, bit above, bit intra16x16,
                                        int unsigned cbp_luma, int unsigned cbp_chroma);
    slp_unit_t unit;
    unit = '0;
    unit.mb_x = 9'(mb_x);
    unit.left_avail = left;
    unit.above_avail = above;
    unit.intra = 1;
    unit.intra16x16 = intra16x16;
    unit.cbp = 6'(cbp_chroma * 16 + cbp_luma);
    return unit;
  endfunction

  // random jobs of both standards, or of one with +STD=avc or +STD=hevc, with random
  // bus and port timing
  task automatic random();
    slp_job scripts[$];
    int unsigned count;
    string standard;
    count = (job_count != 0) ? job_count : 30;
    if (!$value$plusargs("STD=%s", standard)) standard = "both";
    if (!(standard inside {"both", "avc", "hevc"}))
      fail($sformatf("no standard named %s", standard));
    tb_top.u_env.start();
    for (int unsigned i = 0; i < count; i++) begin
      case (standard)
        "avc":   scripts.push_back(gen().avc_job());
        "hevc":  scripts.push_back(gen().hevc_job());
        default: scripts.push_back(gen().random_job());
      endcase
    end
    run_scripts(scripts);
  endtask

  // Ghent thesis appendix B: EG0 and UEG0 tables, the worked 4x4 example
  task automatic thesis();
    int unsigned value[$];
    string code[$];
    int coef[16];
    int sig_ctx[16];
    int last_ctx[16];
    int unsigned init_ctx[$];
    bit init_mps[$];
    int unsigned init_p[$];
    slp_bank_t bank;
    slp_block given[string];
    slp_block blk;
    slp_job script;
    slp_tb_job job;
    string sigmap;
    int unsigned want[$];
    int unsigned seen[$];
    int unsigned k;
    int unsigned raster;

    thesis_eg0_rows(value, code);
    foreach (value[i])
      check(eg_bins(value[i], 0) == code[i], $sformatf(
            "EG0 of %0d: %s, thesis table B.2 has %s", value[i], eg_bins(value[i], 0), code[i]));
    thesis_ueg0_rows(value, code);
    foreach (value[i])
      check(avc_ueg0_bins(value[i]) == code[i], $sformatf(
            "UEG0 of %0d: %s, thesis table B.3 has %s", value[i], avc_ueg0_bins(value[i]), code[i]
            ));

    // initial states of the example's contexts, I slice at QP 30
    thesis_example_init(init_ctx, init_mps, init_p);
    bank = init_bank(StdAvc, 0, ThesisInitQp);
    foreach (init_ctx[i])
      check(bank[init_ctx[i]] == {init_mps[i], 6'(init_p[i])}, $sformatf(
            "init state of ctx %0d: %02h, thesis table B.12 has mps %0d state %0d",
            init_ctx[i],
            bank[init_ctx[i]],
            init_mps[i],
            init_p[i]
            ));

    tb_top.u_env.start();
    tb_top.u_env.model.keep_trace = 1;

    // the example as luma block 0 of an I macroblock, UEG0 rows in block 1
    thesis_example_block(coef);
    blk = slp_block::avc(2, 0);
    foreach (coef[i]) blk.coef[i] = coef[i];
    given["l0"] = blk;
    blk = slp_block::avc(2, 1);
    thesis_ueg0_rows(value, code);
    foreach (value[i])
      blk.coef[avc_scan(0, i)] = (i % 2 == 0) ? int'(value[i]) + 1 : -int'(value[i]) - 1;
    given["l1"] = blk;
    given["l2"] = slp_block::avc(2, 2);
    given["l3"] = slp_block::avc(2, 3);

    script = new(StdAvc, 0, ThesisInitQp);
    script.add_begin();
    avc_mb(script, unit_of(0, 0, 0, 0, 1, 0), 1, given);
    script.add_terminate(TermMustEnd, 1);
    job = job_of(script);
    job.log_writes = 1;
    submit(job);
    tb_top.u_env.finish_all();
    check_trace(job);

    // significance map contexts of the example, table B.11 in coding order
    thesis_example_ctx(sig_ctx, last_ctx);
    sigmap = thesis_example_sigmap();
    k = 0;
    for (int unsigned pos = 0; pos < 15 && k < sigmap.len(); pos++) begin
      raster = avc_scan(0, pos);
      want.push_back(sig_ctx[raster]);
      if (sigmap[k] == "1") begin
        k++;
        want.push_back(last_ctx[raster]);
        if (sigmap[k] == "1") break;
      end
      k++;
    end
    if (ctx_expect.exists(job.tag())) begin
      foreach (ctx_expect[job.tag()].writes[w]) begin
        if (ctx_expect[job.tag()].writes[w].count == 0) continue;
        if (ctx_expect[job.tag()].writes[w].addr0 inside {[134 : 148], [195 : 209]})
          seen.push_back(ctx_expect[job.tag()].writes[w].addr0);
        if (ctx_expect[job.tag()].writes[w].count == 2 &&
            ctx_expect[job.tag()].writes[w].addr1 inside {[134 : 148], [195 : 209]})
          seen.push_back(ctx_expect[job.tag()].writes[w].addr1);
      end
      check(seen.size() >= want.size(), $sformatf(
            "thesis example: %0d significance map writes, table B.11 gives %0d",
            seen.size(),
            want.size()
            ));
      foreach (want[i])
      if (i < seen.size())
        check(seen[i] == want[i], $sformatf(
              "thesis example bin %0d of the significance map on ctx %0d, table B.11 gives %0d",
              i,
              seen[i],
              want[i]
              ));
    end
    if (job.model_result.blocks.size() != 0) begin
      foreach (coef[i])
      check(job.model_result.blocks[0].coef[i] == coef[i], $sformatf(
            "thesis example coefficient %0d decodes to %0d, thesis has %0d",
            i,
            job.model_result.blocks[0].coef[i],
            coef[i]
            ));
    end
  endtask

  // R5: every H.264 category and scan position, frame and field
  task automatic avc_ctx();
    slp_job scripts[$];
    slp_job script;
    slp_block given[string];
    slp_block blk;
    int unsigned max_coeff;
    int unsigned n;
    int unsigned mb;
    slp_tb_job jobs[$];
    slp_ctx_write_t row;
    int unsigned addr;

    tb_top.u_env.start();
    tb_top.u_env.model.keep_trace = 1;
    for (int field = 0; field < 2; field++) begin
      for (int unsigned cat = 0; cat <= 4; cat++) begin
        script = new(StdAvc, 0, gen().range(10, 45));
        script.field_pic = field;
        script.add_begin();
        max_coeff = avc_max_coeff(cat);
        mb = 0;
        // block j of the category has its last coefficient at list position j
        for (int unsigned j = 0; j < max_coeff; j += n) begin
          given.delete();
          n = 0;
          case (cat)
            0: begin
              given["dc"] = ladder(cat, field, j);
              avc_mb(script, unit_of(mb, mb != 0, 0, 1, 0, 0), mb == 0, given);
              n = 1;
            end
            1: begin
              for (int b = 0; b < 16; b++)
              given[$sformatf("ac%0d", b)] = ladder(cat, field, (j + b) % max_coeff);
              given["dc"] = slp_block::avc(0);
              avc_mb(script, unit_of(mb, mb != 0, 0, 1, 15, 0), mb == 0, given);
              n = max_coeff;
            end
            2: begin
              for (int b = 0; b < 16; b++)
              given[$sformatf("l%0d", b)] = ladder(cat, field, (j + b) % max_coeff);
              avc_mb(script, unit_of(mb, mb != 0, 0, 0, 15, 0), mb == 0, given);
              n = max_coeff;
            end
            3: begin
              given["cdc1"] = ladder(cat, field, j);
              given["cdc2"] = ladder(cat, field, (j + 1) % max_coeff);
              avc_mb(script, unit_of(mb, mb != 0, 0, 0, 0, 1), mb == 0, given);
              n = 1;
            end
            default: begin
              for (int c = 1; c <= 2; c++)
              for (int b = 0; b < 4; b++)
              given[$sformatf("cac%0d_%0d", c, b)] =
                  ladder(cat, field, (j + 4 * (c - 1) + b) % max_coeff);
              given["cdc1"] = slp_block::avc(3, 0, 1);
              given["cdc2"] = slp_block::avc(3, 0, 2);
              avc_mb(script, unit_of(mb, mb != 0, 0, 0, 0, 2), mb == 0, given);
              n = 8;
            end
          endcase
          mb++;
        end
        script.add_terminate(TermMustEnd, 1);
        jobs.push_back(job_of(script));
        jobs[$].log_writes = 1;
        submit(jobs[$]);
      end
    end
    tb_top.u_env.finish_all();

    // per-bin contexts, then the ranges that the standard's ctxBlockCatOffset gives
    foreach (jobs[i]) begin
      check_trace(jobs[i]);
      if (!ctx_expect.exists(jobs[i].tag())) continue;
      foreach (ctx_expect[jobs[i].tag()].writes[w]) begin
        row = ctx_expect[jobs[i].tag()].writes[w];
        for (int s = 0; s < row.count; s++) begin
          addr = (s == 0) ? row.addr0 : row.addr1;
          check(sig_last_ok(i % 5, i / 5, addr), $sformatf(
                "category %0d %s job %0d wrote ctx %0d, outside its significance and last ranges",
                i % 5,
                (i / 5) ? "field" : "frame",
                jobs[i].tag(),
                addr
                ));
        end
      end
    end
  endtask

  // significance and last contexts of one category, from H.264 table 9-40
  function automatic bit sig_last_ok(int unsigned cat, bit field, int unsigned addr);
    int unsigned cat_offset[5] = '{0, 15, 29, 44, 47};
    int unsigned sig_base;
    int unsigned last_base;
    int unsigned top;

    sig_base = field ? AvcSigFieldOffset : AvcSigFrameOffset;
    last_base = field ? AvcLastFieldOffset : AvcLastFrameOffset;
    top = (cat == 3) ? 2 : avc_max_coeff(cat) - 2;
    if (addr inside {[AvcSigFrameOffset : AvcLastFrameOffset + 60],
                     [AvcSigFieldOffset : AvcLastFieldOffset + 60]})
      return addr inside {[sig_base + cat_offset[cat] : sig_base + cat_offset[cat] + top],
                          [last_base + cat_offset[cat] : last_base + cat_offset[cat] + top]};
    return 1;
  endfunction

  // a block with list positions 0 to last significant, levels 1 and 2
  function automatic slp_block ladder(int unsigned cat, bit field, int unsigned last);
    slp_block blk;
    blk = slp_block::avc(cat);
    for (int unsigned k = 0; k <= last; k++)
    blk.coef[avc_slot(cat, field, k)] = ((k % 3) == 0) ? -1 : 1 + int'(k % 2);
    return blk;
  endfunction

  // every H.265 size, component and scan
  task automatic hevc_sizes();
    slp_job scripts[$];
    slp_block blocks[$];
    bit tq_bypass;

    tb_top.u_env.start();
    for (int sh = 0; sh < 2; sh++) begin
      for (int unsigned log2_size = 2; log2_size <= 5; log2_size++) begin
        blocks.delete();
        for (int unsigned c = 0; c <= 2; c++)
        for (int unsigned scan = 0; scan <= 2; scan++) begin
          tq_bypass = gen().chance(20);
          blocks.push_back(gen().hevc_block(log2_size, c, scan, tq_bypass, 0, gen().range(12, 40)));
        end
        scripts.push_back(hevc_job(blocks, sh));
      end
    end
    run_scripts(scripts, 1);
  endtask

  // sign data hiding with first and last positions three and four apart
  task automatic sign_hiding();
    slp_job   scripts[$];
    slp_block blocks [$];
    slp_block blk;

    tb_top.u_env.start();
    for (int rep = 0; rep < 2; rep++) begin
      blocks.delete();
      for (int unsigned distance = 3; distance <= 4; distance++)
      for (int unsigned log2_size = 2; log2_size <= 5; log2_size++)
      for (int unsigned scan = 0; scan <= 2; scan++) begin
        blk = gen().corner_sign_hiding(distance, log2_size, scan);
        blk.c_idx = gen().below(3);
        if (rep == 1 && gen().chance(30)) blk.tq_bypass = 1;
        blocks.push_back(blk);
      end
      scripts.push_back(hevc_job(blocks, 1));
      blocks.delete();
      for (int unsigned distance = 3; distance <= 4; distance++)
      blocks.push_back(gen().corner_sign_hiding(distance, 2, gen().below(3)));
      scripts.push_back(hevc_job(blocks, 0));
    end
    run_scripts(scripts);
  endtask

  // 32x32 blocks whose last coefficient sits at the final scan position
  task automatic last_final();
    slp_job   scripts[$];
    slp_block blocks [$];
    tb_top.u_env.start();
    for (int sh = 0; sh < 2; sh++) begin
      blocks.delete();
      for (int unsigned c = 0; c <= 2; c++)
      for (int unsigned scan = 0; scan <= 2; scan++)
      blocks.push_back(gen().corner_last_final(5, c, scan, sh));
      scripts.push_back(hevc_job(blocks, sh));
    end
    run_scripts(scripts, 1);
  endtask

  // the longest legal escape codes of both standards
  task automatic escape();
    slp_job scripts[$];
    slp_block blocks[$];
    slp_block given[string];
    slp_block blk;
    slp_job script;
    slp_unit_t unit;

    tb_top.u_env.start();
    for (int rep = 0; rep < 3; rep++) begin
      blocks.delete();
      blocks.push_back(gen().corner_longest_escape(StdHevc));
      blk = gen().corner_longest_escape(StdHevc);
      foreach (blk.coef[i]) blk.coef[i] = -blk.coef[i];
      if (blk.coef[0] == 32768) blk.coef[0] = 32767;
      blocks.push_back(blk);
      blocks.push_back(gen().hevc_block(3, 0, 0, 0, 0, 22));
      scripts.push_back(hevc_job(blocks, 0));

      blk = gen().corner_longest_escape(StdAvc);
      given.delete();
      given[$sformatf("l%0d", blk.blk_idx)] = blk;
      blk = slp_block::avc(2);
      blk.coef[avc_scan(0, 15)] = 32767;
      blk.coef[avc_scan(0, 0)] = -32767;
      given[$sformatf("l%0d", (rep*5)%16)] = blk;
      script = new(StdAvc, gen().range(0, 3), gen().range(0, 51));
      script.add_begin();
      avc_mb(script, unit_of(0, 0, 0, 0, 15, gen().below(3)), 1, given);
      script.add_terminate(TermMustEnd, 1);
      scripts.push_back(script);
    end
    run_scripts(scripts, 1);
  endtask

  // R1: pairs of bins on one context
  task automatic same_ctx();
    slp_job scripts[$];
    slp_block blocks[$];
    slp_block blk;
    int unsigned scan[$];

    tb_top.u_env.start();
    hevc_scan(2, 0, scan);
    for (int rep = 0; rep < 3; rep++) begin
      blocks.delete();
      for (int unsigned log2_size = 3; log2_size <= 5; log2_size++) begin
        // sub-block 0 alone and dense: sig runs on one context, gt1 runs at set 0
        blk = slp_block::hevc(log2_size, 0, 0);
        foreach (scan[p])
        blk.set(scan[p] % 4, scan[p] / 4, (gen().chance(50) ? -1 : 1) * int'(gen().range(2, 6)));
        blocks.push_back(blk);
        // ones only: greater1Ctx climbs to 3 and stays there
        blk = slp_block::hevc(log2_size, gen().below(3), 0);
        foreach (scan[p]) blk.set(scan[p] % 4, scan[p] / 4, gen().chance(50) ? -1 : 1);
        blocks.push_back(blk);
        blk = slp_block::hevc(log2_size, 0, 0);
        for (int unsigned y = 0; y < 4; y++)
        for (int unsigned x = 0; x < 4; x++)
        blk.set(blk.side() - 4 + x, y, gen().chance(50) ? -1 : 1);
        blocks.push_back(blk);
      end
      blocks.push_back(gen().corner_last_final(5, 0, 0, 0));
      blk = slp_block::hevc(5, 0, 0);
      blk.set(31, 30, 1);
      blk.set(30, 31, 3);
      blocks.push_back(blk);
      blocks.push_back(slp_block::hevc(2, 0, gen().below(3)));
      foreach (scan[p]) blocks[$].set(scan[p] % 4, scan[p] / 4, gen().chance(50) ? -1 : 1);
      scripts.push_back(hevc_job(blocks, rep == 1));
    end
    run_scripts(scripts, 1);
  endtask

  // R4: every sub-block of 32x32 and 16x16 blocks coded, slow B and write backpressure
  task automatic all_coded();
    slp_job   scripts[$];
    slp_block blocks [$];
    slp_block blk;

    tb_top.u_env.start();
    mem_cfg.wr_lat_min = 60;
    mem_cfg.wr_lat_max = 100;
    mem_cfg.b_gap_pct = 70;
    mem_cfg.w_ready_pct = 30;
    mem_cfg.aw_ready_pct = 30;
    for (int rep = 0; rep < 3; rep++) begin
      blocks.delete();
      for (int b = 0; b < 3; b++) begin
        blk = gen().hevc_block((b == 2) ? 4 : 5, 0, 0, 0, 0, 4);
        for (int unsigned ys = 0; ys < blk.side() / 4; ys++)
        for (int unsigned xs = 0; xs < blk.side() / 4; xs++)
        if (!blk.sub_coded(xs, ys))
          blk.set(xs * 4 + gen().below(4), ys * 4 + gen().below(4), gen().chance(50) ? -1 : 1);
        blocks.push_back(blk);
      end
      scripts.push_back(hevc_job(blocks, rep == 2));
    end
    run_scripts(scripts);
  endtask

  // back-to-back jobs, a full descriptor ring and a full completion ring
  task automatic ring();
    slp_job scripts[$];
    slp_tb_job jobs[$];
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] head;

    tb_top.u_env.start();
    tb_top.u_env.gen.max_mbs = 4;
    tb_top.u_env.gen.max_cus = 3;

    // back to back on a fast bus and a busy parser
    mem_fast();
    syn_cfg = '{0, 1, 100};
    for (int i = 0; i < 24; i++) scripts.push_back(gen().random_job());
    run_scripts(scripts);

    // sixteen descriptors while the engine is disabled; a seventeenth tail write is ignored
    mem_cfg = '{1, 30, 1, 30, 80, 80, 80, 10, 10, 50};
    syn_cfg = '{10, 4, 80};
    tb_top.u_env.enable(0);
    for (int i = 0; i < JobRing; i++) begin
      jobs.push_back(job_of(gen().random_job()));
      submit(jobs[i]);
    end
    tb_top.u_env.reg_read(RegDescTail, value);
    check(value == 32'(tb_top.u_env.desc_tail), $sformatf(
          "DESC_TAIL reads %0d with a full ring", value));
    tb_top.u_env.reg_write(RegDescTail, (tb_top.u_env.desc_tail + 1) % 32);
    tb_top.u_env.reg_read(RegDescTail, value);
    check(value == 32'(tb_top.u_env.desc_tail), $sformatf(
          "DESC_TAIL moved to %0d beyond sixteen descriptors", value));
    tb_top.u_env.enable(1);
    tb_top.u_env.finish_all();

    // completion ring full: the host stops reading, the seventeenth job must wait
    tb_top.u_env.hold_cmpl = 1;
    for (int i = 0; i < JobRing + 2; i++) submit(job_of(gen().random_job()));
    for (int i = 0; i < 200; i++) begin
      tb_top.u_env.reg_read(RegCmplHead, head);
      if (((head[4:0] - tb_top.u_env.cmpl_tail) & 31) == JobRing) break;
      tb_top.u_env.cycles(500);
    end
    check(((head[4:0] - tb_top.u_env.cmpl_tail) & 31) == JobRing, $sformatf(
          "completion ring did not fill: head %0d tail %0d", head, tb_top.u_env.cmpl_tail));
    tb_top.u_env.cycles(3000);
    tb_top.u_env.reg_read(RegCmplHead, head);
    check(((head[4:0] - tb_top.u_env.cmpl_tail) & 31) == JobRing, $sformatf(
          "completion head %0d ran past the host tail %0d", head, tb_top.u_env.cmpl_tail));
    tb_top.u_env.hold_cmpl = 0;
    tb_top.u_env.finish_all();
    tb_top.u_env.reg_read(RegJobCount, value);
    check(value == 32'(tb_top.u_env.completed), $sformatf(
          "JOB_COUNT reads %0d after %0d completions", value, tb_top.u_env.completed));
  endtask

  // A CTU row of an H.265 wavefront substream, restoring the set at init_addr when it is
  // not 0, with a wavefront set after CTU snapshot_after. The row ends its slice segment
  // when dep_addr is not 0, and then saves a dependent-slice set there.
  function automatic slp_job wavefront_row(longint unsigned init_addr, int unsigned ctus,
                                           int snapshot_after, longint unsigned wpp_addr,
                                           longint unsigned dep_addr, int unsigned qp);
    slp_job job;
    job = new(StdHevc, 1, qp);
    job.sign_hiding = 1;
    job.init_saved = (init_addr != 0);
    job.init_addr = init_addr;
    job.save_wpp = (snapshot_after >= 0);
    job.wpp_addr = wpp_addr;
    job.save_dep = (dep_addr != 0);
    job.dep_addr = dep_addr;
    job.add_begin();
    for (int unsigned c = 0; c < ctus; c++) begin
      if (c != 0) job.add_terminate(TermEndOfSlice, 0);
      gen().syntax_bins(job, HevcSaoMerge, HevcTransformSkip + 1);
      for (int b = 0; b < 2; b++) begin
        job.add_regular(HevcCbfLuma, 1);
        job.add_residual(gen().hevc_block(gen().range(2, 4), 0, 0, 0, 1, 22, job.block_count()));
      end
      if (int'(c) == snapshot_after) job.add_snapshot(SnapWpp);
    end
    if (dep_addr != 0) job.add_terminate(TermEndOfSlice, 1, 1);
    else job.add_terminate(TermMustEnd, 1);
    return job;
  endfunction

  function automatic longint unsigned take_set();
    return tb_top.u_env.factory.take_set();
  endfunction

  // R3: wavefront rows restoring the row above, dependent segments, a set restored after
  // other jobs and after a failed writer, and a set that the host wrote itself
  task automatic wavefront();
    slp_job scripts[$];
    slp_job script;
    slp_job cut;
    slp_tb_job job;
    byte unsigned image[$];
    longint unsigned sets[$];
    longint unsigned dep;

    tb_top.u_env.start();

    // rows of one picture, each restoring the row above after its second CTU
    for (int r = 0; r < 4; r++) sets.push_back(take_set());
    scripts.push_back(wavefront_row(0, 4, 1, sets[0], 0, 30));
    for (int r = 1; r < 4; r++) scripts.push_back(wavefront_row(sets[r-1], 4, 1, sets[r], 0, 30));

    // dependent slice segments, each restoring the set at the end of the one before
    dep = take_set();
    scripts.push_back(wavefront_row(0, 3, -1, 0, dep, 27));
    scripts.push_back(wavefront_row(dep, 2, -1, 0, take_set(), 27));
    run_scripts(scripts);

    // a set restored once its writer has completed, and again two jobs later
    scripts.delete();
    sets[0] = take_set();
    scripts.push_back(wavefront_row(0, 3, 1, sets[0], 0, 35));
    run_scripts(scripts);
    tb_top.u_env.cycles(2000);
    scripts.delete();
    scripts.push_back(wavefront_row(sets[0], 3, -1, 0, 0, 35));
    scripts.push_back(gen().hevc_job());
    scripts.push_back(wavefront_row(sets[0], 2, -1, 0, 0, 35));
    run_scripts(scripts);

    // a writer that fails after its snapshot still leaves the set
    sets[1] = take_set();
    script = wavefront_row(0, 3, 0, sets[1], 0, 33);
    cut = script.copy();
    cut.items.pop_back();
    cut.add_abort(ErrParserAbort);
    cut.add_terminate(TermMustEnd, 1);
    job = tb_top.u_env.make_cut_job(script, cut);
    check(job.check_mode == JobCode && job.expect_code == ErrParserAbort,
          "model: the aborted writer should end ErrParserAbort");
    submit(job);
    scripts.delete();
    scripts.push_back(wavefront_row(sets[1], 2, -1, 0, 0, 33));
    run_scripts(scripts);

    // a set as the host wrote it, with bit 7 set in some bytes
    sets[2] = take_set();
    for (int unsigned c = 0; c < SnapBytes; c++) image.push_back(8'(gen().below(256)));
    tb_top.u_env.preload_set(sets[2], image);
    scripts.delete();
    scripts.push_back(wavefront_row(sets[2], 3, 1, take_set(), 0, 33));
    run_scripts(scripts);
  endtask

  // R14: pictures 1, 2, 3 and 45 macroblocks wide, slices starting in mid-row
  task automatic avc_widths();
    int unsigned widths[4] = '{1, 2, 3, 45};
    int unsigned width;
    int unsigned total;
    int unsigned first;
    int unsigned count;
    slp_job scripts[$];
    slp_job script;
    slp_block none[string];
    slp_unit_t unit;
    int unsigned addr;

    tb_top.u_env.start();
    foreach (widths[w]) begin
      width = widths[w];
      total = (width == 45) ? 2 * width + 7 : 4 * width + 1;
      first = 0;
      while (first < total) begin
        count = gen().range(1, (width == 45) ? 40 : 3 * width);
        if (first + count > total) count = total - first;
        script = new(StdAvc, gen().range(0, 3), gen().range(16, 40));
        script.field_pic = gen().chance(30);
        script.add_begin();
        for (int unsigned j = 0; j < count; j++) begin
          addr = first + j;
          unit = '0;
          unit.mb_x = 9'(addr % width);
          unit.left_avail = (addr % width != 0) && (j != 0);
          unit.above_avail = (addr >= first + width);
          unit.intra = (script.init_type == 0) || gen().chance(40);
          unit.skip = !unit.intra && gen().chance(20);
          unit.ipcm = unit.intra && gen().chance(3);
          unit.intra16x16 = unit.intra && !unit.ipcm && gen().chance(30);
          unit.cbp = (unit.skip || unit.ipcm) ? 6'd0 : 6'(gen(
              ).below(3) * 16 + (unit.intra16x16 ? (gen().chance(50) ? 15 : 0) : gen().below(16)));
          if (unit.ipcm) begin
            if (j != 0) script.add_terminate(TermEndOfSlice, 0);
            script.add_unit(unit);
            gen().pcm(script, 384);
          end else begin
            avc_mb(script, unit, j == 0, none);
          end
        end
        script.add_terminate(TermMustEnd, 1);
        scripts.push_back(script);
        first += count;
      end
    end
    run_scripts(scripts);
  endtask

  // end_of_slice and I_PCM terminate bins of both values, PCM samples, re-initialization
  task automatic terminate_pcm();
    slp_job scripts[$];
    slp_job script;
    slp_tb_job jobs[$];
    slp_tb_job job;
    slp_block none[string];
    slp_unit_t unit;
    int unsigned last;

    tb_top.u_env.start();
    for (int rep = 0; rep < 4; rep++) begin
      script = new(StdAvc, 0, gen().range(20, 40));
      script.add_begin();
      for (int unsigned mb = 0; mb < 6; mb++) begin
        unit = unit_of(mb, mb != 0, 0, 0, gen().below(16), gen().below(3));
        if (mb % 3 == 1) begin
          unit.ipcm = 1;
          unit.cbp  = 0;
          if (mb != 0) script.add_terminate(TermEndOfSlice, 0);
          script.add_unit(unit);
          gen().pcm(script, (rep % 2 == 0) ? 384 : gen().range(1, 30));
        end else begin
          avc_mb(script, unit, mb == 0, none);
          script.add_terminate(TermPcm, 0);
        end
      end
      script.add_terminate(TermMustEnd, 1);
      scripts.push_back(script);

      script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
      script.add_begin();
      for (int c = 0; c < 5; c++) begin
        if (c != 0) script.add_terminate(TermEndOfSlice, 0);
        if (c % 2 == 1) gen().pcm(script, gen().range(1, 60));
        else script.add_terminate(TermPcm, 0);
        script.add_regular(HevcCbfLuma, 1);
        script.add_residual(gen().hevc_block(gen().range(2, 4), 0, 0, 0, 0, 22, script.block_count()
                            ));
      end
      script.add_terminate(TermMustEnd, 1);
      scripts.push_back(script);
    end

    // the job ends on an end_of_slice bin of 1; it behaves as the final terminate
    foreach (scripts[i]) begin
      job = job_of(scripts[i]);
      if (i % 2 == 1) begin
        last = job.script.items.size() - 1;
        job.script.items[last].req.term = TermEndOfSlice;
      end
      jobs.push_back(job);
      submit(job);
    end
    tb_top.u_env.finish_all();
  endtask

  // R10: long legal stalls on the bus and the syntax port never time out
  task automatic stalls();
    slp_job scripts[$];
    tb_top.u_env.start();
    mem_cfg = '{60, 100, 60, 100, 25, 25, 25, 60, 60, 50};
    syn_cfg = '{50, 60, 15};
    tb_top.u_env.gen.max_mbs = 6;
    tb_top.u_env.gen.max_cus = 5;
    for (int i = 0; i < 8; i++) scripts.push_back(gen().random_job());
    run_scripts(scripts);
  endtask

endmodule
