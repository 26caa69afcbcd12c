module slp_test_cover;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  typedef enum int {
    PhasePrepared,
    PhaseRunning,
    PhaseCompleting
  } phase_e;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "reset_phases": reset_phases();
      "escape_lengths": escape_lengths();
      "avc_dc_neighbors": avc_dc_neighbors();
      "hevc_shapes": hevc_shapes();
      "cmpl_ring_full": cmpl_ring_full();
      "axi_error_kinds": axi_error_kinds();
      "enc_term_value": enc_term_value();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  // wait for a condition of the testbench, failing after a bound
  task automatic settle(phase_e phase, slp_tb_job job);
    longint unsigned start;
    start = cycle;
    case (phase)
      PhasePrepared: tb_top.u_env.cycles(2000);
      PhaseRunning: begin
        while (!tb_top.u_syn.begin_cycle.exists(
            job.tag()
        ) && cycle - start < 50000)
        @(posedge tb_top.clk_i);
        check(tb_top.u_syn.begin_cycle.exists(job.tag()), "the job never began");
        tb_top.u_env.cycles(gen().range(20, 200));
      end
      default: begin
        while (!tb_top.u_syn.end_cycle.exists(
            job.tag()
        ) && cycle - start < 200000)
        @(posedge tb_top.clk_i);
        check(tb_top.u_syn.end_cycle.exists(job.tag()), "the job never ended");
        tb_top.u_env.cycles(20);
      end
    endcase
  endtask

  task automatic soft_reset();
    logic [ApbDataW-1:0] value;
    longint unsigned start;

    tb_top.u_env.monitor_on = 0;
    tb_top.u_apb.allow_waits = 1;
    tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
    tb_top.u_syn.expect_all_aborted();
    tb_top.u_syn.drop_unsent();
    start = cycle;
    do tb_top.u_apb.read(RegCtrl, value); while (value[CtrlSoftReset] && cycle - start < 100000);
    check(!value[CtrlSoftReset], "soft reset did not complete");
    while (tb_top.u_syn.owed() != 0 && cycle - start < 200000) tb_top.u_env.cycles(8);
    check(tb_top.u_syn.owed() == 0, "requests left unanswered by the soft reset");
    tb_top.u_apb.allow_waits = 0;
    tb_top.u_env.reg_write(RegIrqStatus, 32'h7F);
  endtask

  // the host and the parser forget the job while the reset is low, as the
  // interconnect does
  task automatic pin_reset();
    tb_top.u_env.monitor_on = 0;
    while (tb_top.u_apb.busy) @(posedge tb_top.clk_i);
    tb_top.rst_ni <= 1'b0;
    tb_top.mem_rst_ni <= 1'b0;
    tb_top.syn_rst_ni <= 1'b0;
    @(posedge tb_top.clk_i);
    tb_top.u_env.forget_jobs();
    repeat (4) @(posedge tb_top.clk_i);
    tb_top.rst_ni <= 1'b1;
    tb_top.mem_rst_ni <= 1'b1;
    tb_top.syn_rst_ni <= 1'b1;
    repeat (8) @(posedge tb_top.clk_i);
  endtask

  // Each reset in each phase of a job: queued with its begin held back, running with
  // requests still to come, and ended while its data writes wait 600 cycles for their
  // B. An exact job follows every reset.
  task automatic reset_phases();
    slp_tb_job job;
    slp_mem_cfg_t saved;

    saved = mem_cfg;
    for (int kind = 0; kind < 2; kind++) begin
      for (int phase = PhasePrepared; phase <= PhaseCompleting; phase++) begin
        tb_top.u_env.start();
        mem_cfg = saved;
        if (phase == PhaseCompleting) begin
          mem_cfg.wr_lat_min = 600;
          mem_cfg.wr_lat_max = 600;
        end
        job = tb_top.u_env.make_job(gen().hevc_throughput_job(6));
        job.play = (phase != PhasePrepared);
        tb_top.u_env.submit(job);
        settle(phase_e'(phase), job);
        note($sformatf(
             "%s reset with the job %s",
             (kind == 0) ? "pin" : "soft",
             (phase == PhasePrepared) ? "prepared" :
                       (phase == PhaseRunning) ? "running" : "completing"
             ));
        if (kind == 0) begin
          pin_reset();
        end else begin
          soft_reset();
          tb_top.u_env.forget_jobs();
        end

        mem_cfg = saved;
        tb_top.u_env.start();
        tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
        tb_top.u_env.finish_all();
      end
    end
  endtask

  // Every coeff_abs_level_remaining prefix length of H.265 at Rice parameter 0, and
  // every EG0 suffix prefix length of H.264, each from a block with a single
  // coefficient. A lone H.265 level codes its remainder above 3, and a lone H.264
  // level has its suffix prefix k at a magnitude of 14 + 2^k.
  task automatic escape_lengths();
    slp_job hevc;
    slp_job avc;
    slp_block blk;
    slp_unit_t unit;
    int level;

    tb_top.u_env.start();
    hevc = new(StdHevc, 0, 22);
    hevc.add_begin();
    for (int unsigned prefix = 0; prefix <= HevcRemPrefixMax; prefix++) begin
      blk = slp_block::hevc(2, 0, 0, 0, prefix);
      level = (prefix < 4) ? prefix + 3 : (1 << (prefix - 3)) + 5;
      blk.coef[0] = (prefix % 2 == 0) ? level : -level;
      hevc.add_residual(blk);
    end
    hevc.add_terminate(TermMustEnd, 1);

    avc = new(StdAvc, 0, 26);
    avc.add_begin();
    unit = '0;
    unit.intra = 1;
    unit.cbp = 6'b00_1111;
    avc.add_unit(unit);
    for (int unsigned index = 0; index < 16; index++) begin
      blk = slp_block::avc(2, index, 0, index);
      level = 14 + (1 << ((index < AvcEg0PrefixMax) ? index : AvcEg0PrefixMax));
      blk.coef[avc_slot(2, 0, 0)] = (index % 2 == 0) ? level : -level;
      avc.add_residual(blk);
    end
    avc.add_terminate(TermMustEnd, 1);

    tb_top.u_env.submit(tb_top.u_env.make_job(hevc));
    tb_top.u_env.submit(tb_top.u_env.make_job(avc));
    tb_top.u_env.finish_all();
  endtask

  // Intra16x16 macroblocks of a picture three macroblocks square whose luma DC blocks
  // are coded in a pattern that gives every left and above neighbor pair
  task automatic avc_dc_neighbors();
    bit coded[3][3] = '{'{0, 1, 0}, '{1, 0, 1}, '{1, 0, 1}};
    slp_job job;
    slp_block blk;
    slp_unit_t unit;

    tb_top.u_env.start();
    job = new(StdAvc, 0, 26);
    job.add_begin();
    for (int unsigned row = 0; row < 3; row++) begin
      for (int unsigned column = 0; column < 3; column++) begin
        if (row != 0 || column != 0) job.add_terminate(TermEndOfSlice, 0);
        unit = '0;
        unit.mb_x = 9'(column);
        unit.left_avail = (column != 0);
        unit.above_avail = (row != 0);
        unit.intra = 1;
        unit.intra16x16 = 1;
        job.add_unit(unit);
        blk = slp_block::avc(0, 0, 0, 3 * row + column);
        if (coded[row][column])
          blk.coef[avc_slot(0, 0, gen().below(16))] = gen().chance(50) ? 1 : -2;
        job.add_residual(blk);
      end
    end
    job.add_terminate(TermMustEnd, 1);
    tb_top.u_env.submit(tb_top.u_env.make_job(job));
    tb_top.u_env.finish_all();
  endtask

  // Seventeen short jobs back to back while the host holds the completion ring, so
  // that the last one ends with 16 records unread and waits for room
  task automatic cmpl_ring_full();
    logic [ApbDataW-1:0] head;

    tb_top.u_env.start();
    mem_fast();
    syn_cfg = '{0, 1, 100};
    tb_top.u_env.hold_cmpl = 1;
    for (int unsigned i = 0; i <= JobRing; i++)
      tb_top.u_env.submit(tb_top.u_env.make_job(gen().hevc_throughput_job(1)));
    for (int i = 0; i < 200; i++) begin
      tb_top.u_env.cycles(100);
      tb_top.u_env.reg_read(RegCmplHead, head);
      if (((head[4:0] - 5'(tb_top.u_env.cmpl_tail)) & 31) == JobRing) break;
    end
    check(((head[4:0] - 5'(tb_top.u_env.cmpl_tail)) & 31) == JobRing, $sformatf(
          "CMPL_HEAD %0d: the completion ring never filled", head));
    tb_top.u_env.cycles(2000);
    tb_top.u_env.hold_cmpl = 0;
    tb_top.u_env.finish_all();
  endtask

  // every H.265 size, component and scan in a job with sign data hiding, none of them
  // in transquant bypass
  task automatic hevc_shapes();
    slp_job job;

    tb_top.u_env.start();
    job = new(StdHevc, gen().range(0, 2), 22);
    job.sign_hiding = 1;
    job.add_begin();
    for (int unsigned log2_size = 2; log2_size <= 5; log2_size++)
      for (int unsigned c_idx = 0; c_idx <= 2; c_idx++)
        for (int unsigned scan = 0; scan <= 2; scan++)
          job.add_residual(gen().hevc_block(log2_size, c_idx, scan, 0, 1, 22, job.items.size()));
    job.add_terminate(TermMustEnd, 1);
    tb_top.u_env.submit(tb_top.u_env.make_job(job));
    tb_top.u_env.finish_all();
  endtask

  function automatic slp_tb_job failing(slp_err_e code, int unsigned blocks);
    slp_tb_job job;
    job = tb_top.u_env.make_job(gen().hevc_throughput_job(blocks));
    job.check_mode = JobCode;
    job.expect_code = code;
    return job;
  endfunction

  task automatic clean();
    tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
    tb_top.u_env.finish_all();
  endtask

  // SLVERR and DECERR on every stream: a running job's input and output, a
  // descriptor, the table header, a completion record and a saved set, then a
  // read and a write error in the same cycle
  task automatic axi_error_kinds();
    logic [1:0] kinds[2] = '{AxiRespSlvErr, AxiRespDecErr};
    slp_tb_job job;
    slp_tb_job victim;
    int unsigned paired;
    slp_job script;
    slp_item last;
    logic [ApbDataW-1:0] status;
    longint unsigned addr;
    int unsigned slot;
    bit ok;

    tb_top.u_env.start();
    foreach (kinds[k]) begin
      note($sformatf("error response %0d on every stream", kinds[k]));

      job = failing(ErrAxiRead, 12);
      job.any_not_run = 1;
      tb_top.u_env.place(job);
      if (Encoder)
        tb_top.u_mem.add_fault(job.record_addr + job.record_len * 3 / 4,
                               job.record_addr + job.record_len - 1, 0, kinds[k], 1);
      else
        tb_top.u_mem.add_fault(job.slice_addr + job.slice_len * 3 / 4,
                               job.slice_addr + job.slice_len - 1, 0, kinds[k], 1);
      // a job that fails before it runs leaves its begin waiting for the next head job
      tb_top.u_env.submit(job);
      tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();

      job = failing(ErrAxiWrite, 8);
      tb_top.u_mem.add_fault(tb_top.u_env.next_addr, BufferLimit, 1, kinds[k], 1);
      tb_top.u_env.submit(job);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
      clean();

      job = tb_top.u_env.make_job(gen().random_job());
      job.check_mode = JobCode;
      job.expect_code = ErrAxiRead;
      job.expect_not_run = 1;
      job.any_tag = 1;
      job.play = 0;
      addr = DescRingAddr + DescBytes * (tb_top.u_env.desc_tail % JobRing);
      tb_top.u_mem.add_fault(addr, addr + DescBytes - 1, 0, kinds[k], 1);
      tb_top.u_env.submit(job);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
      clean();

      tb_top.u_env.enable(0);
      tb_top.u_mem.add_fault(TableAddr, TableAddr + TableHeaderBytes - 1, 0, kinds[k], 1);
      tb_top.u_env.load_tables(ok);
      check(!ok, "table load with a read error reported success");
      tb_top.u_mem.clear_faults();
      tb_top.u_env.load_tables(ok);
      check(ok, "table load after a failed one did not complete");
      tb_top.u_env.enable(1);
      clean();

      // the failed completion holds the ring until CMPL_ERR_CLEAR, then is written again
      slot = tb_top.u_env.cmpl_tail % JobRing;
      addr = CmplRingAddr + CmplBytes * slot;
      tb_top.u_mem.add_fault(addr, addr + CmplBytes - 1, 1, kinds[k], 1);
      tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
      status = '0;
      for (int i = 0; i < 100 && !status[StatusCmplErr]; i++) begin
        tb_top.u_env.cycles(200);
        tb_top.u_env.reg_read(RegStatus, status);
      end
      check(status[StatusCmplErr], "no CMPL_ERR after an error response to a completion write");
      tb_top.u_env.set_ctrl(32'(1) << CtrlCmplErrClear);
      tb_top.u_env.reg_write(RegIrqStatus, 32'(1) << IrqCmplErr);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
      clean();

      // a saved-set write: the set is lost and the job completes with the write error
      script = gen().hevc_throughput_job(2);
      last = script.items.pop_back();
      script.save_wpp = 1;
      script.add_snapshot(SnapWpp);
      script.items.push_back(last);
      tb_top.u_env.factory.place_sets(script);
      tb_top.u_mem.add_fault(script.wpp_addr, script.wpp_addr + SnapBytes - 1, 1, kinds[k], 1);
      job = tb_top.u_env.make_job(script);
      job.model_result.saved_write_error(SnapWpp);
      job.skip_err_pos = 1;
      tb_top.u_env.submit(job);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
      clean();

      // a read error and a write error reported in the same cycle, as the memory pairs them
      paired = tb_top.u_mem.paired_errors;
      tb_top.u_mem.pair_errors = 1;

      // the running job's output and the prefetched job's initial states
      job = failing(ErrAxiWrite, 24);
      tb_top.u_mem.add_fault(tb_top.u_env.next_addr, BufferLimit, 1, kinds[k], 1);
      tb_top.u_env.submit(job);
      script = gen().hevc_job();
      script.slice_qp = (job.script.slice_qp + 7) % 52;
      victim = tb_top.u_env.make_job(script);
      victim.check_mode = JobCode;
      victim.expect_code = ErrAxiRead;
      victim.expect_not_run = 1;
      addr = TableAddr + init_block_offset(script.standard, script.init_type, script.slice_qp);
      tb_top.u_mem.add_fault(addr, addr + InitBlockBytes - 1, 0, kinds[k], 1);
      tb_top.u_env.submit(victim);
      tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
      check(tb_top.u_mem.paired_errors > paired, $sformatf(
            "no read and write error responses in one cycle for two jobs, response %0d", kinds[k]));

      // the input and the output of one job, which records the read error; the input fits
      // the read buffer, so its bursts do not wait for the output
      paired = tb_top.u_mem.paired_errors;
      job = failing(ErrAxiRead, 6);
      tb_top.u_env.place(job);
      if (Encoder) begin
        tb_top.u_mem.add_fault(job.record_addr + job.record_len * 3 / 4,
                               job.record_addr + job.record_len - 1, 0, kinds[k], 1);
        tb_top.u_mem.add_fault(job.slice_addr, job.slice_addr + job.slice_len - 1, 1, kinds[k],
                               1);
      end else begin
        tb_top.u_mem.add_fault(job.slice_addr + job.slice_len * 3 / 4,
                               job.slice_addr + job.slice_len - 1, 0, kinds[k], 1);
        tb_top.u_mem.add_fault(job.record_addr, job.record_addr + job.record_len - 1, 1,
                               kinds[k], 1);
      end
      tb_top.u_env.submit(job);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
      tb_top.u_mem.pair_errors = 0;
      check(tb_top.u_mem.paired_errors > paired, $sformatf(
            "no read and write error responses in one cycle for one job, response %0d", kinds[k]));
      clean();
    end
  endtask

  // encoder: a must-end terminate request of 0 in each of the 16 ring positions
  task automatic enc_term_value();
    slp_job script;
    slp_tb_job job;

    if (!Encoder) begin
      fail("enc_term_value runs on the encoder build only");
      return;
    end
    tb_top.u_env.start();
    for (int unsigned i = 0; i < JobRing; i++) begin
      script = gen().hevc_throughput_job(gen().range(1, 3));
      void'(script.items.pop_back());
      script.add_terminate(TermMustEnd, 0);
      job = tb_top.u_env.make_job(script);
      check(job.expect_code == ErrTermValue, $sformatf(
            "test construction: the model codes job %0d to %s",
            job.tag(),
            err_name(
                job.model_result.err
            )
            ));
      tb_top.u_env.submit(job);
    end
    tb_top.u_env.finish_all();
    clean();
  endtask

endmodule
