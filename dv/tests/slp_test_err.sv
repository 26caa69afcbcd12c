module slp_test_err;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  int unsigned job_count;

  task automatic run(input string name, output bit found);
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 0;
    found = 1;
    case (name)
      "err_arith_range": err_arith_range();
      "err_egk_prefix": err_egk_prefix();
      "err_level_range": err_level_range();
      "err_underrun": err_underrun();
      "err_trailing": err_trailing();
      "err_term_value": err_term_value();
      "err_record_overflow": err_record_overflow();
      "err_axi_read": err_axi_read();
      "err_axi_write": err_axi_write();
      "err_watchdog": err_watchdog();
      "err_bus_timeout": err_bus_timeout();
      "err_desc": err_desc();
      "err_tables": err_tables();
      "err_snapshot": err_snapshot();
      "err_request": err_request();
      "err_parser_abort": err_parser_abort();
      "err_host_abort": err_host_abort();
      "err_prefetch_slice": err_prefetch_slice();
      "err_prefetch_init": err_prefetch_init();
      "err_late_write": err_late_write();
      "err_cmpl_write": err_cmpl_write();
      "corrupt": corrupt();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  task automatic submit(slp_tb_job job);
    tb_top.u_env.submit(job);
  endtask

  // a small clean job that must follow every failed one exactly
  task automatic clean(int unsigned count = 1);
    for (int unsigned i = 0; i < count; i++) submit(tb_top.u_env.make_job(gen().random_job()));
  endtask

  // a decoder job on hand-made bytes, expected to fail with code
  function automatic slp_tb_job bad_job(slp_job script, byte unsigned bytes[$], slp_err_e code);
    slp_tb_job job;
    tb_top.u_env.tag_script(script);
    job = tb_top.u_env.dec_job_bytes(script, bytes);
    check(job.model_result.err == code, $sformatf(
          "test construction: the model decodes job %0d to %s, not %s",
          script.tag,
          err_name(
              job.model_result.err
          ),
          err_name(
              code
          )
          ));
    job.check_mode = JobCode;
    job.expect_code = code;
    job.check_err_pos = 1;
    return job;
  endfunction

  function automatic slp_job hevc_script(slp_block blocks[$], int unsigned qp = 30);
    slp_job script;
    script = new(StdHevc, gen().range(0, 2), qp);
    script.add_begin();
    foreach (blocks[i]) begin
      script.add_regular(HevcCbfLuma, 1);
      blocks[i].blk_tag = i;
      script.add_residual(blocks[i]);
    end
    script.add_terminate(TermMustEnd, 1);
    return script;
  endfunction

  function automatic slp_job avc_script(slp_block blk);
    slp_job script;
    slp_unit_t unit;
    script = new(StdAvc, 0, 28);
    script.add_begin();
    unit = '0;
    unit.intra = 1;
    unit.cbp = 6'(1 << (blk.blk_idx / 4));
    script.add_unit(unit);
    for (int unsigned b = (blk.blk_idx / 4) * 4; b < (blk.blk_idx / 4) * 4 + 4; b++) begin
      if (b == blk.blk_idx) script.add_residual(blk);
      else script.add_residual(slp_block::avc(2, b));
    end
    script.add_terminate(TermMustEnd, 1);
    return script;
  endfunction

  function automatic slp_job tiny_script();
    slp_job script;
    script = new(StdHevc, 0, 30);
    script.add_begin();
    script.add_regular(HevcSplitCu, 0);
    script.add_regular(HevcSplitCu + 1, 1);
    script.add_terminate(TermMustEnd, 1);
    return script;
  endfunction

  // an initial offset of 511 and of 510, and a re-initialization after PCM samples
  task automatic err_arith_range();
    byte unsigned bytes[$];
    byte unsigned prefix[$];
    slp_job script;
    slp_job head;
    int unsigned at;

    tb_top.u_env.start();
    bytes = '{8'hFF, 8'h80, 8'h12, 8'h34, 8'h56, 8'h78};
    submit(bad_job(tiny_script(), bytes, ErrArithRange));
    clean();
    bytes = '{8'hFF, 8'h00, 8'h12, 8'h34, 8'h56, 8'h78};
    submit(bad_job(tiny_script(), bytes, ErrArithRange));
    clean();

    head = new(StdHevc, 0, 30);
    head.add_begin();
    for (int i = 0; i < 5; i++) head.add_regular(HevcSplitCu + i % 3, i % 2);
    head.add_terminate(TermPcm, 1);
    raw_encode(head, prefix);
    script = head.copy();
    script.add_raw(8, 8'h5A, 1, 1);
    for (int i = 0; i < 5; i++) script.add_regular(HevcSplitCu + i % 3, i % 2);
    script.add_terminate(TermMustEnd, 1);
    raw_encode(script, bytes);
    at = prefix.size();
    check(at + 2 < bytes.size() && bytes[at] == 8'h5A,
          "test construction: PCM sample not found after the flushed prefix");
    if (at + 2 < bytes.size()) begin
      bytes[at+1] = 8'hFF;
      bytes[at+2] = 8'hFF;
    end
    submit(bad_job(script, bytes, ErrArithRange));
    clean();
    tb_top.u_env.finish_all();
  endtask

  // prefixes one longer than the standards' longest legal escape
  task automatic err_egk_prefix();
    byte unsigned bytes[$];
    slp_block blk;
    slp_block blocks[$];
    slp_job script;

    tb_top.u_env.start();
    blk = gen().corner_longest_escape(StdHevc);
    foreach (blk.coef[i]) if (blk.coef[i] == -32768) blk.coef[i] = -70000;
    blocks.push_back(gen().hevc_block(3, 0, 0, 0, 0, 22));
    blocks.push_back(blk);
    script = hevc_script(blocks);
    raw_encode(script, bytes);
    submit(bad_job(script, bytes, ErrEgkPrefix));
    clean();

    blk = slp_block::avc(2, gen().below(16));
    blk.coef[avc_scan(0, 3)] = 2;
    blk.coef[avc_scan(0, 1)] = 70000;
    script = avc_script(blk);
    raw_encode(script, bytes);
    submit(bad_job(script, bytes, ErrEgkPrefix));
    clean();
    tb_top.u_env.finish_all();
  endtask

  // levels just outside the 16-bit range with legal prefixes
  task automatic err_level_range();
    byte unsigned bytes[$];
    slp_block blk;
    slp_block blocks[$];
    slp_job script;
    int levels[2] = '{-32769, 32768};

    tb_top.u_env.start();
    foreach (levels[l]) begin
      blk = gen().corner_longest_escape(StdHevc);
      foreach (blk.coef[i]) if (blk.coef[i] == -32768) blk.coef[i] = levels[l];
      blocks.delete();
      blocks.push_back(blk);
      script = hevc_script(blocks);
      raw_encode(script, bytes);
      submit(bad_job(script, bytes, ErrLevelRange));
      clean();

      blk = slp_block::avc(2, gen().below(16));
      blk.coef[avc_scan(0, 0)] = levels[l];
      script = avc_script(blk);
      raw_encode(script, bytes);
      submit(bad_job(script, bytes, ErrLevelRange));
      clean();
    end
    tb_top.u_env.finish_all();
  endtask

  // slice data cut short of the final terminate bin
  task automatic err_underrun();
    slp_job script;
    byte unsigned bytes[$];
    int unsigned done;

    tb_top.u_env.start();
    tb_top.u_env.gen.must_end_percent = 100;
    done = 0;
    for (int tries = 0; tries < 40 && done < 4; tries++) begin
      script = gen().random_job();
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, bytes);
      repeat (gen().range(1, 3)) if (bytes.size() > 2) void'(bytes.pop_back());
      script.tag = 0;
      tb_top.u_env.tag_script(script);
      if (tb_top.u_env.scratch.decode(script, bytes).err != ErrSliceUnderrun) continue;
      submit(bad_job(script, bytes, ErrSliceUnderrun));
      clean();
      done++;
    end
    check(done == 4, "test construction: too few truncated slices end in ErrSliceUnderrun");
    tb_top.u_env.finish_all();
  endtask

  // bytes after the stop bit: nonzero alignment bits, a stray byte, cabac_zero_words
  task automatic err_trailing();
    slp_job script;
    slp_tb_job good;
    byte unsigned bytes[$];
    byte unsigned clean_bytes[$];
    byte unsigned last;

    tb_top.u_env.start();
    for (int rep = 0; rep < 3; rep++) begin
      script = gen().random_job();
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, clean_bytes);

      bytes = clean_bytes;
      bytes.push_back(8'(gen().range(1, 255)));
      script.tag = 0;
      submit(bad_job(script.copy(), bytes, ErrTrailing));
      clean();

      bytes = clean_bytes;
      last  = bytes[bytes.size()-1];
      if ((last & 8'h01) == 0) begin
        bytes[bytes.size()-1] = last | 8'h01;
        submit(bad_job(script.copy(), bytes, ErrTrailing));
        clean();
      end

      // cabac_zero_words are legal padding
      bytes = clean_bytes;
      repeat (gen().range(
          1, 3
      )) begin
        bytes.push_back(8'h00);
        bytes.push_back(8'h00);
        bytes.push_back(8'h03);
      end
      script.tag = 0;
      tb_top.u_env.tag_script(script);
      good = tb_top.u_env.dec_job_bytes(script.copy(), bytes);
      check(good.model_result.err == ErrNone, $sformatf(
            "test construction: the model rejects cabac_zero_words: %s",
            err_name(
                good.model_result.err
            )
            ));
      submit(good);
    end
    tb_top.u_env.finish_all();
  endtask

  // R7: a TermMustEnd bin that decodes 0
  task automatic err_term_value();
    slp_job script;
    slp_job cut;
    byte unsigned bytes[$];
    int last_eos;
    int unsigned done;

    tb_top.u_env.start();
    done = 0;
    for (int tries = 0; tries < 40 && done < 4; tries++) begin
      script   = gen().random_job();
      last_eos = -1;
      foreach (script.items[i])
      if (script.items[i].req.op == SynTerminate && script.items[i].req.term == TermEndOfSlice &&
            script.items[i].req.value[0] == 0)
        last_eos = i;
      if (last_eos < 0) continue;
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, bytes);
      cut = script.copy();
      while (cut.items.size() > last_eos + 1) void'(cut.items.pop_back());
      cut.items[last_eos].req.term = TermMustEnd;
      cut.tag = 0;
      submit(bad_job(cut, bytes, ErrTermValue));
      clean();
      done++;
    end
    check(done == 4, "test construction: too few scripts with an end_of_slice bin of 0");
    tb_top.u_env.finish_all();
  endtask

  // records beyond the capacity
  task automatic err_record_overflow();
    slp_job script;
    slp_tb_job job;
    slp_result probe;
    byte unsigned bytes[$];
    tb_top.u_env.start();
    for (int rep = 0; rep < 3; rep++) begin
      script = gen().hevc_job();
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, bytes);
      probe = tb_top.u_env.scratch.decode(script, bytes);
      script.record_capacity = ((probe.record_bytes / 2) / BeatBytes) * BeatBytes + BeatBytes;
      script.tag = 0;
      job = tb_top.u_env.make_job(script);
      check(job.expect_code == ErrRecordOverflow, $sformatf(
            "test construction: model gives %s", err_name(job.expect_code)));
      submit(job);
      clean();
    end
    tb_top.u_env.finish_all();
  endtask

  // a long clean job, for errors that must land while a job runs
  function automatic slp_job long_script(int unsigned blocks = 12);
    return gen().hevc_throughput_job(blocks);
  endfunction

  function automatic slp_tb_job failing(slp_job script, slp_err_e code, bit any_not_run = 0);
    slp_tb_job job;
    job = tb_top.u_env.make_job(script);
    job.check_mode = JobCode;
    job.expect_code = code;
    job.any_not_run = any_not_run;
    return job;
  endfunction

  // SLVERR and DECERR on input data, on a descriptor and on the table header
  task automatic err_axi_read();
    slp_tb_job job;
    logic [ApbDataW-1:0] status;
    bit ok;

    tb_top.u_env.start();

    // input data of a running job
    job = failing(long_script(), ErrAxiRead, 1);
    tb_top.u_env.place(job);
    if (Encoder)
      tb_top.u_mem.add_fault(job.record_addr + job.record_len * 3 / 4,
                             job.record_addr + job.record_len - 1, 0, AxiRespSlvErr, 1);
    else
      tb_top.u_mem.add_fault(job.slice_addr + job.slice_len * 3 / 4,
                             job.slice_addr + job.slice_len - 1, 0, AxiRespDecErr, 1);
    submit(job);
    clean(2);
    tb_top.u_env.finish_all();
    tb_top.u_mem.clear_faults();

    // the descriptor itself: the record carries no trustworthy tag
    job = tb_top.u_env.make_job(gen().random_job());
    job.check_mode = JobCode;
    job.expect_code = ErrAxiRead;
    job.expect_not_run = 1;
    job.any_tag = 1;
    job.play = 0;
    tb_top.u_mem.add_fault(
        DescRingAddr + DescBytes * (tb_top.u_env.desc_tail % JobRing),
        DescRingAddr + DescBytes * (tb_top.u_env.desc_tail % JobRing) + DescBytes - 1, 0,
        AxiRespSlvErr, 1);
    submit(job);
    clean(2);
    tb_top.u_env.finish_all();
    tb_top.u_mem.clear_faults();

    // the table header: tables invalid until the next load
    tb_top.u_env.enable(0);
    tb_top.u_mem.add_fault(TableAddr, TableAddr + TableHeaderBytes - 1, 0, AxiRespSlvErr, 1);
    tb_top.u_env.load_tables(ok);
    check(!ok, "table load with a read error reported success");
    tb_top.u_env.reg_read(RegStatus, status);
    check(!status[StatusTablesValid], "tables valid after a table load with a read error");
    tb_top.u_mem.clear_faults();
    tb_top.u_env.load_tables(ok);
    check(ok, "table load after a failed one did not complete");
    tb_top.u_env.enable(1);
    clean(2);
    tb_top.u_env.finish_all();
  endtask

  // SLVERR on output data of a running job
  task automatic err_axi_write();
    slp_tb_job job;
    tb_top.u_env.start();
    for (int rep = 0; rep < 2; rep++) begin
      job = failing(long_script(8), ErrAxiWrite);
      if (Encoder) tb_top.u_mem.add_fault(tb_top.u_env.next_addr, BufferLimit, 1, AxiRespSlvErr, 1);
      else
        tb_top.u_mem.add_fault(tb_top.u_env.next_addr, BufferLimit, 1,
                               rep ? AxiRespDecErr : AxiRespSlvErr, 1);
      submit(job);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
      clean(2);
      tb_top.u_env.finish_all();
    end
  endtask

  // a tiny watchdog budget against a long job, then the default again
  task automatic err_watchdog();
    slp_tb_job job;
    tb_top.u_env.start();
    tb_top.u_env.reg_write(RegWdogBase, 40);
    tb_top.u_env.reg_write(RegWdogPerByte, 0);
    tb_top.u_env.reg_write(RegWdogPerBlock, 0);
    job = failing(long_script(6), ErrWatchdog);
    submit(job);
    tb_top.u_env.finish_all();
    tb_top.u_env.reg_write(RegWdogBase, WdogBaseReset);
    tb_top.u_env.reg_write(RegWdogPerByte, WdogPerByteReset);
    tb_top.u_env.reg_write(RegWdogPerBlock, WdogPerBlockReset);
    clean(3);
    tb_top.u_env.finish_all();
  endtask

  // a slave that never answers: bus timeout, a drain that hangs, the pin reset
  task automatic err_bus_timeout();
    slp_tb_job job;
    logic [ApbDataW-1:0] value;
    longint unsigned start;

    tb_top.u_env.start();
    tb_top.u_env.reg_write(RegBusTimeout, 3000);
    job = failing(long_script(6), ErrBusTimeout, 1);
    if (Encoder) tb_top.u_mem.add_fault(tb_top.u_env.next_addr, BufferLimit, 0, AxiRespOkay, 1, 1);
    else tb_top.u_mem.add_fault(tb_top.u_env.next_addr, BufferLimit, 0, AxiRespOkay, 1, 1);
    submit(job);
    tb_top.u_env.finish_all(200_000);
    tb_top.u_env.reg_read(RegStatus, value);
    check(value[StatusBusHang], "no BUS_HANG with the bus timeout");

    // the hung read is still outstanding, so a soft reset cannot drain
    tb_top.u_env.monitor_on = 0;
    tb_top.u_apb.allow_waits = 1;
    tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
    start = cycle;
    do begin
      tb_top.u_env.cycles(200);
      tb_top.u_env.reg_read(RegStatus, value);
    end while (!value[StatusBusHang] && cycle - start < 20000);
    check(value[StatusBusHang], "no BUS_HANG after a soft reset with a read that never returns");
    tb_top.u_env.reg_read(RegIrqStatus, value);
    check(value[IrqBusHang], "IRQ_STATUS.BUS_HANG not set");

    // only the pin reset clears it
    tb_top.pin_reset();
    tb_top.u_env.forget_jobs();
    tb_top.u_apb.allow_waits = 0;
    tb_top.u_env.cycles(4);
    tb_top.u_env.reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS reads %h after the pin reset", value));
    tb_top.u_env.start();
    clean(3);
    tb_top.u_env.finish_all();
  endtask

  // every descriptor check; a begin for a job that never ran, then exact jobs
  task automatic err_desc();
    slp_tb_job   job;
    slp_desc_t   desc;
    int unsigned cases;

    tb_top.u_env.start();
    cases = Encoder ? 18 : 19;
    for (int unsigned c = 0; c < cases; c++) begin
      job = tb_top.u_env.make_job(gen().random_job());
      tb_top.u_env.place(job);
      desc = tb_top.u_env.desc_of(job);
      case (c)
        0: desc.ctrl.standard = 2'd2;
        1: desc.ctrl.standard = 2'd3;
        2: begin
          desc.ctrl.standard = StdHevc;
          desc.ctrl.init_type = 2'd3;
          desc.ctrl.field_pic = 0;
          desc.ctrl.sign_hiding = 0;
        end
        3: desc.ctrl.slice_qp = 6'(gen().range(52, 63));
        4: desc.ctrl.zero_prefix = 2'd3;
        5: desc.record_addr_lo = desc.record_addr_lo | 32'(gen().range(1, 15));
        6: desc.record_len = desc.record_len + gen().range(1, 15);
        7: begin
          desc.ctrl.standard = StdHevc;
          desc.ctrl.init_type = 2'd0;
          desc.ctrl.sign_hiding = 0;
          desc.ctrl.field_pic = 1;
        end
        8: begin
          desc.ctrl.standard = StdAvc;
          desc.ctrl.field_pic = 0;
          desc.ctrl.sign_hiding = 1;
        end
        9: desc.ctrl.reserved15 = 1;
        10: begin
          int unsigned bit_index = gen().below(94);
          if (bit_index < 64) desc.reserved[bit_index] = 1;
          else desc.save_rsvd[bit_index-64] = 1;
        end
        11: desc.slice_addr_hi_rsvd[gen().below(24)] = 1;
        12: desc.record_addr_hi_rsvd[gen().below(24)] = 1;
        13: begin
          desc.ctrl.init_saved = 1;
          desc.init_addr_lo = 32'h3000 + 32'(gen().range(1, 511));
        end
        14: begin
          desc.save_wpp = 1;
          desc.wpp_addr_lo = 32'h1000 + 32'(BeatBytes * gen().range(1, 31));
        end
        15: begin
          desc.save_dep = 1;
          desc.dep_addr_lo = 32'h2000 + 32'(gen().range(1, 511));
        end
        16: desc.init_addr_hi_rsvd[gen().below(24)] = 1;
        17: begin
          if (gen().chance(50)) desc.wpp_addr_hi_rsvd[gen().below(24)] = 1;
          else desc.dep_addr_hi_rsvd[gen().below(24)] = 1;
        end
        default: desc.slice_len = 0;
      endcase
      job.raw_desc = 1;
      job.desc = desc;
      job.check_mode = JobCode;
      job.expect_code = ErrDesc;
      job.expect_not_run = 1;
      job.play = (c % 2 == 0);
      submit(job);
      clean();
    end
    tb_top.u_env.finish_all();
  endtask

  // jobs without tables; a table load rejected while busy
  task automatic err_tables();
    slp_tb_job job;
    logic [ApbDataW-1:0] value;
    bit ok;

    // no job follows it, so a begin for it would wait: the script is not played
    tb_top.u_env.start(0);
    job = tb_top.u_env.make_job(gen().random_job());
    job.check_mode = JobCode;
    job.expect_code = ErrTablesInvalid;
    job.expect_not_run = 1;
    job.play = 0;
    submit(job);
    tb_top.u_env.finish_all();

    tb_top.u_env.enable(0);
    tb_top.u_env.load_tables(ok);
    check(ok, "table load did not complete");
    tb_top.u_env.enable(1);

    // a load while a job runs is refused and changes nothing
    submit(tb_top.u_env.make_job(long_script(10)));
    tb_top.u_env.cycles(300);
    tb_top.u_env.reg_write(RegIrqStatus, 32'(1) << IrqTableError);
    tb_top.u_env.set_ctrl(32'(1) << CtrlTableLoad);
    tb_top.u_env.cycles(50);
    tb_top.u_env.reg_read(RegIrqStatus, value);
    check(value[IrqTableError], "TABLE_LOAD while busy did not set TABLE_ERROR");
    tb_top.u_env.reg_read(RegStatus, value);
    check(value[StatusTablesValid], "tables invalid after a refused load");
    clean(2);
    tb_top.u_env.finish_all();
  endtask

  // Snapshots of a kind that the descriptor does not enable, by request and by save_end,
  // each followed by an exact job. The decoder reads the bytes of the script with the kind
  // enabled, so that its data never runs out first.
  task automatic err_snapshot();
    slp_job script;
    slp_job whole;
    slp_tb_job job;
    slp_item kept[$];
    slp_snap_e kind;

    tb_top.u_env.start();
    for (int rep = 0; rep < 6; rep++) begin
      script = gen().hevc_job();
      kept.delete();
      foreach (script.items[i]) begin
        script.items[i].req.save_end = 0;
        if (script.items[i].req.op != SynSnapshot) kept.push_back(script.items[i]);
      end
      script.items = kept;
      kind = (rep % 2 == 0) ? SnapWpp : SnapDep;
      script.save_wpp = (rep < 2) && kind == SnapDep;
      script.save_dep = (rep < 2) && kind == SnapWpp;
      void'(script.items.pop_back());
      if (rep < 4) begin
        script.add_snapshot(kind);
        script.add_terminate(TermMustEnd, 1);
      end else begin
        script.save_wpp = (rep == 5);
        script.add_terminate(TermEndOfSlice, 1, 1);
      end
      tb_top.u_env.tag_script(script);
      whole = script.copy();
      whole.save_wpp = 1;
      whole.save_dep = 1;
      whole.wpp_addr = tb_top.u_env.factory.take_set();
      whole.dep_addr = tb_top.u_env.factory.take_set();
      job = tb_top.u_env.make_cut_job(whole, script);
      check(job.model_result.err == ErrSnapshotInvalid && !job.model_result.not_run,
            "test construction: the model does not end the job with ErrSnapshotInvalid");
      // encoder positions after an error are informative only
      if (!Encoder) job.check_mode = JobExact;
      submit(job);
      clean();
    end
    tb_top.u_env.finish_all();
  endtask

  // residual requests with fields outside their ranges
  task automatic err_request();
    slp_job script;
    slp_job whole;
    slp_block blk;
    slp_tb_job job;
    int unsigned last;

    tb_top.u_env.start();
    for (int c = 0; c < 5; c++) begin
      if (c < 3) begin
        script = new(StdHevc, 0, 30);
        script.add_begin();
        script.add_regular(HevcCbfLuma, 1);
        script.add_residual(gen().hevc_block(3, 0, 0, 0, 0, 22));
        blk = gen().hevc_block(2, 0, 0, 0, 0, 22);
        blk.blk_tag = 1;
        script.add_residual(blk);
        script.add_terminate(TermMustEnd, 1);
        whole = script.copy();
        last  = script.items.size() - 2;
        case (c)
          0: script.items[last].req.resid.log2_size = 3'(gen().range(6, 7));
          1: script.items[last].req.resid.c_idx = 2'd3;
          default: script.items[last].req.resid.scan_idx = 2'd3;
        endcase
      end else begin
        script = avc_script(slp_block::avc(2, 5));
        whole  = script.copy();
        last   = script.items.size() - 2;
        if (c == 3) script.items[last].req.resid.cat = 3'(gen().range(5, 7));
        else begin
          script.items[last].req.resid.cat   = 3'd4;
          script.items[last].req.resid.c_idx = 2'd0;
        end
      end
      job = tb_top.u_env.make_cut_job(whole, script);
      check(job.expect_code == ErrRequest, $sformatf(
            "test construction: model gives %s", err_name(job.expect_code)));
      submit(job);
      clean();
    end
    tb_top.u_env.finish_all();
  endtask

  // SynAbort in the middle of a job
  task automatic err_parser_abort();
    slp_job script;
    slp_job cut;
    slp_tb_job job;
    int unsigned at;

    tb_top.u_env.start();
    for (int rep = 0; rep < 4; rep++) begin
      script = gen().random_job();
      at = gen().range(1, script.items.size() - 1);
      cut = script.copy();
      while (cut.items.size() > at) void'(cut.items.pop_back());
      cut.add_abort(ErrParserAbort);
      for (int unsigned i = at; i < script.items.size(); i++)
      cut.add(script.items[i].req, script.items[i].blk);
      tb_top.u_env.tag_script(script);
      job = tb_top.u_env.make_cut_job(script, cut);
      check(job.expect_code == ErrParserAbort, $sformatf(
            "test construction: model gives %s", err_name(job.expect_code)));
      submit(job);
      clean();
    end
    tb_top.u_env.finish_all();
  endtask

  // CTRL.ABORT while a job waits for the rest of its script
  task automatic err_host_abort();
    slp_tb_job job;
    slp_syn_item_t item;
    int unsigned half;
    bit ok;

    tb_top.u_env.start();
    for (int rep = 0; rep < 2; rep++) begin
      job = tb_top.u_env.make_job(long_script(8));
      job.check_mode = JobCode;
      job.expect_code = ErrHostAbort;
      job.play = 0;
      submit(job);
      half = job.script.items.size() / 2;
      foreach (job.script.items[i]) begin
        if (i >= half) break;
        item.req = job.script.items[i].req;
        item.rsp = job.model_result.rsp[i];
        item.mode = RspExact;
        item.job_tag = job.tag();
        item.index = i;
        tb_top.u_syn.push(item);
      end
      while (!tb_top.u_syn.idle()) tb_top.u_env.cycles(8);
      tb_top.u_env.cycles(20);
      tb_top.u_env.set_ctrl(32'(1) << CtrlAbort);
      foreach (job.script.items[i]) begin
        if (i < half) continue;
        item.req   = job.script.items[i].req;
        item.mode  = RspMustAbort;
        item.index = i;
        tb_top.u_syn.push(item);
      end
      clean(2);
      tb_top.u_env.finish_all();
    end
  endtask

  // R6: a read error on a prefetched job's slice bytes or records
  task automatic err_prefetch_slice();
    slp_tb_job first;
    slp_tb_job victim;
    tb_top.u_env.start();
    mem_cfg.rd_lat_max = 20;
    for (int rep = 0; rep < 2; rep++) begin
      first = tb_top.u_env.make_job(long_script(24));
      submit(first);
      victim = tb_top.u_env.make_job(gen().hevc_job());
      victim.check_mode = JobCode;
      victim.expect_code = ErrAxiRead;
      victim.expect_not_run = 1;
      tb_top.u_env.place(victim);
      if (Encoder)
        tb_top.u_mem.add_fault(victim.record_addr, victim.record_addr + victim.record_len - 1, 0,
                               AxiRespDecErr, -1);
      else
        tb_top.u_mem.add_fault(victim.slice_addr, victim.slice_addr + victim.slice_len - 1, 0,
                               AxiRespDecErr, -1);
      submit(victim);
      clean(2);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
    end
  endtask

  // R6: a read error on a prefetched job's initial states
  task automatic err_prefetch_init();
    slp_tb_job first;
    slp_tb_job victim;
    slp_job script;
    longint unsigned block;

    tb_top.u_env.start();
    for (int rep = 0; rep < 2; rep++) begin
      first = tb_top.u_env.make_job(long_script(24));
      submit(first);
      script = gen().hevc_job();
      script.slice_qp = (first.script.slice_qp + 7 + rep) % 52;
      victim = tb_top.u_env.make_job(script);
      victim.check_mode = JobCode;
      victim.expect_code = ErrAxiRead;
      victim.expect_not_run = 1;
      block = TableAddr + init_block_offset(script.standard, script.init_type, script.slice_qp);
      tb_top.u_mem.add_fault(block, block + InitBlockBytes - 1, 0, AxiRespSlvErr, 1);
      submit(victim);
      clean(2);
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
    end
  endtask

  // R6: a write error on the last burst of a job, answered while the next job runs
  task automatic err_late_write();
    slp_tb_job first;
    slp_tb_job next;
    longint unsigned last;
    tb_top.u_env.start();
    for (int rep = 0; rep < 2; rep++) begin
      first = failing(long_script(4), ErrAxiWrite);
      tb_top.u_env.place(first);
      if (Encoder) begin
        last = first.slice_addr + first.model_result.stream_bytes - 1;
      end else begin
        last = first.record_addr + last_header(first) * BeatBytes;
      end
      tb_top.u_mem.add_fault(last, last, 1, AxiRespSlvErr, 1, 0, 400);
      submit(first);
      next = tb_top.u_env.make_job(long_script(6));
      submit(next);
      clean();
      tb_top.u_env.finish_all();
      tb_top.u_mem.clear_faults();
    end
  endtask

  // beat index of the header of a job's last block
  function automatic int unsigned last_header(slp_tb_job job);
    int unsigned  at;
    slp_rec_hdr_t hdr;
    at = 0;
    for (int unsigned i = 0; i < job.model_result.records.size();) begin
      hdr = slp_rec_hdr_t'(job.model_result.records[i]);
      at  = i;
      i += 1 + SbBeats * hdr.sb_count;
    end
    return at;
  endfunction

  // R8: SLVERR on a completion write, the sticky status, then recovery
  task automatic err_cmpl_write();
    slp_tb_job job;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq;
    logic [ApbDataW-1:0] head;
    int unsigned slot;

    tb_top.u_env.start();
    clean(3);
    tb_top.u_env.finish_all();
    slot = tb_top.u_env.cmpl_tail % JobRing;
    tb_top.u_mem.add_fault(CmplRingAddr + CmplBytes * slot,
                           CmplRingAddr + CmplBytes * slot + CmplBytes - 1, 1, AxiRespSlvErr, 1);
    clean(4);
    for (int i = 0; i < 100; i++) begin
      tb_top.u_env.cycles(200);
      tb_top.u_env.reg_read(RegStatus, status);
      if (status[StatusCmplErr]) break;
    end
    check(status[StatusCmplErr], "no CMPL_ERR after an error response to a completion write");
    check(status[StatusCmplErrSlotLsb+:4] == slot, $sformatf(
          "CMPL_ERR_SLOT %0d, expected %0d", status[StatusCmplErrSlotLsb+:4], slot));
    tb_top.u_env.reg_read(RegIrqStatus, irq);
    check(irq[IrqCmplErr], "IRQ_STATUS.CMPL_ERR not set");
    tb_top.u_env.cycles(3000);
    tb_top.u_env.reg_read(RegCmplHead, head);
    check(head[4:0] == 5'(tb_top.u_env.cmpl_tail), $sformatf(
          "CMPL_HEAD moved to %0d past the failed slot %0d", head, slot));
    check(tb_top.u_env.completed == 3, "a completion was consumed while CMPL_ERR held the ring");
    tb_top.u_env.set_ctrl(32'(1) << CtrlCmplErrClear);
    tb_top.u_env.reg_write(RegIrqStatus, 32'(1) << IrqCmplErr);
    tb_top.u_env.finish_all();
    tb_top.u_env.reg_read(RegStatus, status);
    check(!status[StatusCmplErr], "CMPL_ERR still set after CMPL_ERR_CLEAR");
    clean(2);
    tb_top.u_env.finish_all();
  endtask

  function automatic bit has_raw(slp_job script);
    foreach (script.items[i]) if (script.items[i].req.op == SynRaw) return 1;
    return 0;
  endfunction

  // One random byte of each slice overwritten. The model decodes the damaged bytes too:
  // where it finds no error the engine must match it exactly.
  task automatic corrupt();
    int unsigned count;
    slp_job script;
    slp_tb_job clean_jobs[$];
    slp_tb_job bad_jobs[$];
    slp_tb_job good;
    slp_tb_job bad;
    byte unsigned bytes[$];
    int unsigned index;
    byte unsigned value;
    int unsigned flagged;
    int unsigned model_flagged;
    int unsigned class_count[int unsigned];
    int unsigned disagree;
    real ratio;
    real worst;
    longint unsigned bound;

    count = (job_count != 0) ? job_count : 1000;
    tb_top.u_env.start();
    tb_top.u_env.gen.must_end_percent = 100;
    tb_top.u_env.gen.max_mbs = 5;
    tb_top.u_env.gen.max_cus = 4;
    tb_top.u_env.poll_cycles = 16;

    // PCM samples are raw bytes that no check can protect, so the slices carry none
    for (int unsigned i = 0; i < count; i++) begin
      do script = gen().random_job(); while (has_raw(script));
      good  = tb_top.u_env.make_job(script.copy());
      bytes = good.slice_bytes;
      index = gen().below(bytes.size());
      do value = 8'(gen().below(256)); while (value == bytes[index]);
      bytes[index] = value;
      script.tag   = 0;
      tb_top.u_env.tag_script(script);
      bad = tb_top.u_env.dec_job_bytes(script, bytes);
      bad.corrupt = 1;
      bad.corrupt_index = index;
      if (bad.model_result.err != ErrNone) bad.check_mode = JobLenient;
      submit(good);
      submit(bad);
      clean_jobs.push_back(good);
      bad_jobs.push_back(bad);
      if (tb_top.u_env.submitted - tb_top.u_env.completed > 24) tb_top.u_env.finish_all();
    end
    tb_top.u_env.finish_all();
    submit(tb_top.u_env.make_job(gen().random_job()));
    tb_top.u_env.finish_all();

    flagged = 0;
    model_flagged = 0;
    disagree = 0;
    worst = 0.0;
    foreach (bad_jobs[i]) begin
      good = clean_jobs[i];
      bad  = bad_jobs[i];
      if (!bad.done || !good.done) continue;
      if (bad.got.code != ErrNone) flagged++;
      else if ($test$plusargs("SHOW_UNFLAGGED"))
        note($sformatf(
             "unflagged job %0d: %s, byte %0d of %0d changed",
             bad.tag(),
             has_raw(
                 bad.script
             ) ? "with PCM samples" : "no PCM samples",
             bad.corrupt_index,
             bad.slice_bytes.size()
             ));
      if (bad.model_result.err != ErrNone) model_flagged++;
      if (bad.model_result.err != ErrNone && bad.got.code != bad.model_result.err) disagree++;
      class_count[int'(bad.got.code)] = class_count.exists(int'(bad.got.code)) ?
          class_count[int'(bad.got.code)] + 1 : 1;
      bound = 4 * longint'(good.got.cycles) + 1000;
      ratio = real'(bad.got.cycles) / real'(bound);
      if (ratio > worst) worst = ratio;
      check(bad.got.cycles <= bound, $sformatf(
            "corrupted job %0d ran %0d cycles, bound %0d (clean %0d)",
            bad.tag(),
            bad.got.cycles,
            bound,
            good.got.cycles
            ));
    end

    note($sformatf(
         "corruption: %0d slices, %0d flagged (%0.1f%%), model flags %0d, codes differ from the model in %0d",
         count,
         flagged,
         100.0 * flagged / count,
         model_flagged,
         disagree
         ));
    note($sformatf("corruption: worst ratio to the cycle bound %0.3f", worst));
    foreach (class_count[code])
      note($sformatf("corruption: %s %0d", err_name(8'(code)), class_count[code]));
    check(flagged * 100 >= count * 95, $sformatf(
          "only %0d of %0d corrupted slices flagged", flagged, count));
  endtask

endmodule
