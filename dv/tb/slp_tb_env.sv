module slp_tb_env
  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
(
    input logic clk_i,
    input logic irq_i
);

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  slp_tb_factory factory;
  slp_model model;
  slp_model scratch;
  slp_gen gen;
  slp_rng rng;

  slp_tb_job jobs[$];
  slp_tb_job finished[$];
  int unsigned desc_tail = 0;
  int unsigned cmpl_tail = 0;
  int unsigned submitted = 0;
  int unsigned completed = 0;
  longint unsigned next_addr;
  bit enabled = 0;
  bit hold_cmpl = 0;
  bit monitor_on = 0;
  bit monitor_started = 0;
  int unsigned poll_cycles;
  bit table_written = 0;

  int unsigned sets_checked = 0;

  // error class counts of finished jobs
  int unsigned code_count[int unsigned];

  // The environment's steps live in a class, so that Verilator compiles each one
  // once; module tasks would be inlined at every call.
  class slp_tb_host;

    function void setup(longint unsigned seed);
      factory = new(Encoder, seed);
      model = factory.model;
      scratch = factory.scratch;
      gen = new(int'(seed));
      rng = new(seed ^ 64'h4E4E);
      jobs.delete();
      finished.delete();
      ctx_expect.delete();
      desc_tail = 0;
      cmpl_tail = 0;
      submitted = 0;
      completed = 0;
      next_addr = BufferBase;
      enabled = 0;
      hold_cmpl = 0;
      monitor_on = 0;
      poll_cycles = 64;
      code_count.delete();
    endfunction

    task cycles(int unsigned count);
      repeat (count) @(posedge clk_i);
    endtask

    task reg_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
      tb_top.u_apb.write(addr, data);
    endtask

    task reg_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
      tb_top.u_apb.read(addr, data);
    endtask

    // bases, watchdog and interrupt enables; the engine stays disabled
    task program_bases();
      reg_write(RegDescBaseLo, DescRingAddr[31:0]);
      reg_write(RegDescBaseHi, 32'(DescRingAddr[39:32]));
      reg_write(RegCmplBaseLo, CmplRingAddr[31:0]);
      reg_write(RegCmplBaseHi, 32'(CmplRingAddr[39:32]));
      reg_write(RegTableBaseLo, TableAddr[31:0]);
      reg_write(RegTableBaseHi, 32'(TableAddr[39:32]));
      reg_write(RegIrqEnable, 32'h7F);
    endtask

    function void write_table();
      byte unsigned image[];
      if (table_written) return;
      factory.table_image(image);
      for (int unsigned i = 0; i < image.size(); i++) tb_top.u_mem.write8(TableAddr + i, image[i]);
      table_written = 1;
    endfunction

    task set_ctrl(logic [ApbDataW-1:0] pulses);
      logic [ApbDataW-1:0] value;
      value = pulses;
      value[CtrlEnable] = enabled;
      reg_write(RegCtrl, value);
    endtask

    // table load; ok when TABLE_DONE rises and TABLES_VALID is set
    task load_tables(output bit ok, input int unsigned limit = 20000);
      logic [ApbDataW-1:0] irq;
      logic [ApbDataW-1:0] status;
      int unsigned waited;

      write_table();
      reg_write(RegIrqStatus, (32'(1) << IrqTableDone) | (32'(1) << IrqTableError));
      set_ctrl(32'(1) << CtrlTableLoad);
      ok = 0;
      waited = 0;
      forever begin
        cycles(16);
        waited += 16;
        reg_read(RegIrqStatus, irq);
        if (irq[IrqTableDone] || irq[IrqTableError] || waited > limit) break;
      end
      reg_read(RegStatus, status);
      ok = irq[IrqTableDone] && !irq[IrqTableError] && status[StatusTablesValid];
      reg_write(RegIrqStatus, (32'(1) << IrqTableDone) | (32'(1) << IrqTableError));
    endtask

    task enable(bit on);
      enabled = on;
      set_ctrl('0);
    endtask

    // the usual start of a test: bases, tables, enable, completion monitor
    task start(bit load = 1);
      bit ok;
      tb_top.u_mem.allow_writes(CmplRingAddr, CmplRingAddr + CmplBytes * JobRing - 1);
      program_bases();
      if (load) begin
        load_tables(ok);
        if (!ok) begin
          fail("table load did not complete with TABLE_DONE and TABLES_VALID");
          tb_top.finish_test();
        end
      end
      enable(1);
      monitor_on = 1;
      if (!monitor_started) begin
        monitor_started = 1;
        fork
          monitor();
        join_none
      end
    endtask

    // buffers: records 16-byte aligned, slice bytes at any byte address
    function longint unsigned alloc(int unsigned bytes, bit any_byte);
      longint unsigned addr;
      addr = next_addr + BeatBytes * rng.range(0, 6);
      if (rng.chance(25)) begin
        addr = ((addr >> 12) << 12) + 4096 - BeatBytes * rng.range(1, 4);

        // a buffer that already starts near the end of its page moves to the next one,
        // because the pull must not reach back into the buffer before it
        if (addr < next_addr) addr += 4096;
      end
      if (any_byte) addr += rng.below(BeatBytes);
      next_addr = ((addr + bytes + 2 * BeatBytes) >> 4) << 4;
      if (next_addr >= BufferLimit) next_addr = BufferBase;
      return addr;
    endfunction

    function int unsigned round_beats(int unsigned bytes);
      return ((bytes + BeatBytes - 1) / BeatBytes) * BeatBytes;
    endfunction

    // the host's view after a reset of the engine: empty rings, no tables, saved sets kept
    function void forget_jobs();
      jobs.delete();
      ctx_expect.delete();
      desc_tail = 0;
      cmpl_tail = 0;
      submitted = 0;
      completed = 0;
      enabled   = 0;
      tb_top.u_syn.forget();
      tb_top.u_mem.clear_faults();
    endfunction

    // job construction, see slp_tb_factory
    function int unsigned take_tag();
      return factory.take_tag();
    endfunction

    function void tag_script(slp_job script);
      factory.tag_script(script);
    endfunction

    function slp_tb_job dec_job(slp_job script);
      return factory.dec_job(script);
    endfunction

    function void bytes_of(input slp_job script, output byte unsigned bytes[$]);
      factory.bytes_of(script, bytes);
    endfunction

    function slp_tb_job dec_job_bytes(slp_job script, byte unsigned bytes[$]);
      return factory.dec_job_bytes(script, bytes);
    endfunction

    function slp_tb_job enc_job_records(slp_job script, slp_beat_t beats[$]);
      return factory.enc_job_records(script, beats);
    endfunction

    function slp_tb_job make_cut_job(slp_job whole, slp_job cut);
      return factory.make_cut_job(whole, cut);
    endfunction

    function slp_tb_job make_job(slp_job script);
      return factory.make_job(script);
    endfunction

    function slp_desc_t desc_of(slp_tb_job job);
      return factory.desc_of(job);
    endfunction

    // place inputs and outputs in memory
    function void place(slp_tb_job job);
      byte unsigned pad[$];

      if (job.placed) return;
      job.placed = 1;
      if (Encoder) begin
        job.record_addr = alloc(job.record_len, 0);
        foreach (job.record_beats[i])
        for (int unsigned b = 0; b < BeatBytes; b++)
        tb_top.u_mem.write8(job.record_addr + BeatBytes * i + b, job.record_beats[i][8*b+:8]);
        job.slice_addr = alloc(job.slice_len, 1);
        if (job.end_at_4k) begin
          job.slice_addr = (((job.slice_addr + job.slice_len + 4095) >> 12) << 12) - job.slice_len;
          next_addr = ((job.slice_addr + job.slice_len + 2 * BeatBytes) >> 4) << 4;
        end
        tb_top.u_mem.fill(job.slice_addr, job.slice_len + BeatBytes, 8'hCD);
        tb_top.u_mem.allow_writes(job.slice_addr, job.slice_addr + job.slice_len - 1);
      end else begin
        job.slice_addr = alloc(job.slice_len, 1);
        tb_top.u_mem.write_bytes(job.slice_addr, job.slice_bytes);
        // bytes past the slice must never be consumed
        for (int unsigned i = 0; i < 2 * BeatBytes; i++) pad.push_back(8'(rng.range(1, 255)));
        tb_top.u_mem.write_bytes(job.slice_addr + job.slice_len, pad);
        job.record_addr = alloc(job.record_len, 0);
        tb_top.u_mem.fill(job.record_addr, job.record_len + BeatBytes, 8'hEE);
        tb_top.u_mem.allow_writes(job.record_addr, job.record_addr + job.record_len - 1);
      end
      if (job.script == null || job.raw_desc) return;
      if (job.script.save_wpp)
        tb_top.u_mem.allow_writes(job.script.wpp_addr, job.script.wpp_addr + SnapBytes - 1);
      if (job.script.save_dep)
        tb_top.u_mem.allow_writes(job.script.dep_addr, job.script.dep_addr + SnapBytes - 1);
    endfunction

    // a set that memory holds before any job writes it, seen alike by the model
    function void preload_set(longint unsigned addr, byte unsigned bytes[$]);
      tb_top.u_mem.write_bytes(addr, bytes);
      model.preload_set(addr, bytes);
    endfunction

    // syntax items with the responses the check mode asks for
    function void queue_script(slp_tb_job job);
      slp_syn_item_t item;
      if (job.script == null || !job.play) return;
      foreach (job.script.items[i]) begin
        item.req = job.script.items[i].req;
        item.rsp = (job.model_result != null && i < job.model_result.rsp.size()) ? job.model_result.rsp[i] : '0;
        item.job_tag = job.tag();
        item.index = i;
        if (job.expect_not_run) item.mode = RspMustAbort;
        else if (job.check_mode == JobExact) item.mode = RspExact;
        else item.mode = RspLenient;
        tb_top.u_syn.push(item);
      end
    endfunction

    function void expect_ctx(slp_tb_job job);
      slp_ctx_expect entry;
      if (job.model_result == null || job.expect_not_run || job.check_mode != JobExact) return;
      if (job.model_result.not_run) return;
      entry = new();
      entry.tag = job.tag();
      entry.init = job.model_result.ctx_init;
      entry.after_block = job.model_result.ctx_after_block;
      entry.final_bank = job.model_result.ctx_final;
      entry.check_blocks = job.check_ctx;
      entry.log_writes = job.log_writes;
      ctx_expect[entry.tag] = entry;
    endfunction

    task ring_room();
      logic [ApbDataW-1:0] head;
      longint unsigned start;
      start = cycle;
      forever begin
        reg_read(RegDescHead, head);
        if (((desc_tail - head[4:0]) & 31) < JobRing) break;
        if (cycle - start > 2_000_000) begin
          fail($sformatf("descriptor ring still full after %0d cycles", cycle - start));
          tb_top.finish_test();
        end
        cycles(32);
      end
    endtask

    // write the job's descriptor and data, queue its script, advance the tail
    task submit(slp_tb_job job, bit advance = 1);
      byte unsigned bytes[$];

      ring_room();
      place(job);
      job.slot = desc_tail % JobRing;
      desc_bytes(desc_of(job), bytes);
      tb_top.u_mem.write_bytes(DescRingAddr + DescBytes * job.slot, bytes);
      expect_ctx(job);
      queue_script(job);
      job.submit_cycle = cycle;
      jobs.push_back(job);
      submitted++;
      desc_tail = (desc_tail + 1) % (2 * JobRing);
      if (advance) reg_write(RegDescTail, desc_tail);
    endtask

    task advance_tail();
      reg_write(RegDescTail, desc_tail);
    endtask

    // completion ring
    task monitor();
      logic [ApbDataW-1:0] head;
      int unsigned waited;
      forever begin
        waited = 0;
        while (!irq_i && waited < poll_cycles) begin
          @(posedge clk_i);
          waited++;
        end
        if (!monitor_on) begin
          @(posedge clk_i);
          continue;
        end
        drain_completions();
        if (irq_i && monitor_on) begin
          reg_write(RegIrqStatus, (32'(1) << IrqJobDone) | (32'(1) << IrqJobError));
          cycles(2);
        end
      end
    endtask

    task drain_completions();
      logic [ApbDataW-1:0] head;
      byte unsigned bytes[$];
      slp_tb_job job;
      slp_cmpl_t got;

      reg_read(RegCmplHead, head);
      while (cmpl_tail != head[4:0] && !hold_cmpl && monitor_on) begin
        tb_top.u_mem.read_bytes(CmplRingAddr + CmplBytes * (cmpl_tail % JobRing), CmplBytes, bytes);
        got = cmpl_of(bytes);
        if (jobs.size() == 0) begin
          fail($sformatf("completion without a job: %s", cmpl_image(got)));
        end else begin
          job = jobs.pop_front();
          job.got = got;
          job.done = 1;
          job.done_cycle = cycle;
          check_job(job);
          finished.push_back(job);
        end
        completed++;
        cmpl_tail = (cmpl_tail + 1) % (2 * JobRing);
        reg_write(RegCmplTail, cmpl_tail);
      end
    endtask

    // wait until every submitted job completed and every request was answered
    task wait_done(input longint unsigned limit, output bit ok);
      longint unsigned start;
      start = cycle;
      ok = 0;
      while (cycle - start < limit) begin
        if (completed == submitted && tb_top.u_syn.idle()) begin
          ok = 1;
          break;
        end
        cycles(16);
      end
      if (!ok) begin
        fail($sformatf(
             "jobs not done after %0d cycles: %0d of %0d completed, %0d requests pending",
             limit,
             completed,
             submitted,
             tb_top.u_syn.pending()
             ));
        tb_top.finish_test();
      end
    endtask

    task finish_all(longint unsigned limit = 2_000_000);
      bit ok;
      wait_done(limit, ok);
    endtask

    // checks of one completion record and the job's output
    function void check_job(slp_tb_job job);
      slp_cmpl_t exp;
      slp_cmpl_t got;
      string where;

      got = job.got;
      where = $sformatf("job %0d (slot %0d)", job.tag(), job.slot);
      code_count[int'(got.code)] = code_count.exists(int'(got.code)) ?
          code_count[int'(got.code)] + 1 : 1;

      if (got.tag !== JobTagW'(job.tag()) && !job.any_tag) begin
        fail($sformatf("%s: completion tag %0d, jobs out of order", where, got.tag));
        return;
      end
      check(got.flags[CmplFlagError] == (got.code != ErrNone), $sformatf(
            "%s: error flag %0d with code %s", where, got.flags[CmplFlagError], err_name(got.code)
            ));
      check(got.flags[7:5] == 0, $sformatf("%s: reserved flags %b", where, got.flags));
      if (!Encoder)
        check(
            got.record_bytes <= job.record_len, $sformatf(
            "%s: %0d record bytes beyond the capacity %0d", where, got.record_bytes, job.record_len
            ));

      case (job.check_mode)
        JobExact: begin
          exp = job.model_result.cmpl(job.tag());
          if (got.code != exp.code || got.flags[4:0] != exp.flags[4:0]) begin
            fail($sformatf("%s: %s, expected %s", where, cmpl_image(got), cmpl_image(exp)));
            return;
          end
          check_count(where, "stream bytes", got.stream_bytes, exp.stream_bytes);
          check_count(where, "record bytes", got.record_bytes, exp.record_bytes);
          check_count(where, "regular bins", got.regular_bins, exp.regular_bins);
          check_count(where, "bypass bins", got.bypass_bins, exp.bypass_bins);
          check_count(where, "terminate bins", got.term_bins, exp.term_bins);
          check_count(where, "blocks", got.blocks, exp.blocks);
          if (exp.code != ErrNone && !job.skip_err_pos)
            check_count(where, "error position", got.err_pos, exp.err_pos);
          if (!exp.flags[CmplFlagNotRun])
            check(got.cycles != 0, $sformatf("%s: a job that ran reports 0 cycles", where));
          if (Encoder) check_bytes(job);
          else check_records(job, job.model_result.records);
          check_sets(job, exp);
        end
        JobCode: begin
          if (got.code != job.expect_code ||
              (got.flags[CmplFlagNotRun] != job.expect_not_run && !job.any_not_run))
            fail($sformatf(
                 "%s: %s, expected code %s%s",
                 where,
                 cmpl_image(
                     got
                 ),
                 err_name(
                     job.expect_code
                 ),
                 job.expect_not_run ? " not run" : ""
                 ));
          else if (job.check_err_pos && job.model_result != null)
            check(
                got.err_pos == job.model_result.err_pos && got.blocks == job.model_result.block_count,
                $sformatf(
                "%s: error at byte %0d in block count %0d, expected byte %0d count %0d",
                where,
                got.err_pos,
                got.blocks,
                job.model_result.err_pos,
                job.model_result.block_count
                ));
        end
        JobAnyError: begin
          check(got.code != ErrNone, $sformatf(
                "%s: completed without an error: %s", where, cmpl_image(got)));
        end
        default: begin
          if (!Encoder && got.code == ErrNone) check_record_shape(job);
        end
      endcase
    endfunction

    // every set that the job wrote with OKAY responses, byte for byte as memory holds it
    function void check_sets(slp_tb_job job, slp_cmpl_t exp);
      slp_saved_set last[longint unsigned];
      byte unsigned expected[$];
      byte unsigned seen[$];
      int unsigned shown;
      bit kept;

      job.model_result.saved_by_addr(last);
      foreach (last[addr]) begin
        kept = (last[addr].kind == SnapWpp) ? exp.flags[CmplFlagWppSaved] :
            exp.flags[CmplFlagDepSaved];
        if (!kept) continue;
        last[addr].image(expected);
        tb_top.u_mem.read_bytes(addr, SnapBytes, seen);
        shown = 0;
        foreach (expected[c]) begin
          if (seen[c] !== expected[c] && shown < 3) begin
            fail($sformatf(
                 "job %0d saved set %s at %h: ctx %0d holds %02h, expected %02h",
                 job.tag(),
                 last[addr].kind.name(),
                 addr,
                 c,
                 seen[c],
                 expected[c]
                 ));
            shown++;
          end
        end
        sets_checked++;
      end
    endfunction

    function void check_count(string where, string name, longint unsigned seen,
                              longint unsigned expected);
      if (seen != expected)
        fail($sformatf(
             "%s: %s %0d in the completion record, expected %0d", where, name, seen, expected));
    endfunction

    function void check_records(slp_tb_job job, slp_beat_t expected[$]);
      slp_beat_t   seen;
      int unsigned shown;
      shown = 0;
      foreach (expected[i]) begin
        seen = tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i);
        if (seen !== expected[i] && shown < 3) begin
          fail($sformatf(
               "job %0d record beat %0d at %h: %h, expected %h",
               job.tag(),
               i,
               job.record_addr + BeatBytes * i,
               seen,
               expected[i]
               ));
          shown++;
        end
      end

      // the rest of the buffer keeps its fill
      for (int unsigned i = expected.size(); i < job.record_len / BeatBytes; i++) begin
        seen = tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i);
        if (seen !== {BeatBytes{8'hEE}}) begin
          fail($sformatf(
               "job %0d wrote record beat %0d at %h beyond its %0d records: %h",
               job.tag(),
               i,
               job.record_addr + BeatBytes * i,
               expected.size(),
               seen
               ));
          if ($test$plusargs("DUMP"))
            for (int unsigned k = (i > 8) ? i - 8 : 0; k <= i; k++)
            note($sformatf(
                 "  beat %0d: seen %h expected %h",
                 k,
                 tb_top.u_mem.read_beat(
                     job.record_addr + BeatBytes * k
                 ),
                 (k < expected.size()) ? expected[k] : '0
                 ));
          break;
        end
      end
    endfunction

    function void check_bytes(slp_tb_job job);
      byte unsigned seen  [$];
      int unsigned  count;
      int unsigned  shown;
      if (job.model_result.overflow) return;
      count = job.model_result.bytes.size();
      tb_top.u_mem.read_bytes(job.slice_addr, count, seen);
      shown = 0;
      foreach (seen[i]) begin
        if (seen[i] != job.model_result.bytes[i] && shown < 3) begin
          fail($sformatf(
               "job %0d slice byte %0d: %02h, expected %02h",
               job.tag(),
               i,
               seen[i],
               job.model_result.bytes[i]
               ));
          shown++;
        end
      end
    endfunction

    // a record stream that the design wrote without flagging an error must be well formed
    function void check_record_shape(slp_tb_job job);
      slp_beat_t beats[$];
      slp_block blk;
      slp_err_e err;
      int unsigned rp;
      int unsigned blocks;

      for (int unsigned i = 0; i < job.got.record_bytes / BeatBytes; i++)
      beats.push_back(tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i));
      rp = 0;
      blocks = 0;
      foreach (job.script.items[i]) begin
        if (job.script.items[i].req.op != SynResidual || blocks >= job.got.blocks) continue;
        blk = slp_model::read_record(job.script.standard, job.script.items[i].req.resid, beats, rp,
                                     err);
        if (err != ErrNone && err != ErrSignParity) begin
          fail($sformatf(
               "job %0d: unflagged record of block %0d is malformed (%s)",
               job.tag(),
               blocks,
               err_name(
                   err
               )
               ));
          return;
        end
        blocks++;
      end
      check(rp == beats.size(), $sformatf(
            "job %0d: %0d record beats written, %0d accounted for", job.tag(), beats.size(), rp));
    endfunction

    // overwrite one byte of a decoder job's slice
    function void corrupt(slp_tb_job job, int unsigned index, byte unsigned value);
      job.slice_bytes[index] = value;
      job.corrupt = 1;
    endfunction
  endclass

  slp_tb_host host = new();

  // entry points for the tests
  function automatic void setup(longint unsigned seed);
    host.setup(seed);
  endfunction

  task automatic cycles(int unsigned count);
    host.cycles(count);
  endtask

  task automatic reg_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    host.reg_write(addr, data);
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    host.reg_read(addr, data);
  endtask

  task automatic program_bases();
    host.program_bases();
  endtask

  function automatic void write_table();
    host.write_table();
  endfunction

  task automatic set_ctrl(logic [ApbDataW-1:0] pulses);
    host.set_ctrl(pulses);
  endtask

  task automatic load_tables(output bit ok, input int unsigned limit = 20000);
    host.load_tables(ok, limit);
  endtask

  task automatic enable(bit on);
    host.enable(on);
  endtask

  task automatic start(bit load = 1);
    host.start(load);
  endtask

  function automatic longint unsigned alloc(int unsigned bytes, bit any_byte);
    return host.alloc(bytes, any_byte);
  endfunction

  function automatic int unsigned round_beats(int unsigned bytes);
    return host.round_beats(bytes);
  endfunction

  function automatic void forget_jobs();
    host.forget_jobs();
  endfunction

  function automatic void preload_set(longint unsigned addr, byte unsigned bytes[$]);
    host.preload_set(addr, bytes);
  endfunction

  function automatic int unsigned take_tag();
    return host.take_tag();
  endfunction

  function automatic void tag_script(slp_job script);
    host.tag_script(script);
  endfunction

  function automatic slp_tb_job dec_job(slp_job script);
    return host.dec_job(script);
  endfunction

  function automatic void bytes_of(input slp_job script, output byte unsigned bytes[$]);
    host.bytes_of(script, bytes);
  endfunction

  function automatic slp_tb_job dec_job_bytes(slp_job script, byte unsigned bytes[$]);
    return host.dec_job_bytes(script, bytes);
  endfunction

  function automatic slp_tb_job enc_job_records(slp_job script, slp_beat_t beats[$]);
    return host.enc_job_records(script, beats);
  endfunction

  function automatic slp_tb_job make_cut_job(slp_job whole, slp_job cut);
    return host.make_cut_job(whole, cut);
  endfunction

  function automatic slp_tb_job make_job(slp_job script);
    return host.make_job(script);
  endfunction

  function automatic slp_desc_t desc_of(slp_tb_job job);
    return host.desc_of(job);
  endfunction

  function automatic void place(slp_tb_job job);
    host.place(job);
  endfunction

  function automatic void queue_script(slp_tb_job job);
    host.queue_script(job);
  endfunction

  function automatic void expect_ctx(slp_tb_job job);
    host.expect_ctx(job);
  endfunction

  task automatic ring_room();
    host.ring_room();
  endtask

  task automatic submit(slp_tb_job job, bit advance = 1);
    host.submit(job, advance);
  endtask

  task automatic advance_tail();
    host.advance_tail();
  endtask

  task automatic monitor();
    host.monitor();
  endtask

  task automatic drain_completions();
    host.drain_completions();
  endtask

  task automatic wait_done(input longint unsigned limit, output bit ok);
    host.wait_done(limit, ok);
  endtask

  task automatic finish_all(longint unsigned limit = 2_000_000);
    host.finish_all(limit);
  endtask

  function automatic void check_job(slp_tb_job job);
    host.check_job(job);
  endfunction

  function automatic void check_count(string where, string name, longint unsigned seen,
                                      longint unsigned expected);
    host.check_count(where, name, seen, expected);
  endfunction

  // a count of the completion record from low to high, exact when the two are equal
  function automatic void check_within(string where, string name, longint unsigned seen,
                                       longint unsigned low, longint unsigned high);
    if (low == high) check_count(where, name, seen, low);
    else if (seen < low || seen > high)
      fail($sformatf(
           "%s: %s %0d in the completion record, expected %0d to %0d", where, name, seen, low, high
           ));
  endfunction

  // Word 3 and the record buffer of a job that failed. Word 3 counts the expected records,
  // or also whole beats of the open block up to most bytes. The expected beats are
  // written, and the buffer keeps its fill from word 3 through the guard beat behind the
  // capacity.
  function automatic void check_failed_records(string where, slp_tb_job job,
                                               slp_beat_t expected[$], longint unsigned most);
    slp_beat_t seen;
    longint unsigned written;
    longint unsigned exact;
    int unsigned wrong;
    string range_text;
    string wrong_text;

    written = job.got.record_bytes;
    exact = BeatBytes * expected.size();
    range_text = "";
    if (most > exact) range_text = $sformatf(" to %0d in whole beats", most);
    if (written != exact && (written % BeatBytes != 0 || written < exact || written > most))
      fail($sformatf("%s: %0d record bytes in word 3, expected %0d%s", where, written, exact,
                     range_text));

    wrong = 0;
    wrong_text = "";
    foreach (expected[i]) begin
      seen = tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i);
      if (seen === expected[i]) continue;
      if (wrong == 0)
        fail($sformatf(
             "%s: record beat %0d of a block answered RspOk at %h: %h, expected %h",
             where,
             i,
             job.record_addr + BeatBytes * i,
             seen,
             expected[i]
             ));
      wrong++;
      if (wrong <= 6) wrong_text = {wrong_text, $sformatf(" %0d", i)};
    end
    if (wrong > 1)
      fail($sformatf("%s: %0d of the %0d record beats of blocks answered RspOk are wrong (beats%s)",
                     where, wrong, expected.size(), wrong_text));
    for (int unsigned i = written / BeatBytes; i <= job.record_len / BeatBytes; i++) begin
      seen = tb_top.u_mem.read_beat(job.record_addr + BeatBytes * i);
      if (seen !== {BeatBytes{8'hEE}}) begin
        fail($sformatf("%s: record beat %0d at %h written past the %0d bytes of word 3: %h", where,
                       i, job.record_addr + BeatBytes * i, written, seen));
        break;
      end
    end
  endfunction

  // Every request of the job with its expected response, exact unless RspAborted, which
  // returns no result. In lockstep each request waits for the response before it.
  task automatic play_checked(slp_tb_job job, slp_syn_rsp_t rsp[$], bit lockstep = 0);
    slp_syn_item_t item;
    foreach (job.script.items[i]) begin
      item.req = job.script.items[i].req;
      item.rsp = rsp[i];
      item.mode = (rsp[i].status == RspAborted) ? RspMustAbort : RspExact;
      item.job_tag = job.tag();
      item.index = i;
      tb_top.u_syn.push(item);
      if (lockstep) do @(negedge tb_top.clk_i); while (!tb_top.u_syn.idle());
    end
  endtask

  function automatic void check_records(slp_tb_job job, slp_beat_t expected[$]);
    host.check_records(job, expected);
  endfunction

  function automatic void check_bytes(slp_tb_job job);
    host.check_bytes(job);
  endfunction

  function automatic void check_record_shape(slp_tb_job job);
    host.check_record_shape(job);
  endfunction

  function automatic void corrupt(slp_tb_job job, int unsigned index, byte unsigned value);
    host.corrupt(job, index, value);
  endfunction

endmodule
