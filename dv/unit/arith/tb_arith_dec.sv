module tb_arith_dec
  import slp_pkg::*;
  import tb_arith_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  `include "slp_assert.svh"

  // semantic state of one run over a request list
  class sem_state;
    logic [StateW-1:0] ctx[NumCtx];
    bit last;
    bit any;
    bit ones;
  endclass

  // dut ports
  logic job_start;
  logic abort;
  logic tbl_load;
  slp_rd_beat_t tbl_beat;
  logic tbl_valid;
  logic tbl_ready;
  logic tables_valid;
  logic tbl_busy;
  slp_bin_req_t req;
  logic req_valid;
  logic req_ready;
  slp_bin_res_t res;
  logic res_valid;
  slp_ctx_rd_t [3:0] ctx_rd;
  logic [3:0][StateW-1:0] ctx_state;
  slp_ctx_wr_t [1:0] ctx_wr;
  logic [WindowW-1:0] win_bits;
  logic [WindowCountW-1:0] win_count;
  logic win_final;
  logic [TakeW-1:0] win_take;
  logic [2:0] win_bitpos;
  logic stall_window;
  logic stall_init;
  logic init_wait;
  logic init_fail;
  slp_err_ev_t err;
  logic [31:0] regular_bins;
  logic [31:0] bypass_bins;
  logic [15:0] term_bins;
  logic idle;

  // the bench's own reset lets a test reset the engine in mid-traffic
  logic local_rst;
  logic rst_n;

  assign rst_n = rst_ni && !local_rst;

  slp_arith_dec u_dut (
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
      .res_o         (res),
      .res_valid_o   (res_valid),
      .ctx_rd_o      (ctx_rd),
      .ctx_state_i   (ctx_state),
      .ctx_wr_o      (ctx_wr),
      .win_bits_i    (win_bits),
      .win_count_i   (win_count),
      .win_final_i   (win_final),
      .win_take_o    (win_take),
      .win_bitpos_i  (win_bitpos),
      .stall_window_o(stall_window),
      .stall_init_o  (stall_init),
      .init_wait_o   (init_wait),
      .init_fail_o   (init_fail),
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
    $display("tb_arith_dec: error at %0t: %s", $time, msg);
  endfunction

  function automatic string padded(string text);
    string out = text;
    while (out.len() < 24) out = {out, " "};
    return out;
  endfunction

  // context store: combinational reads, writes at the edge, port 1 wins
  logic [StateW-1:0] store[NumCtx];

  for (genvar k = 0; k < 4; k++) begin : g_read
    assign ctx_state[k] = store[ctx_rd[k].addr];
  end

  always @(posedge clk_i) begin
    if (ctx_wr[0].valid) store[ctx_wr[0].addr] <= ctx_wr[0].state;
    if (ctx_wr[1].valid) store[ctx_wr[1].addr] <= ctx_wr[1].state;
  end

  // bit window: bits arrive at a random rate, consumed bits leave at the edge
  bit stream[$];
  int unsigned stream_total;
  int unsigned win_pos;
  int unsigned win_arrived;
  int unsigned refill_min;
  int unsigned refill_max;
  int unsigned starve_pct;
  longint unsigned consumed;

  function automatic void window_drive();
    int unsigned count;
    logic [WindowW-1:0] bits;
    count = win_arrived - win_pos;
    if (count > WindowW) count = WindowW;
    for (int i = 0; i < WindowW; i++) begin
      bits[WindowW-1-i] = (i < count) ? stream[win_pos+i] : 1'($urandom);
    end
    win_bits   <= bits;
    win_count  <= WindowCountW'(count);
    win_final  <= (win_arrived == stream_total) && (stream_total - win_pos <= WindowW);
    win_bitpos <= 3'(win_pos);
  endfunction

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      win_pos = 0;
      win_arrived = 0;
      win_bits   <= '0;
      win_count  <= '0;
      win_final  <= 1'b0;
      win_bitpos <= '0;
    end else begin
      int unsigned add;
      if (WindowCountW'(win_take) > win_count) fail("take beyond the window");
      win_pos += win_take;
      consumed += win_take;
      if (job_start) begin
        win_pos = 0;
        win_arrived = 0;
        consumed = 0;
      end
      add = ($urandom_range(99) < starve_pct) ? 0 : $urandom_range(refill_max, refill_min);
      if (win_arrived + add > win_pos + WindowW) add = win_pos + WindowW - win_arrived;
      if (win_arrived + add > stream_total) add = stream_total - win_arrived;
      win_arrived += add;
      window_drive();
    end
  end

  // request list with the intent of terminate and raw requests
  slp_bin_req_t reqs[$];
  int unsigned intents[$];
  logic [StateW-1:0] init_ctx[NumCtx];
  int unsigned end_pos;

  // expected results, writes and error
  slp_bin_res_t exp_res[$];
  int unsigned exp_wcount[$];
  int unsigned exp_waddr[$];
  logic [StateW-1:0] exp_wstate[$];
  slp_err_e exp_err;
  logic [StateW-1:0] shadow[NumCtx];
  longint unsigned exp_regular;
  longint unsigned exp_bypass;
  longint unsigned exp_term;

  enc_model enc;
  dec_model dec;

  function automatic bit code_bin(sem_state st, int unsigned c, bit encode);
    bit b;
    if (encode) begin
      b = st.ctx[c][6] ^ ($urandom_range(1023) < lps_chance(st.ctx[c][5:0]));
      enc.decision(st.ctx[c], b);
    end else begin
      b = dec.decision(st.ctx[c]);
    end
    return b;
  endfunction

  // one request with the contract's semantics, coded or decoded by the models
  function automatic slp_bin_res_t run_request(sem_state st, slp_bin_req_t r, int unsigned intent,
                                               bit encode, ref int unsigned waddr[$],
                                               ref logic [StateW-1:0] wstate[$]);
    slp_bin_res_t out;
    out = '0;
    waddr.delete();
    wstate.delete();
    if ((r.cond == CondOnes) && !st.ones) begin
      out.dropped = 1'b1;
      st.ones = 0;
      return out;
    end
    case (r.kind)
      BinRegular: begin
        bit s;
        bit a;
        bit b;
        int unsigned ca;
        int unsigned cb;
        slp_next_e mode;
        s = (r.sel == SelLast) ? st.last : (r.sel == SelAny) ? st.any : 1'b0;
        ca = r.ctx_a[s];
        a = code_bin(st, ca, encode);
        out.count = 1;
        out.value[0] = a;
        mode = r.next[s][a];
        cb = ca;
        if (mode == NextIndex || mode == NextSame) begin
          if (mode == NextIndex) cb = r.ctx_b[a];
          b = code_bin(st, cb, encode);
          out.count = 2;
          out.value[1] = b;
        end
        waddr.push_back(ca);
        wstate.push_back(st.ctx[ca]);
        if (cb != ca) begin
          waddr.push_back(cb);
          wstate.push_back(st.ctx[cb]);
        end
        st.last = out.value[out.count-1];
        st.any  = |out.value[1:0];
        st.ones = (out.count == 2) ? (out.value[1:0] == 2'b11) : out.value[0];
      end
      BinBypass: begin
        logic [3:0] coded;
        logic [3:0] pattern;
        int unsigned k;
        coded = '0;
        if (encode) begin
          coded = 4'($urandom);
        end else begin
          int unsigned save_range = dec.range;
          int unsigned save_offset = dec.offset;
          int unsigned save_pos = dec.pos;
          bit save_under = dec.under;
          for (int j = 0; j < r.count; j++) coded[j] = dec.bypass();
          dec.range = save_range;
          dec.offset = save_offset;
          dec.pos = save_pos;
          dec.under = save_under;
        end
        for (int j = 0; j < 4; j++) pattern[j] = (j < r.count) && coded[j];
        k = r.commit[pattern];
        for (int j = 0; j < k; j++) begin
          if (encode) enc.bypass(coded[j]);
          else coded[j] = dec.bypass();
          out.value[j] = coded[j];
        end
        out.count = 3'(k);
        st.last = coded[k-1];
        st.any = |out.value[3:0];
        st.ones = (k == r.count) && (out.value[3:0] == 4'((1 << k) - 1));
      end
      BinTerminate: begin
        bit t;
        if (encode) begin
          t = intent[0];
          enc.terminate(t);
        end else begin
          t = dec.terminate();
        end
        out.count = 1;
        out.value[0] = t;
        st.last = t;
        st.any = t;
        st.ones = t;
      end
      default: begin
        int unsigned v;
        if (encode) begin
          if (r.raw_align) enc.align_zero();
          enc.raw(intent, r.raw_count);
          v = intent;
          if (r.raw_reinit) enc.init();
        end else begin
          if (r.raw_align) dec.align();
          v = dec.read_bits(r.raw_count);
          if (r.raw_reinit) dec.init();
        end
        out.value = 16'(v);
        st.last = 0;
        st.any = 0;
        st.ones = 1;
      end
    endcase
    return out;
  endfunction

  // commit table where the count depends only on the coded up to the commit point
  function automatic logic [15:0][2:0] random_commit(int unsigned count);
    logic [15:0][2:0] table_out;
    bit stop[int];
    for (int p = 0; p < 16; p++) begin
      int unsigned k = count;
      for (int j = 0; j < count; j++) begin
        int key = (j << 8) | (p & ((1 << (j + 1)) - 1));
        if (!stop.exists(key)) stop[key] = ($urandom_range(99) < 30);
        if (stop[key]) begin
          k = j + 1;
          break;
        end
      end
      table_out[p] = 3'(k);
      if ((p >> count) != 0) table_out[p] = 3'($urandom_range(7));
    end
    return table_out;
  endfunction

  // case generation
  int unsigned pool[$];

  function automatic slp_bin_req_t random_req();
    logic [191:0] noise;
    noise = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return slp_bin_req_t'(noise[$bits(slp_bin_req_t)-1:0]);
  endfunction

  function automatic int unsigned pick_ctx();
    if ($urandom_range(99) < 90) return pool[$urandom_range(pool.size()-1)];
    return $urandom_range(NumCtx - 1);
  endfunction

  function automatic slp_bin_req_t random_regular(bit same_chain);
    slp_bin_req_t r;
    r = random_req();
    r.kind = BinRegular;
    r.cond = ($urandom_range(99) < 15) ? CondOnes : CondAlways;
    r.sel = slp_ctx_sel_e'($urandom_range(2));
    for (int i = 0; i < 2; i++) begin
      r.ctx_a[i] = CtxW'(pick_ctx());
      r.ctx_b[i] = ($urandom_range(99) < 15) ? r.ctx_a[$urandom_range(1)] : CtxW'(pick_ctx());
      for (int v = 0; v < 2; v++) r.next[i][v] = slp_next_e'($urandom_range(2));
    end
    if (same_chain) begin
      r.cond = CondAlways;
      r.sel = SelNone;
      r.ctx_a[0] = CtxW'(pool[0]);
      r.next[0][0] = NextSame;
      r.next[0][1] = NextSame;
    end
    // a second bin on the first bin's own context is named NextSame, never NextIndex
    for (int s = 0; s < 2; s++) begin
      for (int v = 0; v < 2; v++) begin
        if (r.next[s][v] == NextIndex && r.ctx_b[v] == r.ctx_a[s]) r.next[s][v] = NextSame;
      end
    end
    return r;
  endfunction

  // bit positions where the coder re-initializes after raw bits
  int unsigned reinit_pos[$];

  function automatic void push(slp_bin_req_t r, int unsigned intent, sem_state st);
    int unsigned wa[$];
    logic [StateW-1:0] ws[$];
    reqs.push_back(r);
    intents.push_back(intent);
    void'(run_request(st, r, intent, 1'b1, wa, ws));
    if (r.kind == BinRaw && r.raw_reinit) reinit_pos.push_back(enc.bits.size());
  endfunction

  function automatic void gen_case(int unsigned n, int unsigned pool_size, int unsigned mix);
    sem_state st;
    slp_bin_req_t r;
    reqs.delete();
    intents.delete();
    pool.delete();
    reinit_pos.delete();
    for (int i = 0; i < pool_size; i++) pool.push_back($urandom_range(NumCtx - 1));
    st = new();
    for (int c = 0; c < NumCtx; c++) begin
      init_ctx[c] = {1'($urandom), 6'($urandom_range(62))};
      st.ctx[c]   = init_ctx[c];
    end
    enc = new();
    enc.init();
    for (int i = 0; i < n; i++) begin
      int unsigned dice = $urandom_range(99);
      if (mix != 1 || dice < 60) begin
        push(random_regular(mix == 2), 0, st);
      end else if (dice < 88) begin
        r = random_req();
        r.kind = BinBypass;
        r.cond = ($urandom_range(99) < 40) ? CondOnes : CondAlways;
        r.count = 3'($urandom_range(4, 1));
        r.commit = random_commit(r.count);
        push(r, 0, st);
      end else if (dice < 96) begin
        r = random_req();
        r.kind = BinTerminate;
        r.cond = ($urandom_range(99) < 20) ? CondOnes : CondAlways;
        r.term = TermEndOfSlice;
        push(r, 0, st);
      end else begin
        int unsigned raws = $urandom_range(3, 1);
        r = random_req();
        r.kind = BinTerminate;
        r.cond = CondAlways;
        r.term = TermPcm;
        push(r, 1, st);
        for (int j = 0; j < raws; j++) begin
          r = random_req();
          r.kind = BinRaw;
          r.cond = CondAlways;
          r.raw_count = 5'($urandom_range(16));
          r.raw_align = (j == 0) || ($urandom_range(99) < 30);
          r.raw_reinit = (j == raws - 1);
          push(r, $urandom_range(65535) & ((1 << r.raw_count) - 1), st);
        end
      end
    end
    r = random_req();
    r.kind = BinTerminate;
    r.cond = CondAlways;
    r.term = TermEndOfSlice;
    push(r, 1, st);
    end_pos = enc.bits.size();
    enc.align_zero();
    stream = enc.bits;
  endfunction

  // expected results from the decoder model over the (possibly cut) stream
  function automatic void expect_case(int unsigned cut);
    sem_state st;
    int unsigned wa[$];
    logic [StateW-1:0] ws[$];
    slp_bin_res_t out;
    exp_res.delete();
    exp_wcount.delete();
    exp_waddr.delete();
    exp_wstate.delete();
    exp_err = ErrNone;
    exp_regular = 0;
    exp_bypass = 0;
    exp_term = 0;
    stream_total = (cut < stream.size()) ? cut : stream.size();
    st = new();
    for (int c = 0; c < NumCtx; c++) st.ctx[c] = init_ctx[c];
    dec = new();
    dec.bits = stream;
    dec.total = stream_total;
    dec.pos = 0;
    dec.under = 0;
    dec.init();
    if (dec.under) begin
      exp_err = ErrSliceUnderrun;
      return;
    end
    if (dec.offset >= 510) begin
      exp_err = ErrArithRange;
      return;
    end
    for (int i = 0; i < reqs.size(); i++) begin
      out = run_request(st, reqs[i], intents[i], 1'b0, wa, ws);
      if (dec.under) begin
        exp_err = ErrSliceUnderrun;
        return;
      end
      exp_res.push_back(out);
      exp_wcount.push_back(wa.size());
      for (int j = 0; j < wa.size(); j++) begin
        exp_waddr.push_back(wa[j]);
        exp_wstate.push_back(ws[j]);
      end
      if (!out.dropped) begin
        case (reqs[i].kind)
          BinRegular: exp_regular += out.count;
          BinBypass: exp_bypass += out.count;
          BinTerminate: exp_term++;
          default: ;
        endcase
      end
      // a re-initialized offset of 510 or 511 fails after the raw result is out
      if ((reqs[i].kind == BinRaw) && reqs[i].raw_reinit && !out.dropped && (dec.offset >= 510)) begin
        exp_err = ErrArithRange;
        return;
      end
    end
  endfunction

  // result checker with the shadow store
  bit force_abort;
  bit after_abort;
  int unsigned results_seen;
  bit err_seen;
  slp_err_e err_code;

  always @(posedge clk_i) begin
    if (rst_n && res_valid) begin
      if (after_abort) fail("result after an abort");
      if (exp_res.size() == 0) begin
        fail("result without a request");
      end else begin
        slp_bin_res_t e;
        int unsigned  nw;
        e  = exp_res.pop_front();
        nw = exp_wcount.pop_front();
        if (res !== e) begin
          fail($sformatf(
               "result %0d: got dropped %0d count %0d value %h, expected %0d %0d %h",
               results_seen,
               res.dropped,
               res.count,
               res.value,
               e.dropped,
               e.count,
               e.value
               ));
        end
        for (int j = 0; j < nw; j++) begin
          shadow[exp_waddr.pop_front()] = exp_wstate.pop_front();
        end
        for (int c = 0; c < NumCtx; c++) begin
          if (store[c] !== shadow[c]) begin
            fail($sformatf(
                 "result %0d: context %0d holds %h, expected %h",
                 results_seen,
                 c,
                 store[c],
                 shadow[c]
                 ));
            break;
          end
        end
      end
      results_seen++;
    end
    if (rst_n && err.valid) begin
      if (err_seen) fail("second error pulse");
      err_seen = 1;
      err_code = err.code;
    end
  end

  // The initialization wait covers the engine's own initialization stall, is low with the result
  // of a request that no re-initialization follows, and holds from a failed one to the abort.
  bit init_fail_case;
  int unsigned reinit_count;
  int unsigned accept_marks[$];
  bit abort_seen_q;
  bit err_in_init;

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (stall_init && !init_wait) fail("initialization stall without the initialization wait");
      if (res_valid && accept_marks.size() != 0) begin
        if (accept_marks[0] == reinit_count && init_wait) begin
          fail("result while an initialization is owed");
        end
        void'(accept_marks.pop_front());
      end
      if (job_start || abort) begin
        accept_marks.delete();
      end else if (req_valid && req_ready) begin
        // a re-initializing request is marked so that its own result is not checked
        if (req.kind == BinRaw && req.raw_reinit) begin
          reinit_count++;
          accept_marks.push_back(reinit_count - 1);
        end else begin
          accept_marks.push_back(reinit_count);
        end
      end
      if (err.valid && (err.code == ErrArithRange || init_fail_case) && !init_wait) begin
        fail($sformatf("%s of an initialization without the initialization wait", err.code.name()));
      end
      if (abort && !abort_seen_q && err_seen && (err_code == ErrArithRange || init_fail_case) &&
          !init_wait && !job_start) begin
        fail("initialization wait dropped before the abort");
      end
      if (err.valid) err_in_init = init_wait;
      if (abort && !abort_seen_q && !job_start && init_fail != (err_seen && err_in_init)) begin
        fail($sformatf("initialization failure flag %0b at the abort", init_fail));
      end
    end
    abort_seen_q <= abort;
  end

  // abort follows an error, or a test's request, from the next cycle until the next job start
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) abort <= 1'b0;
    else if (err.valid || force_abort) abort <= 1'b1;
    else if (job_start) abort <= 1'b0;
  end

  always @(posedge clk_i) begin
    after_abort <= abort && !job_start;
  end

  // throughput watch
  bit watch;
  int unsigned accepts;
  int unsigned refused;
  int unsigned window_stalls;
  int unsigned init_stalls;
  int unsigned hazard_stalls;
  bit refusal_unexplained;

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (req_valid && req_ready && !abort) accepts++;
      if (watch && req_valid && !req_ready) refused++;
      if (stall_window) window_stalls++;
      if (stall_init) init_stalls++;
      // A refusal that neither the window nor the initialization explains is a hazard stall,
      // unless the range check reports its error in the next cycle.
      if (refusal_unexplained && !err.valid) hazard_stalls++;
      refusal_unexplained = req_valid && !req_ready && !abort && !stall_window && !stall_init &&
          !err_seen && !err.valid;
    end
  end

  // request driver; stimulus changes and handshakes are sampled at the falling edge
  bit stop_drive;

  task automatic drive(int unsigned gap_pct);
    for (int i = 0; i < reqs.size() && !stop_drive; i++) begin
      while ($urandom_range(99) < gap_pct) @(negedge clk_i);
      req = reqs[i];
      req_valid = 1'b1;
      #1;
      while (!(req_ready || err_seen || stop_drive)) begin
        @(negedge clk_i);
        #1;
      end
      @(negedge clk_i);
      req_valid = 1'b0;
      req = random_req();
      if (err_seen) break;
    end
  endtask

  task automatic run_case(string name, int unsigned gap_pct, int unsigned cut, bit dense);
    int unsigned cycles;
    int unsigned first_accept;
    expect_case(cut);
    for (int c = 0; c < NumCtx; c++) begin
      store[c]  = init_ctx[c];
      shadow[c] = init_ctx[c];
    end
    results_seen = 0;
    err_seen = 0;
    refused = 0;
    accepts = 0;
    window_stalls = 0;
    init_stalls = 0;
    hazard_stalls = 0;
    @(negedge clk_i);
    while (!idle) @(negedge clk_i);
    job_start = 1'b1;
    @(negedge clk_i);
    job_start = 1'b0;
    if (dense) begin
      while (win_count < WindowCountW'(WindowW) && !win_final) @(negedge clk_i);
      repeat (2) @(negedge clk_i);
    end
    watch = dense;
    first_accept = accepts;
    fork
      drive(gap_pct);
      begin
        cycles = 0;
        while ((exp_res.size() != 0 || !idle) && !err_seen && cycles < 200000) begin
          @(negedge clk_i);
          cycles++;
        end
      end
    join
    watch = 0;
    repeat (4) @(negedge clk_i);
    if (exp_err != ErrNone) begin
      if (!err_seen) fail($sformatf("%s: expected error %s, none reported", name, exp_err.name()));
      else if (err_code != exp_err)
        fail($sformatf("%s: error %s, expected %s", name, err_code.name(), exp_err.name()));
    end else begin
      if (err_seen) fail($sformatf("%s: unexpected error %s", name, err_code.name()));
      if (exp_res.size() != 0) fail($sformatf("%s: %0d results missing", name, exp_res.size()));
      if (consumed != end_pos)
        fail($sformatf("%s: window at bit %0d, expected %0d", name, consumed, end_pos));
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
    end
    if (exp_err != ErrNone && exp_res.size() != 0) begin
      fail($sformatf("%s: %0d results before the error missing", name, exp_res.size()));
    end
    if (dense && refused != 0) fail($sformatf("%s: %0d cycles without acceptance", name, refused));
    if (hazard_stalls != 0) fail($sformatf("%s: %0d hazard stalls", name, hazard_stalls));
    $display("tb_arith_dec: %s requests %5d results %5d cycles %6d window stalls %5d init %4d%s",
             padded(name), reqs.size(), results_seen, cycles, window_stalls, init_stalls,
             (exp_err != ErrNone) ? $sformatf(" error %s", exp_err.name()) : "");
    // drain the window of an aborted job
    exp_res.delete();
  endtask

  // table image load
  task automatic load_tables(int unsigned bad_beat, int unsigned beats, bit started = 1'b0);
    if (!started) begin
      @(negedge clk_i);
      tbl_load = 1'b1;
      @(negedge clk_i);
      tbl_load = 1'b0;
    end
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(99) < 30) @(negedge clk_i);
      tbl_beat = '{
          data: image_beat(b),
          lo: '0,
          count: 5'(BeatBytes),
          last: (b == beats - 1),
          err: (b == bad_beat)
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

  // a job cut short by an abort or by a reset of the engine
  task automatic interrupt_case(string name, bit by_reset);
    int unsigned wait_cycles;
    expect_case('1);
    for (int c = 0; c < NumCtx; c++) begin
      store[c]  = init_ctx[c];
      shadow[c] = init_ctx[c];
    end
    results_seen = 0;
    err_seen = 0;
    stop_drive = 0;
    @(negedge clk_i);
    while (!idle) @(negedge clk_i);
    job_start = 1'b1;
    @(negedge clk_i);
    job_start   = 1'b0;
    wait_cycles = $urandom_range(200, 20);
    fork
      drive(10);
      begin
        repeat (wait_cycles) @(negedge clk_i);
        if (by_reset) begin
          local_rst = 1'b1;
          #1;
          if (req_ready || tbl_ready) fail($sformatf("%s: ready in reset", name));
          repeat (3) @(negedge clk_i);
          if (req_ready || tbl_ready) fail($sformatf("%s: ready in reset", name));
        end else begin
          force_abort = 1'b1;
          @(negedge clk_i);
          force_abort = 1'b0;
          repeat (3) @(negedge clk_i);
        end
        stop_drive = 1'b1;
      end
    join
    req_valid = 1'b0;
    exp_res.delete();
    if (by_reset) begin
      // table load in the first cycle out of reset
      local_rst = 1'b0;
      tbl_load  = 1'b1;
      @(negedge clk_i);
      tbl_load = 1'b0;
      if (!tbl_busy) fail($sformatf("%s: table load in the first cycle not taken", name));
      load_tables(99, TableUsedBeats, 1'b1);
      if (!tables_valid) fail($sformatf("%s: tables not valid after reload", name));
    end else begin
      repeat (4) @(negedge clk_i);
      if (!idle) fail($sformatf("%s: not idle after the abort", name));
    end
    stop_drive = 0;
    $display("tb_arith_dec: %s results %5d before the %s", padded(name), results_seen,
             by_reset ? "reset" : "abort");
  endtask

  function automatic void set_window(int unsigned rmin, int unsigned rmax, int unsigned starve);
    refill_min = rmin;
    refill_max = rmax;
    starve_pct = starve;
  endfunction

  initial begin
    done_o = 1'b0;
    errors = 0;
    job_start = 1'b0;
    tbl_load = 1'b0;
    tbl_valid = 1'b0;
    tbl_beat = '0;
    req_valid = 1'b0;
    req = '0;
    stream_total = 0;
    local_rst = 1'b0;
    force_abort = 1'b0;
    stop_drive = 1'b0;
    init_fail_case = 1'b0;
    set_window(14, 40, 10);
    @(posedge rst_ni);
    repeat (3) @(negedge clk_i);

    // table load: error beat, short packet, then a clean image
    load_tables(5, TableUsedBeats);
    if (tables_valid) fail("tables valid after an error beat");
    load_tables(99, TableUsedBeats - 3);
    if (tables_valid) fail("tables valid after a short packet");
    load_tables(99, TableUsedBeats);
    if (!tables_valid) fail("tables not valid after a clean load");

    // one request per cycle on same-context pairs and on a hot pool of two contexts
    set_window(64, 64, 0);
    gen_case(400, 1, 2);
    run_case("same-context chain", 0, '1, 1'b1);
    gen_case(400, 2, 0);
    run_case("two-context forwarding", 0, '1, 1'b1);
    gen_case(400, 3, 0);
    run_case("three-context forwarding", 0, '1, 1'b1);

    // random streams with every request kind, gaps and a starving window
    for (int t = 0; t < 12; t++) begin
      set_window(t % 3 == 0 ? 1 : 14, 40, (t % 4) * 15);
      gen_case(600, 2 + t % 5, 1);
      run_case($sformatf("random %0d", t), (t % 3) * 20, '1, 1'b0);
    end

    // a window that trickles in a bit or two at a time, so it runs empty under a waiting group
    set_window(1, 2, 50);
    gen_case(300, 3, 1);
    run_case("trickling window", 0, '1, 1'b0);

    // streams cut short
    for (int t = 0; t < 8; t++) begin
      set_window(14, 40, 10);
      gen_case(300, 3, 1);
      run_case($sformatf("cut %0d", t), 10, $urandom_range(stream.size() - 1, 1), 1'b0);
    end
    gen_case(10, 3, 1);
    init_fail_case = 1'b1;
    run_case("cut before init", 0, 5, 1'b0);
    init_fail_case = 1'b0;

    // initial offset of 510 and 511
    for (int t = 0; t < 2; t++) begin
      gen_case(10, 3, 1);
      for (int i = 0; i < 9; i++) stream[i] = (i < 8) || t[0];
      run_case($sformatf("offset %0d", 510 + t), 0, '1, 1'b0);
    end

    // re-initialized offset of 511 after PCM samples
    do gen_case(300, 3, 1); while (reinit_pos.size() == 0);
    for (int i = 0; i < 9; i++) stream[reinit_pos[0]+i] = 1'b1;
    run_case("re-initialized offset 511", 0, '1, 1'b0);

    // abort and engine reset in mid-traffic
    set_window(14, 40, 10);
    gen_case(300, 3, 1);
    interrupt_case("abort", 1'b0);
    gen_case(300, 3, 1);
    interrupt_case("reset", 1'b1);

    // a clean job after the errors
    set_window(14, 40, 10);
    gen_case(300, 4, 1);
    run_case("after errors", 20, '1, 1'b0);

    done_o = 1'b1;
  end

endmodule
