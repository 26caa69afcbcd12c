module slp_test_bursts;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  // bursts in flight as the interconnect sees them: AR to the last R beat, AW to B
  int unsigned reads_out;
  int unsigned writes_out;
  int unsigned max_reads;
  int unsigned max_writes;
  int unsigned by_id[1 << AxiIdW];
  string max_reads_ids;
  string max_writes_ids;

  function automatic string id_image(bit writes);
    string text;
    text = "";
    foreach (by_id[id])
    if (by_id[id] != 0 && (id >= 8) == writes)
      text = {text, $sformatf(" id %0d: %0d", id, by_id[id])};
    return text;
  endfunction

  always @(posedge tb_top.clk_i) begin
    if (!tb_top.mem_rst_ni) begin
      reads_out  <= 0;
      writes_out <= 0;
    end else begin
      reads_out <= reads_out + 32'(tb_top.arvalid && tb_top.arready) -
          32'(tb_top.rvalid && tb_top.rready && tb_top.rlast);
      writes_out <= writes_out + 32'(tb_top.awvalid && tb_top.awready) -
          32'(tb_top.bvalid && tb_top.bready);
    end
  end

  always @(posedge tb_top.clk_i) begin
    if (!tb_top.mem_rst_ni) begin
      foreach (by_id[id]) by_id[id] = 0;
    end else begin
      if (tb_top.arvalid && tb_top.arready) by_id[tb_top.arid]++;
      if (tb_top.rvalid && tb_top.rready && tb_top.rlast) by_id[tb_top.rid]--;
      if (tb_top.awvalid && tb_top.awready) by_id[tb_top.awid]++;
      if (tb_top.bvalid && tb_top.bready) by_id[tb_top.bid]--;
    end
    if (reads_out > max_reads) begin
      max_reads <= reads_out;
      max_reads_ids = id_image(0);
    end
    if (writes_out > max_writes) begin
      max_writes <= writes_out;
      max_writes_ids = id_image(1);
    end
  end

  initial begin
    max_reads  = 0;
    max_writes = 0;
  end

  a_reads_limit :
  assert property (@(posedge tb_top.clk_i) disable iff (!tb_top.mem_rst_ni)
      reads_out <= ReadBurstsMax)
  else fail($sformatf("%0d read bursts in flight, limit %0d", reads_out, ReadBurstsMax));

  a_writes_limit :
  assert property (@(posedge tb_top.clk_i) disable iff (!tb_top.mem_rst_ni)
      writes_out <= WriteBurstsMax)
  else fail($sformatf("%0d write bursts in flight, limit %0d", writes_out, WriteBurstsMax));

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "bursts_rd": bursts(0);
      "bursts_wr": bursts(1);
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  // Inputs start one beat below a 4 KB boundary, so that each read packet splits into
  // three short bursts, and two jobs' packets fit the stream buffer at once.
  longint unsigned place_addr = BufferBase;

  function automatic void place_job(slp_tb_job job);
    longint unsigned input_addr;
    int unsigned input_len;
    byte unsigned pad[$];

    input_len  = Encoder ? job.record_len : job.slice_len;
    input_addr = ((place_addr >> 12) << 12) + 4096 - BeatBytes;
    place_addr = ((input_addr + input_len + 2 * BeatBytes + 4095) >> 12) << 12;
    if (Encoder) begin
      job.record_addr = input_addr;
      foreach (job.record_beats[i])
      for (int unsigned b = 0; b < BeatBytes; b++)
      tb_top.u_mem.write8(job.record_addr + BeatBytes * i + b, job.record_beats[i][8*b+:8]);
      job.slice_addr = place_addr + 64;
      tb_top.u_mem.fill(job.slice_addr, job.slice_len + BeatBytes, 8'hCD);
      tb_top.u_mem.allow_writes(job.slice_addr, job.slice_addr + job.slice_len - 1);
      place_addr = ((job.slice_addr + job.slice_len + 4095) >> 12) << 12;
    end else begin
      job.slice_addr = input_addr;
      tb_top.u_mem.write_bytes(job.slice_addr, job.slice_bytes);
      for (int unsigned i = 0; i < 2 * BeatBytes; i++) pad.push_back(8'(gen().range(1, 255)));
      tb_top.u_mem.write_bytes(job.slice_addr + job.slice_len, pad);
      job.record_addr = place_addr;
      tb_top.u_mem.fill(job.record_addr, job.record_len + BeatBytes, 8'hEE);
      tb_top.u_mem.allow_writes(job.record_addr, job.record_addr + job.record_len - 1);
      place_addr = ((job.record_addr + job.record_len + 4095) >> 12) << 12;
    end
    job.placed = 1;
  endfunction

  // an H.265 job whose input stream is 20 to 32 beats long
  function automatic slp_tb_job short_job();
    slp_tb_job   job;
    int unsigned input_len;
    for (int attempt = 0; attempt < 200; attempt++) begin
      job = tb_top.u_env.make_job(gen().hevc_throughput_job(gen().range(1, 3)));
      input_len = Encoder ? job.record_len : job.slice_len;
      if (input_len >= 20 * BeatBytes && input_len <= 32 * BeatBytes) return job;
    end
    fail("no H.265 job with an input of 20 to 32 beats in 200 attempts");
    return job;
  endfunction

  function automatic slp_job saving_job();
    slp_job  script;
    slp_item last;
    script = gen().hevc_throughput_job(3);
    last = script.items.pop_back();
    script.save_wpp = 1;
    script.save_dep = 1;
    script.add_snapshot(SnapWpp);
    script.add_snapshot(SnapDep);
    script.items.push_back(last);
    return script;
  endfunction

  // Read test: short jobs, read data 1,500 cycles late on the input streams and 100
  // cycles elsewhere, so that the running job's input, the next job's input and its
  // initial states are all in flight while the next descriptor is read. Write test:
  // reads at once and B responses 3,000 cycles late, so that every write stream holds
  // its bursts.
  task automatic bursts(bit writes);
    slp_tb_job jobs[$];
    slp_tb_job job;
    int unsigned count;
    int unsigned latency;

    if (!$value$plusargs("JOBS=%d", count)) count = 16;
    if (!$value$plusargs("LATENCY=%d", latency)) latency = writes ? 3000 : 1500;
    tb_top.u_env.start();
    if (writes) begin
      mem_fast();
      mem_cfg.wr_lat_min = latency;
      mem_cfg.wr_lat_max = latency;
    end else begin
      mem_fixed_latency(100);
    end
    syn_cfg = '{0, 1, 100};

    for (int unsigned i = 0; i < count; i++) begin
      // encoder jobs of three blocks, each writing several slice bursts and then both
      // saved sets
      if (writes && Encoder) job = tb_top.u_env.make_job(saving_job());
      else job = short_job();
      if (!writes || !Encoder) place_job(job);
      if (!writes)
        tb_top.u_mem.add_fault(
            Encoder ? job.record_addr : job.slice_addr,
            Encoder ? job.record_addr + job.record_len - 1 : job.slice_addr + job.slice_len - 1, 0,
            AxiRespOkay, -1, 0, latency);
      jobs.push_back(job);
    end
    max_reads  = 0;
    max_writes = 0;
    foreach (jobs[i]) tb_top.u_env.submit(jobs[i]);
    tb_top.u_env.finish_all(20_000_000);
    tb_top.u_mem.clear_faults();

    note($sformatf(
         "bursts in flight: at most %0d reads (%s) and %0d writes (%s)",
         max_reads,
         max_reads_ids,
         max_writes,
         max_writes_ids
         ));
    if (writes)
      check(max_writes == WriteBurstsMax, $sformatf(
            "at most %0d write bursts in flight, expected %0d", max_writes, WriteBurstsMax));
    else
      check(max_reads == ReadBurstsMax, $sformatf(
            "at most %0d read bursts in flight, expected %0d", max_reads, ReadBurstsMax));
  endtask

endmodule
