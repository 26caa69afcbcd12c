module tb_ctx;

  import slp_pkg::*;

  localparam int unsigned Seed = 32'h5C7_0001;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Beats = NumCtx / StatesPerBeat;

  logic clk;
  logic rst_n;

  logic swap;
  slp_ctx_rd_t [3:0] rd;
  logic [3:0][StateW-1:0] rd_state;
  slp_ctx_wr_t [1:0] wr;
  logic init_start;
  slp_rd_beat_t init_beat;
  logic init_valid;
  logic init_ready;
  slp_idle_e idle_state;
  logic snap_valid;
  logic snap_ready;
  logic snap_busy;
  logic snap_room;
  slp_snap_beat_t snap_beat;
  logic snap_beat_valid;

  slp_ctx dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .swap_i           (swap),
      .rd_i             (rd),
      .rd_state_o       (rd_state),
      .wr_i             (wr),
      .init_start_i     (init_start),
      .init_beat_i      (init_beat),
      .init_valid_i     (init_valid),
      .init_ready_o     (init_ready),
      .idle_state_o     (idle_state),
      .snap_valid_i     (snap_valid),
      .snap_ready_o     (snap_ready),
      .snap_busy_o      (snap_busy),
      .snap_room_i      (snap_room),
      .snap_beat_o      (snap_beat),
      .snap_beat_valid_o(snap_beat_valid),
      .snap_beat_ready_i(1'b1)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // behavioral two-bank model
  logic [StateW-1:0] m_active[NumCtx];
  bit m_active_known[NumCtx];
  logic [StateW-1:0] m_idle[NumCtx];
  bit m_idle_known[NumCtx];
  slp_idle_e m_state;
  int m_beat;
  bit m_load_err;
  int m_finish_wait;
  bit m_ready_block;
  bit beat_held;

  // copy-out model: the set taken at the handshake and the next beat due
  logic [StateW-1:0] m_copy[NumCtx];
  bit m_copy_known[NumCtx];
  bit m_copying;
  int m_copy_beat;
  bit snap_held;

  // current load image, one byte per state with bit 7 random
  logic [7:0] image[NumCtx];
  bit image_err[Beats];

  int errors;
  int checks;
  int swaps_table;
  int copies;
  int copies_loading;
  int copies_refused;
  int copies_withdrawn;
  int copy_resets;
  int loads;
  int err_loads;
  int resets;

  // addresses are drawn from a small set half of the time to make writes and reads collide
  function automatic logic [CtxW-1:0] pick_addr();
    if ($urandom_range(1) == 0) begin
      return CtxW'($urandom_range(7) * 73);
    end
    return CtxW'($urandom_range(NumCtx - 1));
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR at %0t: %s", $time, msg);
    end
  endtask

  task automatic model_reset();
    for (int i = 0; i < NumCtx; i++) begin
      m_active_known[i] = 1'b0;
      m_idle_known[i]   = 1'b0;
    end
    m_state = IdleEmpty;
    m_beat = 0;
    m_load_err = 1'b0;
    m_finish_wait = 0;
    m_ready_block = 1'b0;
    beat_held = 1'b0;
    m_copying = 1'b0;
    m_copy_beat = 0;
    snap_held = 1'b0;
  endtask

  task automatic new_image();
    for (int i = 0; i < NumCtx; i++) begin
      image[i] = 8'($urandom);
    end
    for (int b = 0; b < Beats; b++) begin
      image_err[b] = ($urandom_range(299) == 0);
    end
  endtask

  task automatic drive_idle();
    swap = 1'b0;
    rd = '0;
    wr = '0;
    init_start = 1'b0;
    init_valid = 1'b0;
    init_beat = '0;
    snap_valid = 1'b0;
    snap_room = 1'b0;
  endtask

  function automatic slp_rd_beat_t make_beat(int b);
    slp_rd_beat_t beat;
    beat = '0;
    for (int i = 0; i < StatesPerBeat; i++) begin
      beat.data[8*i+:8] = image[StatesPerBeat*b+i];
    end
    beat.lo = '0;
    beat.count = 5'(StatesPerBeat);
    beat.last = (b == Beats - 1);
    beat.err = image_err[b];
    return beat;
  endfunction

  // one cycle: drive, check the combinational outputs, then advance the model to the edge
  task automatic step(input int unsigned mode);
    bit do_swap;
    bit do_start;
    bit snap_taken;
    bit beat_taken;
    logic [StateW-1:0] next_active[NumCtx];
    bit next_known[NumCtx];

    @(negedge clk);
    drive_idle();

    // requests
    for (int k = 0; k < 4; k++) begin
      rd[k].valid = 1'($urandom);
      rd[k].addr  = pick_addr();
    end
    // the port writes nothing and the job does not end while a copy runs
    for (int w = 0; w < 2; w++) begin
      wr[w].valid = !m_copying && ($urandom_range(3) != 0);
      wr[w].addr  = pick_addr();
      wr[w].state = StateW'($urandom);
    end
    do_swap = !m_copying && (m_state != IdleLoading) && ($urandom_range(mode == 1 ? 40 : 150) == 0);
    do_start = (m_state != IdleLoading) && ($urandom_range(mode == 2 ? 400 : 60) == 0);
    swap = do_swap;
    init_start = do_start;

    // snapshot requests are held until taken, except that an abort may withdraw one
    if (snap_held && $urandom_range(40) == 0) begin
      snap_held = 1'b0;
      copies_withdrawn++;
    end else if (!snap_held && !do_swap && $urandom_range(mode == 2 ? 6 : 40) == 0) begin
      snap_held = 1'b1;
    end
    snap_valid = snap_held;
    snap_room  = ($urandom_range(mode == 1 ? 1 : 4) != 0);
    if (do_start) begin
      new_image();
    end
    if (m_state == IdleLoading && m_beat < Beats && !do_start && (beat_held || $urandom_range(
            4
        ) != 0)) begin
      init_valid = 1'b1;
      init_beat  = make_beat(m_beat);
    end

    #1;
    checks++;
    if (idle_state !== m_state) begin
      fail($sformatf("idle_state %s, model %s", idle_state.name(), m_state.name()));
    end
    for (int k = 0; k < 4; k++) begin
      if (m_active_known[rd[k].addr] && rd_state[k] !== m_active[rd[k].addr]) begin
        fail($sformatf(
             "read %0d addr %0d got %h, model %h", k, rd[k].addr, rd_state[k], m_active[rd[k].addr]
             ));
      end
    end
    if (init_ready && m_state != IdleLoading) begin
      fail("init_ready outside a load");
    end
    if (init_ready && m_ready_block) begin
      fail("init_ready in the cycle after a beat: more than eight states per cycle");
    end
    beat_taken = init_valid && init_ready;
    beat_held  = init_valid && !init_ready;

    // copy-out
    if (snap_ready !== (snap_room && !m_copying)) begin
      fail($sformatf(
           "snap_ready %b with room %b and a copy %s",
           snap_ready,
           snap_room,
           m_copying ? "running" : "idle"
           ));
    end
    if (snap_busy !== m_copying || snap_beat_valid !== m_copying) begin
      fail($sformatf(
           "snap_busy %b, beat valid %b, copy %s",
           snap_busy,
           snap_beat_valid,
           m_copying ? "running" : "idle"
           ));
    end
    if (m_copying && snap_beat_valid) begin
      if (snap_beat.last !== (m_copy_beat == SnapBeats - 1)) begin
        fail($sformatf("last %b on copy beat %0d", snap_beat.last, m_copy_beat));
      end
      for (int i = 0; i < StatesPerBeat; i++) begin
        int c;
        c = StatesPerBeat * m_copy_beat + i;
        if (m_copy_known[c] && snap_beat.data[8*i+:8] !== {1'b0, m_copy[c]}) begin
          fail($sformatf(
               "copy of context %0d gave %h, model %h", c, snap_beat.data[8*i+:8], {1'b0, m_copy[c]}
               ));
        end
      end
    end
    if (m_copying) begin
      m_copy_beat++;
      m_copying = (m_copy_beat < SnapBeats);
    end
    snap_taken = snap_valid && snap_ready;
    if (snap_valid && !snap_ready) begin
      copies_refused++;
    end
    if (snap_taken) begin
      snap_held = 1'b0;
    end

    // active bank after this edge
    for (int i = 0; i < NumCtx; i++) begin
      next_active[i] = m_active[i];
      next_known[i]  = m_active_known[i];
    end
    for (int w = 0; w < 2; w++) begin
      if (wr[w].valid) begin
        next_active[wr[w].addr] = wr[w].state;
        next_known[wr[w].addr]  = 1'b1;
      end
    end

    // idle bank after this edge
    m_ready_block = beat_taken;
    if (do_swap) begin
      swaps_table += (m_state == IdleTable);
      for (int i = 0; i < NumCtx; i++) begin
        next_active[i]  = m_idle[i];
        next_known[i]   = m_idle_known[i] && (m_state == IdleTable);
        m_idle_known[i] = 1'b0;
      end
    end
    if (do_swap || do_start) begin
      m_state = do_start ? IdleLoading : IdleEmpty;
      m_beat = 0;
      m_load_err = 1'b0;
      m_finish_wait = 0;
      loads += do_start;
    end else if (m_state == IdleLoading) begin
      if (beat_taken) begin
        for (int i = 0; i < StatesPerBeat; i++) begin
          m_idle[StatesPerBeat*m_beat+i] = image[StatesPerBeat*m_beat+i][StateW-1:0];
          m_idle_known[StatesPerBeat*m_beat+i] = 1'b1;
        end
        m_load_err |= image_err[m_beat];
        m_beat++;
        m_finish_wait = int'(m_beat == Beats);
      end else if (m_finish_wait > 0) begin
        m_state = m_load_err ? IdleEmpty : IdleTable;
        err_loads += m_load_err;
        m_finish_wait = 0;
      end
    end

    // the set copied is the active bank after this edge, with this cycle's writes
    if (snap_taken) begin
      copies++;
      copies_loading += (m_state == IdleLoading);
      m_copying   = 1'b1;
      m_copy_beat = 0;
      for (int i = 0; i < NumCtx; i++) begin
        m_copy[i] = next_active[i];
        m_copy_known[i] = next_known[i];
      end
    end
    for (int i = 0; i < NumCtx; i++) begin
      m_active[i] = next_active[i];
      m_active_known[i] = next_known[i];
    end
  endtask

  // every address of the active bank, four per cycle, with no writes
  task automatic sweep();
    for (int base = 0; base < NumCtx; base += 4) begin
      @(negedge clk);
      drive_idle();
      for (int k = 0; k < 4; k++) begin
        rd[k].valid = 1'b1;
        rd[k].addr  = CtxW'(base + k);
      end
      #1;
      for (int k = 0; k < 4; k++) begin
        if (m_active_known[base+k] && rd_state[k] !== m_active[base+k]) begin
          fail($sformatf("sweep addr %0d got %h, model %h", base + k, rd_state[k], m_active[base+k]
               ));
        end
      end
      m_ready_block = 1'b0;
    end
  endtask

  // engine reset in mid-traffic, then a load started in the first cycle after it
  task automatic reset_pulse();
    @(negedge clk);
    drive_idle();
    rst_n = 1'b0;
    copy_resets += m_copying;
    model_reset();
    resets++;
    repeat ($urandom_range(
        3, 1
    )) begin
      @(negedge clk);
      #1;
      if (init_ready !== 1'b0 || idle_state !== IdleEmpty || snap_ready !== 1'b0 ||
          snap_busy !== 1'b0 || snap_beat_valid !== 1'b0) begin
        fail("outputs not idle in reset");
      end
    end
    rst_n = 1'b1;
    load_timing(1'b1);
  endtask

  // the length of a load with valid held high
  task automatic load_timing(input bit at_release);
    int cycles;
    if (!at_release) begin
      @(negedge clk);
    end
    drive_idle();
    new_image();
    for (int b = 0; b < Beats; b++) begin
      image_err[b] = 1'b0;
    end
    init_start = 1'b1;
    model_reset_load();
    cycles = 0;
    while (idle_state != IdleTable && cycles < 200) begin
      @(negedge clk);
      drive_idle();
      init_valid = (m_beat < Beats);
      init_beat  = make_beat(m_beat < Beats ? m_beat : 0);
      #1;
      if (init_valid && init_ready) begin
        for (int i = 0; i < StatesPerBeat; i++) begin
          m_idle[StatesPerBeat*m_beat+i] = image[StatesPerBeat*m_beat+i][StateW-1:0];
          m_idle_known[StatesPerBeat*m_beat+i] = 1'b1;
        end
        m_beat++;
      end
      cycles++;
    end
    if (cycles != 2 * Beats + 1) begin
      fail($sformatf("load of %0d beats took %0d cycles", Beats, cycles));
    end
    m_state = IdleTable;
  endtask

  // one copy with room: cycles from the handshake to the last beat
  int copy_busy;

  task automatic copy_timing();
    int cycles;
    @(negedge clk);
    drive_idle();
    snap_valid = 1'b1;
    snap_room  = 1'b1;
    #1;
    if (!snap_ready) begin
      fail("copy refused with room and no copy running");
    end
    cycles = 0;
    @(negedge clk);
    drive_idle();
    snap_room = 1'b1;
    #1;
    while (snap_busy && cycles < 100) begin
      if (snap_ready) begin
        fail("copy taken while another one runs");
      end
      cycles++;
      @(negedge clk);
      drive_idle();
      snap_room = 1'b1;
      #1;
    end
    copy_busy = cycles;
    if (cycles != SnapBeats) begin
      fail($sformatf("copy busy for %0d cycles", cycles));
    end
    if (!snap_ready) begin
      fail("no copy taken in the cycle after the last beat");
    end
  endtask

  task automatic model_reset_load();
    m_state = IdleLoading;
    m_beat = 0;
    m_load_err = 1'b0;
    m_finish_wait = 0;
  endtask

  initial begin
    void'($urandom(Seed));
    errors = 0;
    checks = 0;
    drive_idle();
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    load_timing(1'b0);
    for (int i = 0; i < Cycles; i++) begin
      step((i / 2000) % 3);
      if (i % 3000 == 1500 && m_state != IdleLoading && !m_copying) begin
        sweep();
      end
      if (i % 9000 == 8000) begin
        reset_pulse();
      end
    end
    while (m_state == IdleLoading || m_copying) begin
      step(2);
    end
    sweep();
    copy_timing();

    $display("ctx: %0d checks, %0d loads (%0d with error beats), %0d table swaps, %0d resets",
             checks, loads, err_loads, swaps_table, resets);
    $display("ctx: %0d copies (%0d during a load, %0d cut by a reset), %0d refused cycles,",
             copies, copies_loading, copy_resets, copies_refused);
    $display("ctx: %0d requests withdrawn, copy busy for %0d cycles", copies_withdrawn, copy_busy);
    if (swaps_table < 20 || err_loads < 1 || copies < 100 || copies_loading < 10 ||
        copies_refused < 100 || copies_withdrawn < 5 || copy_resets < 1) begin
      fail("stimulus missed a case");
    end
    if (errors == 0) begin
      $display("PASS tb_ctx");
    end else begin
      $display("FAIL tb_ctx: %0d errors", errors);
      $error("tb_ctx failed");
    end
    $finish;
  end

endmodule
