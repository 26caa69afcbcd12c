module tb_arith_enc
  import slp_pkg::*;
  import tb_arith_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  `include "slp_assert.svh"

  // dut ports
  logic job_start;
  logic abort;
  logic tbl_load;
  slp_rd_beat_t tbl_beat;
  logic tbl_valid;
  logic tbl_ready;
  logic tables_valid;
  logic tbl_busy;
  slp_enc_bin_t req;
  logic req_valid;
  logic req_ready;
  slp_ctx_rd_t [3:0] ctx_rd;
  logic [3:0][StateW-1:0] ctx_state;
  slp_ctx_wr_t [1:0] ctx_wr;
  slp_pack_t pack;
  logic pack_valid;
  logic pack_ready;
  logic stall_run;
  logic stall_window;
  slp_err_ev_t err;
  logic [31:0] regular_bins;
  logic [31:0] bypass_bins;
  logic [15:0] term_bins;
  logic idle;

  // the bench's own reset lets a test reset the engine in mid-traffic
  logic local_rst;
  logic rst_n;

  assign rst_n = rst_ni && !local_rst;

  slp_arith_enc u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_start_i   (job_start),
      .abort_i       (abort),
      .tbl_load_i    (tbl_load),
      .tbl_beat_i    (tbl_beat),
      .tbl_valid_i   (tbl_valid),
      .tbl_ready_o   (tbl_ready),
      .tables_valid_o(tables_valid),
      .tbl_busy_o    (tbl_busy),
      .req_i         (req),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .ctx_rd_o      (ctx_rd),
      .ctx_state_i   (ctx_state),
      .ctx_wr_o      (ctx_wr),
      .pack_o        (pack),
      .pack_valid_o  (pack_valid),
      .pack_ready_i  (pack_ready),
      .stall_run_o   (stall_run),
      .stall_window_o(stall_window),
      .err_o         (err),
      .regular_bins_o(regular_bins),
      .bypass_bins_o (bypass_bins),
      .term_bins_o   (term_bins),
      .idle_o        (idle)
  );

  int errors;
  assign errors_o = errors;

  function automatic void fail(string msg);
    errors++;
    $display("tb_arith_enc: error at %0t: %s", $time, msg);
  endfunction

  function automatic string padded(string text);
    string out = text;
    while (out.len() < 24) out = {out, " "};
    return out;
  endfunction

  // context store
  logic [StateW-1:0] store[NumCtx];

  for (genvar k = 0; k < 4; k++) begin : g_read
    assign ctx_state[k] = store[ctx_rd[k].addr];
  end

  always @(posedge clk_i) begin
    if (ctx_wr[0].valid) store[ctx_wr[0].addr] <= ctx_wr[0].state;
    if (ctx_wr[1].valid) store[ctx_wr[1].addr] <= ctx_wr[1].state;
  end

  // request list and what the model expects of it
  slp_enc_bin_t reqs[$];
  logic [StateW-1:0] init_ctx[NumCtx];
  logic [StateW-1:0] final_ctx[NumCtx];
  bit exp_bits[$];
  int unsigned exp_waddr[$];
  logic [StateW-1:0] exp_wstate[$];
  longint unsigned exp_regular;
  longint unsigned exp_bypass;
  longint unsigned exp_term;
  int unsigned max_run;

  enc_model enc;
  logic [StateW-1:0] ctx[NumCtx];
  int unsigned pool[$];

  function automatic int unsigned pick_ctx();
    if ($urandom_range(99) < 90) return pool[$urandom_range(pool.size()-1)];
    return $urandom_range(NumCtx - 1);
  endfunction

  function automatic slp_enc_bin_t random_req();
    logic [127:0] noise;
    noise = {$urandom, $urandom, $urandom, $urandom};
    return slp_enc_bin_t'(noise[$bits(slp_enc_bin_t)-1:0]);
  endfunction

  function automatic bit pick_bin(int unsigned c);
    return ctx[c][6] ^ ($urandom_range(1023) < lps_chance(ctx[c][5:0]));
  endfunction

  // a bypass bin that keeps an outstanding bit open when it can
  function automatic bit pending_bin();
    int unsigned shifted = 2 * enc.low;
    for (int b = 0; b < 2; b++) begin
      int unsigned x = shifted + b * enc.range;
      if (x >= 512 && x < 1024 && (x - 512 != 0)) return b[0];
    end
    return 1'($urandom);
  endfunction

  // code one request with the model and record its context writes
  function automatic void push(slp_enc_bin_t r);
    reqs.push_back(r);
    case (r.kind)
      BinRegular: begin
        int unsigned c0 = r.ctx[0];
        int unsigned c1 = r.ctx[1];
        enc.decision(ctx[c0], r.value[0]);
        if (r.count == 2) enc.decision(ctx[c1], r.value[1]);
        exp_regular += r.count;
        if (r.count == 2 && c1 == c0) begin
          exp_waddr.push_back(c0);
          exp_wstate.push_back(ctx[c0]);
        end else begin
          exp_waddr.push_back(c0);
          exp_wstate.push_back(ctx[c0]);
          if (r.count == 2) begin
            exp_waddr.push_back(c1);
            exp_wstate.push_back(ctx[c1]);
          end
        end
      end
      BinBypass: begin
        for (int j = 0; j < r.count; j++) enc.bypass(r.value[j]);
        exp_bypass += r.count;
      end
      BinTerminate: begin
        enc.terminate(r.value[0]);
        exp_term++;
      end
      default: begin
        if (r.raw_align) enc.align_zero();
        enc.raw(r.value, r.count);
        if (r.raw_reinit) enc.init();
      end
    endcase
    if (enc.outstanding > max_run) max_run = enc.outstanding;
  endfunction

  function automatic slp_enc_bin_t regular_req(bit same);
    slp_enc_bin_t r;
    r = random_req();
    r.kind = BinRegular;
    r.count = 5'($urandom_range(2, 1));
    r.ctx[0] = CtxW'(pick_ctx());
    r.ctx[1] = (same || $urandom_range(99) < 30) ? r.ctx[0] : CtxW'(pick_ctx());
    if (same) r.count = 5'd2;
    r.value[0] = pick_bin(r.ctx[0]);
    // the second bin's odds follow the state the first bin leaves
    r.value[1] = pick_bin(r.ctx[1]);
    return r;
  endfunction

  // mix: 0 regular only, 1 every kind, 2 same-context pairs, 3 long outstanding runs
  function automatic void gen_case(int unsigned n, int unsigned pool_size, int unsigned mix);
    slp_enc_bin_t r;
    reqs.delete();
    pool.delete();
    exp_waddr.delete();
    exp_wstate.delete();
    exp_regular = 0;
    exp_bypass = 0;
    exp_term = 0;
    max_run = 0;
    for (int i = 0; i < pool_size; i++) pool.push_back($urandom_range(NumCtx - 1));
    for (int c = 0; c < NumCtx; c++) begin
      init_ctx[c] = {1'($urandom), 6'($urandom_range(62))};
      ctx[c] = init_ctx[c];
    end
    enc = new();
    enc.init();
    for (int i = 0; i < n; i++) begin
      int unsigned dice = $urandom_range(99);
      if (mix == 3) begin
        r = random_req();
        r.kind = BinBypass;
        r.count = 5'($urandom_range(4, 1));
        for (int j = 0; j < r.count; j++) begin
          r.value[j] = pending_bin();
          enc.bypass(r.value[j]);
        end
        reqs.push_back(r);
        exp_bypass += r.count;
        if (enc.outstanding > max_run) max_run = enc.outstanding;
      end else if (mix == 0 || mix == 2 || dice < 60) begin
        push(regular_req(mix == 2));
      end else if (dice < 88) begin
        r = random_req();
        r.kind = BinBypass;
        r.count = 5'($urandom_range(4, 1));
        push(r);
      end else if (dice < 96) begin
        r = random_req();
        r.kind = BinTerminate;
        r.term = TermEndOfSlice;
        r.value[0] = 1'b0;
        push(r);
      end else begin
        int unsigned raws = $urandom_range(3, 1);
        r = random_req();
        r.kind = BinTerminate;
        r.term = TermPcm;
        r.value[0] = 1'b1;
        push(r);
        for (int j = 0; j < raws; j++) begin
          r = random_req();
          r.kind = BinRaw;
          r.count = 5'($urandom_range(16));
          r.value = r.value & 16'((1 << r.count) - 1);
          r.raw_align = (j == 0) || ($urandom_range(99) < 30);
          r.raw_reinit = (j == raws - 1);
          push(r);
        end
      end
    end
    r = random_req();
    r.kind = BinTerminate;
    r.term = ($urandom_range(1) != 0) ? TermEndOfSlice : TermMustEnd;
    r.value[0] = 1'b1;
    push(r);
    enc.align_zero();
    exp_bits = enc.bits;
    for (int c = 0; c < NumCtx; c++) final_ctx[c] = ctx[c];
  endfunction

  // packed output and context writes
  bit stop_drive;
  bit after_abort;
  bit got_bits[$];
  int unsigned words;
  int unsigned lasts;
  int unsigned ready_pct;

  always @(posedge clk_i) begin
    if (rst_n && pack_valid && pack_ready) begin
      if (lasts != 0) fail("word after the last word");
      if (after_abort) fail("word after an abort");
      if (pack.count > PackCountW'(PackW)) fail("word count above 64");
      for (int i = 0; i < pack.count; i++) got_bits.push_back(pack.data[PackW-1-i]);
      if (pack.align) while (got_bits.size() % 8 != 0) got_bits.push_back(1'b0);
      if (pack.last) lasts++;
      words++;
    end
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (ctx_wr[p].valid) begin
          if (after_abort) fail("context write after an abort");
          if (exp_waddr.size() == 0) begin
            fail("context write beyond the requests");
          end else begin
            int unsigned a;
            logic [StateW-1:0] s;
            a = exp_waddr.pop_front();
            s = exp_wstate.pop_front();
            if (ctx_wr[p].addr != CtxW'(a) || ctx_wr[p].state !== s) begin
              fail($sformatf(
                   "write port %0d: context %0d state %h, expected %0d %h",
                   p,
                   ctx_wr[p].addr,
                   ctx_wr[p].state,
                   a,
                   s
                   ));
            end
          end
        end
      end
    end
  end

  always @(negedge clk_i) begin
    pack_ready <= ($urandom_range(99) < ready_pct);
  end

  // throughput watch
  bit watch;
  int unsigned refused;
  int unsigned run_stalls;
  int unsigned hazard_stalls;

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (watch && req_valid && !req_ready) refused++;
      // every refusal while watched must come from the packer side
      if (watch && req_valid && !req_ready && !stall_window) hazard_stalls++;
      if (stall_run) run_stalls++;
    end
  end

  always @(posedge clk_i) begin
    after_abort <= abort && !job_start;
  end

  task automatic drive(int unsigned gap_pct);
    for (int i = 0; i < reqs.size() && !stop_drive; i++) begin
      while ($urandom_range(99) < gap_pct) @(negedge clk_i);
      req = reqs[i];
      req_valid = 1'b1;
      #1;
      while (!(req_ready || stop_drive)) begin
        @(negedge clk_i);
        #1;
      end
      @(negedge clk_i);
      req_valid = 1'b0;
      req = random_req();
    end
  endtask

  task automatic run_case(string name, int unsigned gap_pct, bit dense, bit expect_runs);
    int unsigned cycles;
    for (int c = 0; c < NumCtx; c++) store[c] = init_ctx[c];
    got_bits.delete();
    words = 0;
    lasts = 0;
    refused = 0;
    run_stalls = 0;
    hazard_stalls = 0;
    @(negedge clk_i);
    while (!idle) @(negedge clk_i);
    job_start = 1'b1;
    @(negedge clk_i);
    job_start = 1'b0;
    abort = 1'b0;
    watch = dense;
    cycles = 0;
    fork
      drive(gap_pct);
      begin
        while (lasts == 0 && cycles < 400000) begin
          @(negedge clk_i);
          cycles++;
        end
      end
    join
    watch = 0;
    repeat (4) @(negedge clk_i);
    if (!idle) fail($sformatf("%s: not idle after the last word", name));
    if (lasts != 1) fail($sformatf("%s: %0d last words", name, lasts));
    if (got_bits.size() != exp_bits.size()) begin
      fail($sformatf("%s: %0d bits, expected %0d", name, got_bits.size(), exp_bits.size()));
    end
    for (int i = 0; i < got_bits.size() && i < exp_bits.size(); i++) begin
      if (got_bits[i] != exp_bits[i]) begin
        fail($sformatf("%s: bit %0d is %0d, expected %0d", name, i, got_bits[i], exp_bits[i]));
        break;
      end
    end
    if (exp_waddr.size() != 0)
      fail($sformatf("%s: %0d context writes missing", name, exp_waddr.size()));
    for (int c = 0; c < NumCtx; c++) begin
      if (store[c] !== final_ctx[c]) begin
        fail($sformatf("%s: context %0d holds %h, expected %h", name, c, store[c], final_ctx[c]));
        break;
      end
    end
    if (regular_bins != 32'(exp_regular) || bypass_bins != 32'(exp_bypass) ||
        term_bins != 16'(exp_term)) begin
      fail($sformatf(
           "%s: counters %0d %0d %0d, expected %0d %0d %0d",
           name,
           regular_bins,
           bypass_bins,
           term_bins,
           exp_regular,
           exp_bypass,
           exp_term
           ));
    end
    if (dense && refused != 0) fail($sformatf("%s: %0d cycles without acceptance", name, refused));
    if (hazard_stalls != 0)
      fail($sformatf("%s: %0d refusals without a packer stall", name, hazard_stalls));
    if (expect_runs && run_stalls == 0) fail($sformatf("%s: no run longer than a word", name));
    $display("tb_arith_enc: %s requests %5d bits %6d cycles %6d longest run %4d run stalls %4d",
             padded(name), reqs.size(), got_bits.size(), cycles, max_run, run_stalls);
  endtask

  // a job cut short by an abort or by a reset of the engine
  task automatic interrupt_case(string name, bit by_reset);
    int unsigned wait_cycles;
    for (int c = 0; c < NumCtx; c++) store[c] = init_ctx[c];
    got_bits.delete();
    lasts = 0;
    stop_drive = 0;
    @(negedge clk_i);
    while (!idle) @(negedge clk_i);
    job_start = 1'b1;
    @(negedge clk_i);
    job_start = 1'b0;
    abort = 1'b0;
    wait_cycles = $urandom_range(200, 20);
    fork
      drive(10);
      begin
        repeat (wait_cycles) @(negedge clk_i);
        if (by_reset) begin
          local_rst = 1'b1;
          #1;
          if (req_ready || tbl_ready || pack_valid) fail($sformatf("%s: active in reset", name));
          repeat (3) @(negedge clk_i);
          if (req_ready || tbl_ready || pack_valid) fail($sformatf("%s: active in reset", name));
        end else begin
          abort = 1'b1;
          repeat (4) @(negedge clk_i);
          if (!idle) fail($sformatf("%s: not idle after the abort", name));
        end
        stop_drive = 1'b1;
      end
    join
    req_valid = 1'b0;
    exp_waddr.delete();
    exp_wstate.delete();
    if (by_reset) begin
      // table load in the first cycle out of reset
      local_rst = 1'b0;
      tbl_load  = 1'b1;
      @(negedge clk_i);
      tbl_load = 1'b0;
      if (!tbl_busy) fail($sformatf("%s: table load in the first cycle not taken", name));
      load_tables(1'b1);
      if (!tables_valid) fail($sformatf("%s: tables not valid after reload", name));
    end
    stop_drive = 0;
    $display("tb_arith_enc: %s bits %6d before the %s", padded(name), got_bits.size(),
             by_reset ? "reset" : "abort");
  endtask

  task automatic load_tables(bit started = 1'b0);
    if (!started) begin
      @(negedge clk_i);
      tbl_load = 1'b1;
      @(negedge clk_i);
      tbl_load = 1'b0;
    end
    for (int b = 0; b < TableUsedBeats; b++) begin
      tbl_beat = '{
          data: image_beat(b),
          lo: '0,
          count: 5'(BeatBytes),
          last: (b == TableUsedBeats - 1),
          err: 1'b0
      };
      tbl_valid = 1'b1;
      #1;
      while (!tbl_ready) begin
        @(negedge clk_i);
        #1;
      end
      @(negedge clk_i);
      tbl_valid = 1'b0;
    end
    while (tbl_busy) @(negedge clk_i);
  endtask

  initial begin
    done_o = 1'b0;
    errors = 0;
    job_start = 1'b0;
    abort = 1'b0;
    tbl_load = 1'b0;
    tbl_valid = 1'b0;
    tbl_beat = '0;
    req_valid = 1'b0;
    req = '0;
    local_rst = 1'b0;
    stop_drive = 1'b0;
    ready_pct = 100;
    @(posedge rst_ni);
    repeat (3) @(negedge clk_i);

    load_tables();
    if (!tables_valid) fail("tables not valid after a clean load");

    // one request per cycle with a free packer
    ready_pct = 100;
    gen_case(400, 1, 2);
    run_case("same-context pairs", 0, 1'b1, 1'b0);
    gen_case(400, 2, 0);
    run_case("two-context forwarding", 0, 1'b1, 1'b0);

    // every request kind with gaps and packer backpressure
    for (int t = 0; t < 10; t++) begin
      ready_pct = (t % 3 == 0) ? 100 : 40 + 10 * t;
      gen_case(600, 2 + t % 4, 1);
      run_case($sformatf("random %0d", t), (t % 3) * 20, 1'b0, 1'b0);
    end

    // abort and engine reset in mid-traffic, then a clean job
    ready_pct = 80;
    gen_case(300, 3, 1);
    interrupt_case("abort", 1'b0);
    gen_case(300, 3, 1);
    interrupt_case("reset", 1'b1);
    gen_case(300, 3, 1);
    run_case("after interruptions", 10, 1'b0, 1'b0);

    // runs of outstanding bits longer than a pack word
    for (int t = 0; t < 3; t++) begin
      ready_pct = 70 + 15 * t;
      gen_case(300, 1, 3);
      run_case($sformatf("long runs %0d", t), 0, 1'b0, 1'b1);
    end

    done_o = 1'b1;
  end

  `SLP_ASSERT(no_encoder_error, !err.valid)

endmodule
