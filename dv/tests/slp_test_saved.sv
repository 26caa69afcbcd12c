module slp_test_saved;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  // syntax port hold of a snapshot that finds the buffer free
  localparam int unsigned SnapHoldLimit = Encoder ? 39 : 36;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "saved_wpp_dep": saved_wpp_dep();
      "saved_interleaved": saved_interleaved();
      "saved_write_error": saved_write_error();
      "saved_raw_hazard": saved_raw_hazard();
      "saved_reset": saved_reset();
      "saved_notrun_between": saved_notrun_between();
      default: found = 0;
    endcase
  endtask

  // one job of a picture: CTUs first to last of a row, and where its initial states come from
  class slp_piece;
    slp_job script;
    slp_tb_job job;
    int unsigned row;
    int unsigned first;
    int unsigned last;
    bit segment_end;
    int source;
    slp_snap_e source_kind;
  endclass

  // Segment end after a CTU of a row. A segment ended by request sends a SnapDep snapshot
  // before its terminate instead of setting save_end on it.
  typedef struct {
    int unsigned row;
    int unsigned ctu;
    bit by_request;
  } slp_seg_end_t;

  function automatic slp_seg_end_t seg_end(int unsigned row, int unsigned ctu, bit by_request = 0);
    slp_seg_end_t value;
    value.row = row;
    value.ctu = ctu;
    value.by_request = by_request;
    return value;
  endfunction

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  function automatic longint unsigned take_set();
    return tb_top.u_env.factory.take_set();
  endfunction

  function automatic slp_tb_job job_of(slp_job script);
    return tb_top.u_env.make_job(script);
  endfunction

  task automatic submit(slp_tb_job job);
    tb_top.u_env.submit(job);
  endtask

  // a generated job without snapshots of its own
  function automatic slp_job plain(slp_job job);
    slp_item kept[$];
    foreach (job.items[i]) begin
      job.items[i].req.save_end = 0;
      if (job.items[i].req.op != SynSnapshot) kept.push_back(job.items[i]);
    end
    job.items = kept;
    job.save_wpp = 0;
    job.save_dep = 0;
    return job;
  endfunction

  // syntax bins and one or two luma blocks of an H.265 CTU
  function automatic void add_ctu(slp_job job);
    int unsigned log2_size;
    int unsigned scan_idx;
    int unsigned blocks;
    gen().syntax_bins(job, HevcSaoMerge, HevcTransformSkip + 1);
    blocks = gen().range(1, 2);
    for (int unsigned b = 0; b < blocks; b++) begin
      log2_size = gen().range(2, 4);
      scan_idx  = (log2_size == 2) ? gen().below(3) : 0;
      job.add_regular(HevcCbfLuma, 1);
      job.add_residual(gen().hevc_block(log2_size, 0, scan_idx, 0, 1, 22, job.block_count()));
    end
  endfunction

  // Jobs of an H.265 picture with wavefronts and dependent slice segments. Each job
  // restores the wavefront set of the row above at the start of a row, and the
  // dependent-slice set of the job before in mid-row.
  function automatic void picture(output slp_piece pieces[$], input int unsigned rows,
                                  input int unsigned width, input slp_seg_end_t ends[$],
                                  input int unsigned qp);
    slp_piece piece;
    longint unsigned wpp_set[$];
    int unsigned init_type;
    int unsigned first;
    bit listed;
    bit dep_request;

    pieces.delete();
    init_type = gen().range(0, 2);
    for (int unsigned r = 0; r < rows; r++) wpp_set.push_back(take_set());
    for (int unsigned r = 0; r < rows; r++) begin
      first = 0;
      for (int unsigned c = 0; c < width; c++) begin
        listed = 0;
        dep_request = 0;
        foreach (ends[k]) begin
          if (ends[k].row == r && ends[k].ctu == c) begin
            listed = 1;
            dep_request = ends[k].by_request;
          end
        end
        if (!listed && c != width - 1) continue;

        piece = new();
        piece.row = r;
        piece.first = first;
        piece.last = c;
        piece.segment_end = listed || (r == rows - 1 && c == width - 1);
        piece.source = -1;
        piece.script = new(StdHevc, init_type, qp);
        piece.script.sign_hiding = 1;
        piece.script.zero_prefix = gen().range(0, 2);

        // initial states
        if (first == 0 && r > 0) begin
          piece.script.init_saved = 1;
          piece.script.init_addr = wpp_set[r-1];
          piece.source_kind = SnapWpp;
          foreach (pieces[p])
          if (pieces[p].row == r - 1 && pieces[p].first <= 1 && pieces[p].last >= 1)
            piece.source = p;
        end else if (first != 0) begin
          piece.script.init_saved = 1;
          piece.script.init_addr = pieces[pieces.size()-1].script.dep_addr;
          piece.source_kind = SnapDep;
          piece.source = pieces.size() - 1;
        end

        // CTUs, the wavefront set after the second one of the row
        piece.script.add_begin();
        for (int unsigned k = first; k <= c; k++) begin
          add_ctu(piece.script);
          if (k == 1) begin
            piece.script.save_wpp = 1;
            piece.script.wpp_addr = wpp_set[r];
            piece.script.add_snapshot(SnapWpp);
          end
          if (k != c) piece.script.add_terminate(TermEndOfSlice, 0);
        end

        // end of segment, or end of the row's substream inside a segment
        if (piece.segment_end) begin
          piece.script.save_dep = 1;
          piece.script.dep_addr = take_set();
          if (dep_request) begin
            piece.script.add_snapshot(SnapDep);
            piece.script.add_terminate(TermEndOfSlice, 1);
          end else begin
            piece.script.add_terminate(TermEndOfSlice, 1, 1);
          end
        end else begin
          piece.script.add_terminate(TermEndOfSlice, 0);
          piece.script.add_terminate(TermEndOfSlice, 1);
        end
        pieces.push_back(piece);
        first = c + 1;
      end
    end
  endfunction

  // Five rows of five CTUs. Segments end right after the second CTU (both set kinds at one
  // point, by request and by save_end), after the first, after the fourth and at the end.
  function automatic void test_picture(output slp_piece pieces[$], input int unsigned qp);
    slp_seg_end_t ends[$];
    ends.push_back(seg_end(0, 1, 1));
    ends.push_back(seg_end(1, 3));
    ends.push_back(seg_end(2, 0));
    ends.push_back(seg_end(2, 1));
    ends.push_back(seg_end(4, 1));
    picture(pieces, 5, 5, ends, qp);
  endfunction

  // one picture row as one job: a wavefront set after its second CTU and a dependent-slice
  // set at its end
  function automatic slp_piece row_job(int unsigned width, int unsigned qp);
    slp_piece pieces[$];
    slp_seg_end_t none[$];
    picture(pieces, 1, width, none, qp);
    return pieces[0];
  endfunction

  function automatic longint unsigned key(slp_tb_job job, int unsigned index);
    return tb_top.u_syn.time_key(job.tag(), index);
  endfunction

  function automatic bit timed(slp_tb_job job, int unsigned index);
    return tb_top.u_syn.accept_at.exists(key(job, index)) &&
        tb_top.u_syn.answer_at.exists(key(job, index));
  endfunction

  // Port hold of each snapshot, as a parser that sends it right after the request before it
  // sees it: from the later of the previous response and the cycle after the snapshot's
  // acceptance, to its own response. A pair of snapshots at one point counts to the second
  // response.
  task automatic report_holds(slp_piece pieces[$], bit check_limit);
    slp_tb_job job;
    slp_job script;
    longint unsigned from;
    longint unsigned hold;
    longint unsigned single_max;
    longint unsigned double_max;
    int unsigned single_count;
    int unsigned double_count;
    int unsigned last;

    single_max   = 0;
    single_count = 0;
    double_max   = 0;
    double_count = 0;
    foreach (pieces[p]) begin
      job = pieces[p].job;
      script = pieces[p].script;
      foreach (script.items[i]) begin
        if (script.items[i].req.op != SynSnapshot || i == 0) continue;
        if (script.items[i-1].req.op == SynSnapshot) continue;
        last = i;
        if (i + 1 < script.items.size() && script.items[i+1].req.op == SynSnapshot) last = i + 1;
        if (!timed(job, i - 1) || !timed(job, i) || !timed(job, last)) continue;
        from = tb_top.u_syn.accept_at[key(job, i)] + 1;
        if (tb_top.u_syn.answer_at[key(job, i-1)] > from)
          from = tb_top.u_syn.answer_at[key(job, i-1)];
        hold = tb_top.u_syn.answer_at[key(job, last)] - from;
        if (last == i) begin
          single_count++;
          if (hold > single_max) single_max = hold;
          if (check_limit)
            check(hold <= SnapHoldLimit, $sformatf(
                  "job %0d item %0d: snapshot holds the syntax port %0d cycles, limit %0d",
                  job.tag(),
                  i,
                  hold,
                  SnapHoldLimit
                  ));
        end else begin
          double_count++;
          if (hold > double_max) double_max = hold;
        end
      end
    end
    note($sformatf(
         "snapshot hold: %0d single snapshots, longest %0d cycles (limit %0d); %0d pairs at one point, longest %0d cycles",
         single_count,
         single_max,
         SnapHoldLimit,
         double_count,
         double_max
         ));
    if (check_limit) check(single_count != 0 && double_count != 0, "no snapshot hold was measured");
  endtask

  // Start of every job after the end of the job before it in the ring: from the response
  // that ended the job before to the begin response.
  task automatic report_delays(slp_tb_job ring[$]);
    longint unsigned delay;
    longint unsigned sum[4];
    longint unsigned worst[4];
    int unsigned count[4];
    int unsigned kind;
    slp_job prev;
    slp_job script;
    string names[4];

    names = '{
        "wavefront set of the job before",
        "dependent-slice set of the job before",
        "set of an earlier job",
        "table image"
    };
    foreach (sum[k]) begin
      sum[k]   = 0;
      worst[k] = 0;
      count[k] = 0;
    end
    for (int i = 1; i < int'(ring.size()); i++) begin
      prev   = ring[i-1].script;
      script = ring[i].script;
      if (!timed(ring[i-1], prev.items.size() - 1) || !timed(ring[i], 0)) continue;
      if (!script.init_saved) kind = 3;
      else if (prev.save_wpp && prev.wpp_addr == script.init_addr) kind = 0;
      else if (prev.save_dep && prev.dep_addr == script.init_addr) kind = 1;
      else kind = 2;
      delay = tb_top.u_syn.answer_at[key(ring[i], 0)] -
          tb_top.u_syn.answer_at[key(ring[i-1], prev.items.size()-1)];
      sum[kind] += delay;
      count[kind]++;
      if (delay > worst[kind]) worst[kind] = delay;
    end
    foreach (names[k])
      if (count[k] != 0)
        note($sformatf(
             "start after the end of the job before, %s: %0d jobs, mean %0d cycles, longest %0d",
             names[k],
             count[k],
             sum[k] / count[k],
             worst[k]
             ));
  endtask

  task automatic run_picture(slp_piece pieces[$]);
    foreach (pieces[p]) begin
      pieces[p].job = job_of(pieces[p].script);
      check(pieces[p].job.check_mode == JobExact, $sformatf(
            "test construction: picture job %0d is not exact in the model (%s)",
            p,
            err_name(
                pieces[p].job.model_result.err
            )
            ));
      submit(pieces[p].job);
    end
  endtask

  function automatic void ring_of(input slp_piece pieces[$], output slp_tb_job ring[$]);
    ring.delete();
    foreach (pieces[p]) ring.push_back(pieces[p].job);
  endfunction

  // V1, V2, V3, V8: a picture with wavefronts and dependent segments ending inside rows,
  // measured at 100 cycles of latency, then again under write backpressure
  task automatic saved_wpp_dep();
    slp_piece pieces[$];
    slp_tb_job ring[$];
    slp_tb_job baseline;

    tb_top.u_env.start();
    tb_top.u_syn.record_times = 1;
    mem_fixed_latency(100);
    syn_cfg = '{0, 1, 100};
    test_picture(pieces, 30);
    run_picture(pieces);
    baseline = job_of(plain(gen().hevc_job()));
    submit(baseline);
    tb_top.u_env.finish_all();
    report_holds(pieces, 1);
    ring_of(pieces, ring);
    ring.push_back(baseline);
    report_delays(ring);

    mem_cfg = '{1, 60, 1, 60, 70, 70, 25, 20, 20, 50};
    syn_cfg = '{20, 6, 70};
    test_picture(pieces, 26);
    run_picture(pieces);
    tb_top.u_env.finish_all();
    report_holds(pieces, 0);
  endtask

  // V6: the picture with an H.264 and an H.265 stream of their own between every pair of
  // its jobs
  task automatic saved_interleaved();
    slp_piece pieces[$];
    slp_piece others[$];
    slp_seg_end_t none[$];
    slp_job chain[$];
    slp_tb_job ring[$];
    slp_job script;
    longint unsigned dep_set;

    tb_top.u_env.start();
    tb_top.u_syn.record_times = 1;
    test_picture(pieces, 30);

    // an H.265 picture of one job per row
    picture(others, pieces.size() - 1, 3, none, 37);

    // H.264 slices, each starting from the set that the one before saved at its end
    dep_set = 0;
    foreach (others[i]) begin
      script = plain(gen().avc_job());
      void'(script.items.pop_back());
      script.add_terminate(TermEndOfSlice, 1, 1);
      script.save_dep = 1;
      script.dep_addr = take_set();
      if (i != 0) begin
        script.init_saved = 1;
        script.init_addr  = dep_set;
      end
      dep_set = script.dep_addr;
      chain.push_back(script);
    end

    // jobs are built in submission order, as the model must see them
    foreach (pieces[p]) begin
      pieces[p].job = job_of(pieces[p].script);
      ring.push_back(pieces[p].job);
      if (p == pieces.size() - 1) break;
      ring.push_back(job_of(chain[p]));
      others[p].job = job_of(others[p].script);
      ring.push_back(others[p].job);
    end
    foreach (ring[i]) submit(ring[i]);
    tb_top.u_env.finish_all();
    report_delays(ring);
  endtask

  // V4: error responses on saved-set bursts, answered while a later job runs
  task automatic saved_write_error();
    slp_tb_job writer;
    slp_tb_job runner;
    slp_tb_job user;
    slp_job script;
    slp_job written;
    longint unsigned set;

    tb_top.u_env.start();
    for (int rep = 0; rep < 2; rep++) begin
      written = row_job(4, 28 + rep).script;
      script  = written;

      // the wavefront set's first burst, or the dependent-slice set's second one
      if (rep == 0) begin
        set = script.wpp_addr;
        tb_top.u_mem.add_fault(set, set + SnapBytes - 1, 1, AxiRespSlvErr, 1, 0, 1500);
      end else begin
        set = script.dep_addr;
        tb_top.u_mem.add_fault(set + SnapBytes / 2, set + SnapBytes - 1, 1, AxiRespSlvErr, 1, 0,
                               1500);
      end
      writer = job_of(script);
      writer.model_result.saved_write_error((rep == 0) ? SnapWpp : SnapDep);
      writer.skip_err_pos = 1;
      submit(writer);

      // a long table-image job runs while the error comes back
      runner = job_of(plain(gen().hevc_throughput_job(14)));
      submit(runner);

      // the writer's other set is sound and restores exactly
      if (rep == 1) begin
        script = plain(gen().hevc_job());
        script.init_saved = 1;
        script.init_addr = written.wpp_addr;
        user = job_of(script);
        submit(user);
      end
      submit(job_of(plain(gen().random_job())));
      tb_top.u_env.finish_all();
      check(tb_top.u_mem.write_errors == rep + 1, $sformatf(
            "%0d saved-set write errors were sent, expected %0d", tb_top.u_mem.write_errors, rep + 1
            ));
      tb_top.u_mem.clear_faults();
    end
  endtask

  // V6: a set restored while its write waits for the B response. Memory takes the data only
  // with the B response, so an early read would find the old set that the test put there.
  task automatic saved_raw_hazard();
    slp_job written;
    slp_tb_job writer;
    slp_tb_job user;
    slp_job script;
    byte unsigned old_set[$];
    longint unsigned set;
    longint unsigned start;
    longint unsigned released;
    int unsigned bursts;
    bit untouched;
    bit ended;

    tb_top.u_env.start();
    tb_top.u_syn.record_times = 1;
    tb_top.u_mem.commit_at_b[IdSnapWr] = 1;
    for (int rep = 0; rep < 4; rep++) begin
      written = row_job(4, 31 + rep).script;
      set = (rep % 2 == 0) ? written.wpp_addr : written.dep_addr;
      old_set.delete();
      for (int unsigned c = 0; c < SnapBytes; c++) old_set.push_back(8'(gen().below(128)));
      tb_top.u_env.preload_set(set, old_set);

      script = plain(gen().hevc_job());
      script.init_saved = 1;
      script.init_addr = set;
      if (rep >= 2) mem_fixed_latency(100);
      else mem_cfg = '{1, 40, 1, 40, 70, 70, 75, 20, 20, 50};

      // the writer ends on the port with its bursts unanswered, and the user must not start
      bursts = tb_top.u_mem.set_write_bursts;
      tb_top.u_mem.hold_b[IdSnapWr] = 1;
      writer = job_of(written);
      user = job_of(script);
      submit(writer);
      submit(user);
      start = cycle;
      do begin
        @(posedge tb_top.clk_i);
        ended = timed(writer, writer.script.items.size() - 1);
      end while (!ended && cycle - start < 200000);
      tb_top.u_env.cycles(3000);
      check(tb_top.u_mem.set_write_bursts >= bursts + 4, $sformatf(
            "rep %0d: %0d saved-set bursts issued, expected 4",
            rep,
            tb_top.u_mem.set_write_bursts - bursts
            ));
      untouched = 1;
      foreach (old_set[c]) if (tb_top.u_mem.read8(set + c) != old_set[c]) untouched = 0;
      check(untouched, "testbench memory took saved-set data before the B response");
      check(!tb_top.u_syn.answer_at.exists(key(user, 0)), $sformatf(
            "rep %0d: the restoring job started while its set had no B response", rep));

      tb_top.u_mem.hold_b[IdSnapWr] = 0;
      released = cycle;
      tb_top.u_env.finish_all();
      if (timed(user, 0)) begin
        start = tb_top.u_syn.answer_at[key(user, 0)];
        note($sformatf(
             "rep %0d: restoring job started %0d cycles after the B responses were released",
             rep,
             start - released
             ));
      end
    end
    tb_top.u_mem.commit_at_b[IdSnapWr] = 0;
  endtask

  // push a job's requests straight to the port, before its descriptor is written
  function automatic void queue_now(slp_tb_job job);
    tb_top.u_env.queue_script(job);
    job.play = 0;
  endfunction

  // V5: pin and soft reset after the first burst of a set and in mid-burst. Then a
  // table-image job whose begin waits through the reset, and a job restoring a set that
  // was complete before the reset.
  task automatic saved_reset();
    slp_tb_job writer;
    slp_tb_job kept;
    slp_tb_job first;
    slp_tb_job user;
    slp_job script;
    logic [ApbDataW-1:0] value;
    longint unsigned start;
    longint unsigned kept_set;
    int unsigned done;
    bit hit;

    for (int rep = 0; rep < 4; rep++) begin
      tb_top.u_env.start();

      // a complete set that must survive the reset
      script = row_job(3, 24 + rep).script;
      kept = job_of(script);
      kept_set = script.dep_addr;
      submit(kept);
      tb_top.u_env.finish_all();

      // a set written slowly, cut after its first burst or inside one
      mem_cfg = '{1, 30, 1, 30, 70, 70, 12, 10, 10, 50};
      writer = job_of(row_job(4, 20 + rep).script);
      writer.check_mode = JobLenient;
      done = tb_top.u_mem.set_bursts_done;
      submit(writer);
      hit   = 0;
      start = cycle;
      while (!hit && cycle - start < 200000) begin
        @(posedge tb_top.clk_i);
        hit = (rep % 2 == 0) ? (tb_top.u_mem.set_bursts_done == done + 1) :
            tb_top.u_mem.set_burst_partial();
      end
      check(hit, $sformatf("rep %0d: no saved-set write to reset in", rep));
      note($sformatf(
           "rep %0d: %s reset %s",
           rep,
           (rep < 2) ? "pin" : "soft",
           (rep % 2 == 0) ? "after the first burst of a set" : "inside a saved-set burst"
           ));

      tb_top.u_env.monitor_on = 0;
      if (rep < 2) begin
        tb_top.rst_ni <= 1'b0;
        tb_top.mem_rst_ni <= 1'b0;
        tb_top.syn_rst_ni <= 1'b0;
        @(posedge tb_top.clk_i);
        tb_top.u_env.forget_jobs();
        tb_top.u_env.cycles(3);
        tb_top.rst_ni <= 1'b1;
        tb_top.mem_rst_ni <= 1'b1;
        tb_top.syn_rst_ni <= 1'b1;
        @(posedge tb_top.clk_i);
      end else begin
        tb_top.u_apb.allow_waits = 1;
        tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
        note($sformatf("SOFT_RESET written in cycle %0d", tb_top.u_apb.last_done_cycle));
        tb_top.u_syn.expect_all_aborted();
        tb_top.u_syn.drop_unsent();
        start = cycle;
        do begin
          tb_top.u_apb.read(RegCtrl, value);
        end while (value[CtrlSoftReset] && cycle - start < 100000);
        check(!value[CtrlSoftReset], "soft reset did not complete");
        while (tb_top.u_syn.owed() != 0 && cycle - start < 200000) tb_top.u_env.cycles(1);
        tb_top.u_apb.allow_waits = 0;
        tb_top.u_env.forget_jobs();
      end
      mem_cfg = '{1, 40, 1, 40, 70, 70, 75, 20, 20, 50};

      // the first job's begin is on the port before the registers are programmed
      first   = job_of(plain(gen().hevc_job()));
      queue_now(first);
      tb_top.u_env.reg_write(RegIrqStatus, 32'h7F);
      tb_top.u_env.start();
      submit(first);
      script = plain(gen().hevc_job());
      script.init_saved = 1;
      script.init_addr = kept_set;
      user = job_of(script);
      submit(user);
      tb_top.u_env.finish_all();
    end
  endtask

  task automatic until_completed(int unsigned count);
    longint unsigned start;
    start = cycle;
    while (tb_top.u_env.completed < count && cycle - start < 400000) tb_top.u_env.cycles(16);
    check(tb_top.u_env.completed >= count, $sformatf(
          "%0d jobs completed, expected %0d", tb_top.u_env.completed, count));
  endtask

  // V4: jobs that fail before they run between a writer and the job that restores its set
  task automatic saved_notrun_between();
    slp_job written;
    slp_tb_job writer;
    slp_tb_job between;
    slp_tb_job user;
    slp_job script;
    longint unsigned set;
    int unsigned reads;

    tb_top.u_env.start();
    for (int rep = 0; rep < 6; rep++) begin
      written = row_job(4, 27 + rep).script;
      set = (rep % 2 == 0) ? written.wpp_addr : written.dep_addr;
      writer = job_of(written);
      submit(writer);

      // the job in between writes nothing and leaves the set alone
      script = plain(gen().hevc_job());
      case (rep)
        0: script.init_type = 3;
        1: begin
          script.init_saved = 1;
          script.init_addr  = set + 64;
        end
        2: begin
          script.save_wpp = 1;
          script.wpp_addr = set + 256;
        end
        3: begin
          script.save_dep = 1;
          script.dep_addr = set;
          script.zero_prefix = 3;
        end
        4: begin
          script.init_saved = 1;
          script.init_addr  = set;
          script.save_dep   = 1;
          script.dep_addr   = set;
        end
        default: begin
          script.save_wpp = 1;
          script.wpp_addr = set;
        end
      endcase
      between = job_of(script);
      case (rep)
        4: begin
          between.model_result = tb_top.u_env.model.retire(script, Encoder, ErrAxiRead);
          tb_top.u_env.factory.mark_not_run(between);
          tb_top.u_mem.add_fault(set, set + SnapBytes - 1, 0, AxiRespSlvErr, 1);
        end
        5: begin
          between.model_result = tb_top.u_env.model.retire(script, Encoder, ErrHostAbort);
          tb_top.u_env.factory.mark_not_run(between);
          between.play = 0;
        end
        default: begin
          check(between.expect_not_run && between.expect_code == ErrDesc,
                "test construction: the job in between should fail its descriptor checks");
          between.play = rep % 2;
        end
      endcase

      // a read error on the set must hit the job in between, so the writer ends first
      if (rep == 4) tb_top.u_env.finish_all();
      reads = tb_top.u_mem.read_errors;
      submit(between);
      if (rep == 5) begin
        until_completed(tb_top.u_env.submitted - 1);
        tb_top.u_env.cycles(3000);
        tb_top.u_env.set_ctrl(32'(1) << CtrlAbort);
      end

      script = plain(gen().hevc_job());
      script.init_saved = 1;
      script.init_addr = set;
      user = job_of(script);
      submit(user);
      tb_top.u_env.finish_all();
      if (rep == 4) check(tb_top.u_mem.read_errors == reads + 1, "the set read error was not sent");
      tb_top.u_mem.clear_faults();
    end
  endtask

endmodule
