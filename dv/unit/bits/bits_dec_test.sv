module bits_dec_test #(
    parameter int unsigned Seed = 1,
    parameter int unsigned Jobs = 400
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import slp_pkg::*;

  typedef enum int {
    PlanTrail,
    PlanAbort,
    PlanRate
  } plan_e;

  // one slice packet as stored in memory, with its payload after removal
  class dec_packet;
    byte unsigned stored[$];
    byte unsigned pay[$];
    int unsigned index[$];
    int unsigned zero_prefix;
    bit own;
    bit released;
    plan_e plan;
    int unsigned plan_end;
    int unsigned abort_at;
    bit gapless;
    int id;
  endclass

  logic rst_n;
  logic job_start;
  slp_job_cfg_t job_cfg;
  logic abort;
  slp_rd_beat_t beat;
  logic beat_valid;
  logic beat_ready;
  logic [WindowW-1:0] win_bits;
  logic [WindowCountW-1:0] win_count;
  logic win_final;
  logic [TakeW-1:0] win_take;
  logic [2:0] win_bitpos;
  logic trail_check;
  logic trail_done;
  slp_err_ev_t err;
  logic [31:0] byte_pos;
  logic [31:0] stream_bytes;
  logic starved;
  logic idle;

  slp_bits_dec dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_start_i   (job_start),
      .job_cfg_i     (job_cfg),
      .abort_i       (abort),
      .slice_beat_i  (beat),
      .slice_valid_i (beat_valid),
      .slice_ready_o (beat_ready),
      .win_bits_o    (win_bits),
      .win_count_o   (win_count),
      .win_final_o   (win_final),
      .win_take_i    (win_take),
      .win_bitpos_o  (win_bitpos),
      .trail_check_i (trail_check),
      .trail_done_o  (trail_done),
      .err_o         (err),
      .byte_pos_o    (byte_pos),
      .stream_bytes_o(stream_bytes),
      .starved_o     (starved),
      .idle_o        (idle)
  );

  // stream order of every packet handed to the driver
  dec_packet stream[$];
  int drv_pkt;
  int drv_byte;
  bit drv_first;
  bit drv_empty_last;
  bit drv_holding;
  slp_rd_beat_t drv_beat;
  int drv_beat_bytes;

  // job under way
  dec_packet cur;
  int next_item;
  int ctl_state;
  int unsigned pos;
  int wait_cycles;
  int job_cycles;
  int rate_low;
  int rate_cycles;
  bit err_seen;
  bit abort_next;
  int unsigned late_take;
  int n_late;
  int unsigned err_pos_seen;

  // counters for the summary
  int n_jobs;
  int n_pass;
  int n_fail;
  int n_stop;
  int n_abort;
  int n_rate;
  int n_resets;
  int n_ep;
  int n_beats;

  localparam int CtlIdle = 0;
  localparam int CtlRun = 1;
  localparam int CtlTrail = 2;
  localparam int CtlAbort = 3;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 12) begin
      $display("ERROR dec at %0t: %s", $time, msg);
    end
    if (errors == 1 && cur != null) begin
      $display("  job %0d plan %s prefix %0d, stored %p", cur.id, cur.plan.name(), cur.zero_prefix,
               cur.stored);
    end
  endfunction

  function automatic void ep_remove(dec_packet p);
    int unsigned zeros;
    p.pay.delete();
    p.index.delete();
    zeros = p.zero_prefix;
    foreach (p.stored[i]) begin
      if (zeros >= 2 && p.stored[i] == 8'h03) begin
        zeros = 0;
        continue;
      end
      p.pay.push_back(p.stored[i]);
      p.index.push_back(i);
      zeros = (p.stored[i] == 8'h00) ? zeros + 1 : 0;
    end
  endfunction

  function automatic bit pay_bit(dec_packet p, int unsigned i);
    return p.pay[i/8][7-(i%8)];
  endfunction

  // random stored bytes, rich in zero runs and 0x03 after two zeros
  function automatic void random_body(dec_packet p, int unsigned len, bit plain);
    while (p.stored.size() < len) begin
      int unsigned kind;
      kind = $urandom_range(99);
      if (plain) begin
        p.stored.push_back(8'($urandom_range(255, 16)));
      end else if (kind < 40) begin
        p.stored.push_back(8'($urandom));
      end else if (kind < 55) begin
        p.stored.push_back(8'h00);
        p.stored.push_back(8'h00);
        p.stored.push_back(8'h03);
        p.stored.push_back(8'(($urandom_range(1) == 1) ? $urandom_range(3) : $urandom));
      end else if (kind < 70) begin
        repeat ($urandom_range(4, 1)) p.stored.push_back(8'h00);
      end else if (kind < 77) begin
        repeat ($urandom_range(
            3, 1
        )) begin
          p.stored.push_back(8'h00);
          p.stored.push_back(8'h00);
          p.stored.push_back(8'h03);
        end
      end else if (kind < 85) begin
        p.stored.push_back(8'h03);
      end else begin
        p.stored.push_back(8'($urandom_range(3)));
      end
    end
  endfunction

  // escape payload bytes onto the stored stream, continuing its zero count
  function automatic void append_escaped(dec_packet p, byte unsigned tail[$]);
    byte unsigned base_pay[$];
    int unsigned  zeros;
    ep_remove(p);
    base_pay = p.pay;
    zeros = p.zero_prefix;
    foreach (p.stored[i]) begin
      if (zeros >= 2 && p.stored[i] == 8'h03) begin
        zeros = 0;
      end else begin
        zeros = (p.stored[i] == 8'h00) ? zeros + 1 : 0;
      end
    end
    foreach (tail[i]) begin
      if (zeros >= 2 && tail[i] <= 8'h03) begin
        p.stored.push_back(8'h03);
        zeros = 0;
      end
      p.stored.push_back(tail[i]);
      zeros = (tail[i] == 8'h00) ? zeros + 1 : 0;
    end
    if (zeros >= 2 && $urandom_range(1) == 1) begin
      p.stored.push_back(8'h03);
    end
    ep_remove(p);
    if (p.pay.size() != base_pay.size() + tail.size()) begin
      fail("testbench escape mismatch");
    end
  endfunction

  function automatic dec_packet make_packet(bit own, plan_e plan);
    dec_packet p;
    byte unsigned tail[$];
    int unsigned stop_bit;
    int unsigned stop_index;
    p = new();
    p.own = own;
    p.plan = plan;
    p.zero_prefix = $urandom_range(2);
    p.gapless = (plan == PlanRate);
    random_body(p, (plan == PlanRate) ? 400 : $urandom_range(120), plan == PlanRate);

    // stop byte, then cabac_zero_words
    stop_bit = $urandom_range(7);
    tail.push_back(
        8'(((plan == PlanRate) ? 0 : $urandom) & ~((2 << stop_bit) - 1)) | 8'(1 << stop_bit));
    repeat ((plan == PlanRate) ? 0 : $urandom_range(5)) tail.push_back(8'h00);
    if (plan == PlanTrail && $urandom_range(9) == 0 && tail.size() > 1) begin
      tail[$urandom_range(tail.size()-1, 1)] = 8'($urandom_range(255, 1));
    end
    append_escaped(p, tail);
    stop_index = p.pay.size() - tail.size();
    p.plan_end = 8 * stop_index + 8 - stop_bit;
    if (plan == PlanTrail && $urandom_range(9) == 0) begin
      p.plan_end = $urandom_range(p.plan_end - 1, 1);
    end
    p.abort_at = $urandom_range(8 * p.pay.size());
    foreach (p.stored[i]) begin
      if (i >= 2 && p.stored[i] == 8'h03 && p.stored[i-1] == 8'h00 && p.stored[i-2] == 8'h00) begin
        n_ep++;
      end
    end
    return p;
  endfunction

  // stream driver: beats at any lane offset, random gaps, held until taken
  task automatic driver_drive();
    dec_packet p;
    beat_valid = 1'b0;
    beat = drv_beat;
    // the job unit withholds beats during an abort and drops the rest of the aborted packet
    if (abort) begin
      if (!job_start && drv_pkt < stream.size() && stream[drv_pkt] == cur) begin
        drv_pkt++;
        drv_byte = 0;
        drv_first = 1'b1;
        drv_empty_last = ($urandom_range(7) == 0);
      end
      drv_holding = 1'b0;
      return;
    end
    if (drv_holding) begin
      beat_valid = 1'b1;
      return;
    end
    if (drv_pkt >= stream.size()) begin
      return;
    end
    p = stream[drv_pkt];
    if (!p.released) begin
      return;
    end
    if (!p.gapless && !force_start && $urandom_range(3) == 0) begin
      return;
    end
    drv_beat = '0;
    if (drv_byte < p.stored.size()) begin
      int lo;
      int room;
      int count;
      lo = drv_first ? $urandom_range(15) : (($urandom_range(7) == 0) ? $urandom_range(15) : 0);
      room = 16 - lo;
      count = (p.stored.size() - drv_byte < room) ? p.stored.size() - drv_byte : room;
      if (!p.gapless && $urandom_range(5) == 0) begin
        count = $urandom_range(count, 1);
      end
      for (int i = 0; i < 16; i++) begin
        drv_beat.data[8*i+:8] = 8'($urandom);
      end
      for (int i = 0; i < count; i++) begin
        drv_beat.data[8*(lo+i)+:8] = p.stored[drv_byte+i];
      end
      drv_beat.lo = 4'(lo);
      drv_beat.count = 5'(count);
      drv_beat.last = (drv_byte + count == p.stored.size()) && !drv_empty_last;
      drv_beat_bytes = count;
    end else begin
      drv_beat.lo = 4'($urandom);
      drv_beat.count = '0;
      drv_beat.last = 1'b1;
      drv_beat_bytes = 0;
    end
    drv_beat.err = 1'b0;
    beat = drv_beat;
    beat_valid = 1'b1;
  endtask

  task automatic driver_accept();
    dec_packet p;
    drv_holding = beat_valid && !beat_ready;
    if (!(beat_valid && beat_ready)) begin
      return;
    end
    p = stream[drv_pkt];
    n_beats++;
    if (!p.released) begin
      fail($sformatf("beat of packet %0d taken before its job start", p.id));
    end
    drv_byte += drv_beat_bytes;
    drv_first = 1'b0;
    if (drv_beat.last) begin
      drv_pkt++;
      drv_byte = 0;
      drv_first = 1'b1;
      drv_empty_last = ($urandom_range(7) == 0);
    end
  endtask

  function automatic bit packet_sent(dec_packet p);
    for (int i = 0; i < drv_pkt; i++) begin
      if (stream[i] == p) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned expect_pos(dec_packet p, int unsigned bits);
    if (bits == 0) begin
      return 0;
    end
    return p.index[(bits+7)/8-1] + 1;
  endfunction

  // first nonzero payload bit at or after a position, or -1
  function automatic int first_one(dec_packet p, int unsigned from);
    for (int unsigned i = from; i < 8 * p.pay.size(); i++) begin
      if (pay_bit(p, i)) begin
        return int'(i);
      end
    end
    return -1;
  endfunction

  // window contents against the payload
  task automatic check_window();
    int unsigned left;
    left = 8 * cur.pay.size() - pos;
    if (int'(win_count) > WindowW) begin
      fail($sformatf("win_count %0d above the window", win_count));
    end
    if (int'(win_count) > left) begin
      fail($sformatf("win_count %0d, only %0d bits left", win_count, left));
    end
    if (win_final && int'(win_count) != left) begin
      fail($sformatf("win_final with %0d bits, %0d left", win_count, left));
    end
    if (win_final && !packet_sent(cur)) begin
      fail("win_final before the last beat");
    end
    if (win_bitpos != 3'(pos)) begin
      fail($sformatf("win_bitpos %0d at bit %0d", win_bitpos, pos));
    end
    if (byte_pos != expect_pos(cur, pos)) begin
      fail($sformatf("byte_pos %0d at bit %0d, expected %0d", byte_pos, pos, expect_pos(cur, pos)));
    end
    for (int i = 0; i < int'(win_count); i++) begin
      if (win_bits[WindowW-1-i] !== pay_bit(cur, pos + i)) begin
        fail($sformatf("window bit %0d at position %0d", i, pos));
        break;
      end
    end
    if (starved && (win_count >= 32 || win_final)) begin
      fail("starved with a full or final window");
    end
  endtask

  function automatic int unsigned pick_take(int unsigned limit);
    int unsigned r;
    if (limit == 0) begin
      return 0;
    end
    r = $urandom_range(9);
    if (r < 3) begin
      return 0;
    end else if (r < 8) begin
      return $urandom_range((limit < 8) ? limit : 8);
    end
    return $urandom_range(limit);
  endfunction

  // jobs in stream order; the job unit passes no other packet
  task automatic add_items();
    dec_packet p;
    plan_e plan;
    plan = ($urandom_range(4) == 0) ? PlanAbort : PlanTrail;
    if ($urandom_range(24) == 0) begin
      plan = PlanRate;
    end
    p = make_packet(1'b1, plan);
    p.id = stream.size();
    stream.push_back(p);
  endtask

  task automatic controller_drive();
    abort = abort_next;
    job_start = 1'b0;
    trail_check = 1'b0;
    win_take = '0;
    case (ctl_state)
      CtlIdle: begin
        if (next_item < stream.size() && stream[next_item].own && idle &&
            (force_start || $urandom_range(
                2
            ) == 0)) begin
          force_start = 1'b0;
          cur = stream[next_item];
          next_item++;
          cur.released = 1'b1;
          job_start = 1'b1;
          job_cfg = '0;
          job_cfg.zero_prefix = 2'(cur.zero_prefix);
          job_cfg.slice_len = cur.stored.size();
          job_cfg.standard = StdHevc;
        end
      end
      CtlRun: begin
        int unsigned limit;
        limit = int'(win_count);
        if (limit > TakeMax) begin
          limit = TakeMax;
        end
        if (cur.plan == PlanAbort) begin
          if (pos >= cur.abort_at || job_cycles > 3000) begin
            abort = 1'b1;
            abort_next = 1'b1;
          end else if (limit > cur.abort_at - pos) begin
            limit = cur.abort_at - pos;
          end
        end else if (limit > cur.plan_end - pos) begin
          limit = cur.plan_end - pos;
        end
        if (!abort) begin
          if (cur.plan == PlanRate) begin
            win_take = TakeW'(limit);
          end else begin
            win_take = TakeW'(pick_take(limit));
          end
          if (cur.plan != PlanAbort && pos == cur.plan_end) begin
            win_take = '0;
            trail_check = 1'b1;
          end else if (cur.plan != PlanAbort && cur.plan_end - pos <= limit && $urandom_range(
                  3
              ) == 0) begin
            // the last take of the terminate bin lands with the check or one cycle after it
            trail_check = 1'b1;
            if ($urandom_range(1) == 1) begin
              win_take = TakeW'(cur.plan_end - pos);
            end else begin
              win_take  = '0;
              late_take = cur.plan_end - pos;
            end
          end
        end
      end
      CtlTrail: begin
        win_take = TakeW'(late_take);
        n_late += (late_take != 0);
      end
      CtlAbort: ;
      default:  ;
    endcase
  endtask

  task automatic controller_check();
    if (job_start) begin
      return;
    end
    case (ctl_state)
      CtlRun: begin
        if (!abort) begin
          check_window();
        end
        if (idle && (pos < 8 * cur.pay.size() || !packet_sent(cur))) begin
          fail("idle with slice data left");
        end
        if (cur.plan == PlanRate) begin
          int unsigned left;
          left = 8 * cur.pay.size() - pos;
          rate_cycles++;
          if (job_cycles == 2 && win_count == '0) begin
            fail("no bits in the window three cycles after the start");
          end
          if (job_cycles > 5 && int'(win_count) < ((left < TakeMax) ? left : TakeMax)) begin
            rate_low++;
          end
        end
      end
      CtlTrail: begin
        if (err.valid) begin
          if (err.code != ErrTrailing) begin
            fail($sformatf("error code %h", err.code));
          end
          if (err_seen) begin
            fail("second error");
          end
          err_seen = 1'b1;
          err_pos_seen = byte_pos;
        end
      end
      default: ;
    endcase
  endtask

  task automatic controller_update();
    job_cycles++;
    if (job_start) begin
      ctl_state = CtlRun;
      pos = 0;
      job_cycles = 0;
      abort_next = 1'b0;
      late_take = 0;
      err_seen = 1'b0;
      n_jobs++;
      n_rate += (cur.plan == PlanRate);
      return;
    end
    case (ctl_state)
      CtlRun: begin
        if (abort) begin
          ctl_state   = CtlAbort;
          wait_cycles = 0;
        end else if (trail_check) begin
          pos += int'(win_take);
          ctl_state   = CtlTrail;
          wait_cycles = 0;
        end else begin
          pos += int'(win_take);
        end
      end
      CtlTrail: begin
        wait_cycles++;
        pos += late_take;
        late_take = 0;
        if (trail_done) begin
          int one;
          // a zero as the last bit taken fails at its own byte, ahead of any later 1
          if (!pay_bit(cur, pos - 1)) begin
            one = int'(pos) - 1;
            n_stop++;
          end else begin
            one = first_one(cur, pos);
          end
          if (one < 0) begin
            n_pass++;
            if (err_seen) begin
              fail("trailing check failed on clean trailing data");
            end
            if (stream_bytes != cur.stored.size()) begin
              fail($sformatf("stream_bytes %0d, packet %0d", stream_bytes, cur.stored.size()));
            end
            if (byte_pos != cur.index[cur.pay.size()-1] + 1) begin
              fail($sformatf("byte_pos %0d after the check", byte_pos));
            end
            if (!idle) begin
              fail("not idle at trail_done");
            end
            ctl_state = CtlIdle;
          end else begin
            n_fail++;
            if (!err_seen) begin
              fail($sformatf("trailing check passed, bad bit %0d at the check from %0d", one, pos));
            end else if (err_pos_seen != cur.index[one/8] + 1) begin
              fail($sformatf(
                   "trailing error at byte %0d, expected %0d", err_pos_seen, cur.index[one/8] + 1));
            end
            abort_next  = 1'b1;
            ctl_state   = CtlAbort;
            wait_cycles = 0;
          end
        end else if (wait_cycles > 5000) begin
          fail("no trail_done");
          ctl_state = CtlIdle;
        end
      end
      CtlAbort: begin
        wait_cycles++;
        if (idle) begin
          if (cur.plan == PlanAbort) begin
            n_abort++;
          end
          ctl_state = CtlIdle;
        end else if (wait_cycles > 2) begin
          fail("not idle two cycles after the abort");
          ctl_state = CtlIdle;
        end
      end
      default: ;
    endcase
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    beat_valid = 1'b0;
    job_start = 1'b0;
    abort = 1'b0;
    abort_next = 1'b0;
    trail_check = 1'b0;
    win_take = '0;
    repeat (cycles) begin
      @(negedge clk);
      #1;
      if (beat_ready !== 1'b0) begin
        fail("slice_ready in reset");
      end
    end
    // the stream restarts with the reset
    stream.delete();
    drv_pkt = 0;
    drv_byte = 0;
    drv_first = 1'b1;
    drv_holding = 1'b0;
    drv_empty_last = 1'b0;
    next_item = 0;
    ctl_state = CtlIdle;
    cur = null;
    force_start = 1'b1;
    rst_n = 1'b1;
  endtask

  int reset_at;
  bit force_start;

  initial begin
    rst_n = 1'b0;
    void'($urandom(Seed));
    done = 1'b0;
    errors = 0;
    job_cfg = '0;
    beat = '0;
    @(negedge clk);
    do_reset(3);
    reset_at = $urandom_range(Jobs / 3, Jobs / 6);

    while (n_jobs < Jobs) begin
      if (stream.size() - next_item < 3) begin
        add_items();
      end
      controller_drive();
      driver_drive();
      #1;
      controller_check();
      driver_accept();
      controller_update();
      @(negedge clk);
      if (n_jobs >= reset_at && ctl_state == CtlRun && pos > 16) begin
        n_resets++;
        reset_at = n_jobs + $urandom_range(Jobs / 3, Jobs / 6);
        do_reset($urandom_range(3, 1));
      end
    end
    job_start = 1'b0;
    beat_valid = 1'b0;
    win_take = '0;
    trail_check = 1'b0;

    $display("dec: %0d jobs: %0d trailing passes, %0d trailing failures (%0d at a zero stop bit), %0d aborts",
             n_jobs, n_pass, n_fail, n_stop, n_abort);
    $display("dec: %0d rate jobs (%0d of %0d cycles short), %0d resets", n_rate, rate_low,
             rate_cycles, n_resets);
    $display("dec: %0d beats, %0d 0x000003 patterns, %0d takes after the check started", n_beats,
             n_ep, n_late);
    if (rate_low != 0) begin
      fail("window fell below the largest take with data waiting");
    end
    if (n_pass < Jobs / 3 || n_fail < 10 || n_stop < 5 || n_abort < 20 || n_resets < 1 ||
        n_late < 10) begin
      fail("stimulus missed a case");
    end
    done = 1'b1;
  end

endmodule
