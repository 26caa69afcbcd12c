module bits_enc_test #(
    parameter int unsigned Seed = 1,
    parameter int unsigned Jobs = 400
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import slp_pkg::*;

  typedef enum int {
    CapAmple,
    CapExact,
    CapShortOne,
    CapMid,
    CapZero
  } cap_e;

  typedef enum int {
    PlanNormal,
    PlanAbort,
    PlanSteady,
    PlanBurst
  } plan_e;

  class enc_job;
    slp_pack_t words[$];
    byte unsigned bytes[$];
    byte unsigned expect_bytes[$];
    int unsigned zero_prefix;
    int unsigned capacity;
    cap_e cap;
    plan_e plan;
    int unsigned abort_at;
  endclass

  logic rst_n;
  logic job_start;
  slp_job_cfg_t job_cfg;
  logic abort;
  slp_pack_t pack;
  logic pack_valid;
  logic pack_ready;
  slp_byte_beat_t sout;
  logic sout_valid;
  logic sout_ready;
  logic overflow;
  logic job_done;
  logic [31:0] stream_bytes;
  slp_err_ev_t err;
  logic idle;

  slp_bits_enc dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_start_i   (job_start),
      .job_cfg_i     (job_cfg),
      .abort_i       (abort),
      .pack_i        (pack),
      .pack_valid_i  (pack_valid),
      .pack_ready_o  (pack_ready),
      .sout_o        (sout),
      .sout_valid_o  (sout_valid),
      .sout_ready_i  (sout_ready),
      .overflow_o    (overflow),
      .done_o        (job_done),
      .stream_bytes_o(stream_bytes),
      .err_o         (err),
      .idle_o        (idle)
  );

  enc_job cur;
  int word_idx;
  bit holding;
  byte unsigned got[$];
  bit got_last;
  int job_cycles;
  int ctl_state;
  int wait_cycles;
  bit abort_next;
  int ready_low;
  int steady_cycles;
  int burst_bits;
  int burst_cycles;
  int reset_at;
  bit force_start;
  int ovf_cycle;
  int last_cycle;
  int n_late_ovf;

  int n_jobs;
  int n_done;
  int n_ovf;
  int n_exact;
  int n_short_one;
  int n_abort;
  int n_resets;
  int n_inserted;
  int n_beats;

  localparam int CtlIdle = 0;
  localparam int CtlRun = 1;
  localparam int CtlAbort = 2;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 12) begin
      $display("ERROR enc at %0t: %s", $time, msg);
    end
  endfunction

  // behavioral packer: bits to bytes with zero padding, then escaping
  function automatic void pack_model(enc_job j);
    bit bits[$];
    int unsigned zeros;
    foreach (j.words[w]) begin
      for (int i = 0; i < int'(j.words[w].count); i++) begin
        bits.push_back(j.words[w].data[PackW-1-i]);
      end
      if (j.words[w].align || j.words[w].last) begin
        while (bits.size() % 8 != 0) begin
          bits.push_back(1'b0);
        end
      end
    end
    j.bytes.delete();
    for (int b = 0; b < bits.size() / 8; b++) begin
      byte unsigned v;
      for (int i = 0; i < 8; i++) begin
        v[7-i] = bits[8*b+i];
      end
      j.bytes.push_back(v);
    end
    j.expect_bytes.delete();
    zeros = j.zero_prefix;
    foreach (j.bytes[i]) begin
      if (zeros >= 2 && j.bytes[i] <= 8'h03) begin
        j.expect_bytes.push_back(8'h03);
        zeros = 0;
        n_inserted++;
      end
      j.expect_bytes.push_back(j.bytes[i]);
      zeros = (j.bytes[i] == 8'h00) ? zeros + 1 : 0;
    end
  endfunction

  function automatic enc_job make_job();
    enc_job j;
    int unsigned n;
    int unsigned density;
    int unsigned r;
    j = new();
    j.zero_prefix = $urandom_range(2);
    r = $urandom_range(99);
    j.plan = (r < 15) ? PlanAbort : (r < 20) ? PlanSteady : (r < 25) ? PlanBurst : PlanNormal;
    n = (j.plan == PlanNormal || j.plan == PlanAbort) ? $urandom_range(60, 1) : 200;
    density = $urandom_range(3);
    for (int w = 0; w < n; w++) begin
      slp_pack_t   p;
      int unsigned c;
      r = $urandom_range(99);
      if (j.plan == PlanSteady) begin
        c = 16;
      end else if (j.plan == PlanBurst) begin
        c = 64;
      end else begin
        c = (r < 5) ? 0 : (r < 55) ? $urandom_range(8, 1) : (r < 80) ?
            $urandom_range(32, 9) : (r < 90) ? $urandom_range(63, 33) : 64;
      end
      p.data = {$urandom, $urandom};
      // most jobs are zero-heavy so that escapes are common
      for (int i = 0; i < PackW; i++) begin
        case (density)
          0: p.data[i] = p.data[i] & ($urandom_range(15) == 0);
          1: p.data[i] = p.data[i] & ($urandom_range(63) == 0);
          2: p.data[i] = p.data[i] & ($urandom_range(3) == 0);
          default: ;
        endcase
      end
      // bits past the count are garbage that the packer must ignore
      for (int i = 0; i < PackW - int'(c); i++) begin
        p.data[i] = 1'($urandom);
      end
      p.count = PackCountW'(c);
      p.align = ($urandom_range(9) == 0);
      p.last  = (w == n - 1);
      j.words.push_back(p);
    end
    pack_model(j);
    r = $urandom_range(99);
    j.cap = (r < 45) ? CapAmple : (r < 60) ? CapExact : (r < 75) ? CapShortOne :
        (r < 95) ? CapMid : CapZero;
    case (j.cap)
      CapAmple: j.capacity = j.expect_bytes.size() + $urandom_range(40);
      CapExact: j.capacity = j.expect_bytes.size();
      CapShortOne: j.capacity = j.expect_bytes.size() - 1;
      CapMid: j.capacity = $urandom_range(j.expect_bytes.size());
      default: j.capacity = 0;
    endcase
    if (j.expect_bytes.size() == 0) begin
      j.capacity = $urandom_range(3);
    end
    if (j.plan != PlanNormal && j.plan != PlanAbort) begin
      j.capacity = j.expect_bytes.size() + 16;
    end
    j.abort_at = $urandom_range(n);
    return j;
  endfunction

  task automatic drive();
    job_start = 1'b0;
    abort = abort_next;
    sout_ready = (cur != null && (cur.plan == PlanSteady || cur.plan == PlanBurst)) ? 1'b1 :
        ($urandom_range(3) != 0);
    if (holding) begin
      pack_valid = 1'b1;
      return;
    end
    pack_valid = 1'b0;
    pack = '0;
    case (ctl_state)
      CtlIdle: begin
        if (idle && (force_start || $urandom_range(3) == 0)) begin
          force_start = 1'b0;
          cur = make_job();
          job_start = 1'b1;
          job_cfg = '0;
          job_cfg.zero_prefix = 2'(cur.zero_prefix);
          job_cfg.slice_len = cur.capacity;
          job_cfg.standard = StdHevc;
        end
      end
      CtlRun: begin
        if (cur.plan == PlanAbort && word_idx >= int'(cur.abort_at)) begin
          abort = 1'b1;
          abort_next = 1'b1;
        end else if (word_idx < cur.words.size()) begin
          if (cur.plan == PlanSteady || cur.plan == PlanBurst || $urandom_range(2) != 0) begin
            pack = cur.words[word_idx];
            pack_valid = 1'b1;
          end
        end
      end
      default: ;
    endcase
  endtask

  task automatic check_and_update();
    job_cycles++;
    holding = pack_valid && !pack_ready;
    if (job_start) begin
      ctl_state = CtlRun;
      word_idx  = 0;
      got.delete();
      got_last   = 1'b0;
      job_cycles = 0;
      ovf_cycle  = -1;
      abort_next = 1'b0;
      n_jobs++;
      return;
    end
    case (ctl_state)
      CtlRun: begin
        if (abort) begin
          ctl_state = CtlAbort;
          wait_cycles = 0;
          holding = 1'b0;
          return;
        end
        if (cur.plan == PlanSteady && word_idx > 0 && word_idx < cur.words.size()) begin
          steady_cycles++;
          ready_low += !pack_ready;
        end
        if (cur.plan == PlanBurst && word_idx < cur.words.size()) begin
          burst_cycles++;
        end
        if (pack_valid && pack_ready) begin
          burst_bits += (cur.plan == PlanBurst) ? int'(pack.count) : 0;
          word_idx++;
        end
        if (sout_valid && sout_ready) begin
          n_beats++;
          if (got_last) begin
            fail("beat after the last beat");
          end
          if (!sout.last && sout.count != 16) begin
            fail($sformatf("beat of %0d bytes before the last", sout.count));
          end
          for (int i = 0; i < int'(sout.count); i++) begin
            got.push_back(sout.data[8*i+:8]);
          end
          got_last   = sout.last;
          last_cycle = job_cycles;
        end
        if (overflow && ovf_cycle < 0) begin
          ovf_cycle = job_cycles;
        end
        if (err.valid && !job_done) begin
          fail("error outside done");
        end
        if (job_done) begin
          check_result();
          ctl_state = CtlIdle;
        end else if (job_cycles > 20000) begin
          fail("job did not finish");
          ctl_state = CtlIdle;
        end
      end
      CtlAbort: begin
        wait_cycles++;
        if (sout_valid) begin
          fail("beat presented after abort");
        end
        if (idle) begin
          n_abort++;
          ctl_state = CtlIdle;
        end else if (wait_cycles > 10) begin
          fail("not idle after abort");
          ctl_state = CtlIdle;
        end
      end
      default: ;
    endcase
  endtask

  task automatic check_result();
    int unsigned need;
    int unsigned keep;
    bit ovf;
    need = cur.expect_bytes.size();
    ovf  = (need > cur.capacity);
    keep = ovf ? cur.capacity : need;
    n_done++;
    n_ovf += ovf;
    n_exact += (cur.cap == CapExact);
    n_short_one += (cur.cap == CapShortOne && ovf);
    if (!got_last) begin
      fail("done before the last beat");
    end
    if (!ovf && job_cycles != last_cycle + 2) begin
      fail($sformatf("done %0d cycles after the last beat", job_cycles - last_cycle));
    end
    // after an overflow the write packet ends at once, not at the end of the job
    if (ovf && ovf_cycle >= 0 && job_cycles > ovf_cycle + 60) begin
      n_late_ovf++;
      if (last_cycle > ovf_cycle + 40) begin
        fail($sformatf("final beat %0d cycles after the overflow", last_cycle - ovf_cycle));
      end
    end
    if (stream_bytes != need) begin
      fail($sformatf("stream_bytes %0d, model %0d", stream_bytes, need));
    end
    if (overflow !== ovf) begin
      fail($sformatf("overflow %0d with %0d bytes into %0d", overflow, need, cur.capacity));
    end
    if (err.valid !== ovf || (ovf && err.code != ErrStreamOverflow)) begin
      fail($sformatf("error event %0d code %h at done, overflow %0d", err.valid, err.code, ovf));
    end
    if (got.size() != keep) begin
      fail($sformatf(
           "%0d bytes written, expected %0d (capacity %0d)", got.size(), keep, cur.capacity));
    end else begin
      for (int i = 0; i < int'(keep); i++) begin
        if (got[i] != cur.expect_bytes[i]) begin
          fail($sformatf("byte %0d is %h, model %h", i, got[i], cur.expect_bytes[i]));
          break;
        end
      end
    end
    if (!idle) begin
      fail("not idle after done");
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    pack_valid = 1'b0;
    job_start = 1'b0;
    abort = 1'b0;
    abort_next = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      #1;
      if (pack_ready !== 1'b0 || sout_valid !== 1'b0) begin
        fail("pack_ready or sout_valid in reset");
      end
    end
    holding = 1'b0;
    ctl_state = CtlIdle;
    cur = null;
    force_start = 1'b1;
    rst_n = 1'b1;
  endtask

  initial begin
    rst_n = 1'b0;
    void'($urandom(Seed));
    done = 1'b0;
    errors = 0;
    job_cfg = '0;
    pack = '0;
    sout_ready = 1'b0;
    @(negedge clk);
    do_reset(3);
    reset_at = $urandom_range(Jobs / 3, Jobs / 6);

    while (n_jobs < Jobs) begin
      drive();
      #1;
      check_and_update();
      @(negedge clk);
      if (n_jobs >= reset_at && ctl_state == CtlRun && word_idx > 2) begin
        n_resets++;
        reset_at = n_jobs + $urandom_range(Jobs / 3, Jobs / 6);
        do_reset($urandom_range(3, 1));
      end
    end
    job_start  = 1'b0;
    pack_valid = 1'b0;

    $display("enc: %0d jobs: %0d done, %0d overflows (%0d by one byte), %0d exact fits", n_jobs,
             n_done, n_ovf, n_short_one, n_exact);
    $display("enc: %0d aborts, %0d resets, %0d inserted 0x03, %0d beats, %0d early overflows",
             n_abort, n_resets, n_inserted, n_beats, n_late_ovf);
    $display("enc: steady 16-bit words stalled %0d of %0d cycles, bursts %0d bits in %0d cycles",
             ready_low, steady_cycles, burst_bits, burst_cycles);
    if (ready_low != 0) begin
      fail("packer stalled a steady 16 bits per cycle");
    end
    if (burst_cycles == 0 || burst_bits < 30 * burst_cycles) begin
      fail("packer below 30 bits per cycle on 64-bit bursts");
    end
    if (n_ovf < 20 || n_short_one < 5 || n_exact < 20 || n_abort < 20 || n_resets < 1 ||
        n_late_ovf < 5) begin
      fail("stimulus missed a case");
    end
    done = 1'b1;
  end

endmodule
