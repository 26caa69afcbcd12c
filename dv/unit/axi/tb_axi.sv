module tb_axi;

  import slp_pkg::*;
  import axi_tb_pkg::*;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  // nine slice bursts, so that one waits while eight are in flight
  localparam int unsigned InflightBytes = 9 * 256;
  localparam int InflightRdStreams[2] = '{RdSlice, RdRecord};

  // with a bus that is always ready, the last beat of a set taken in cycle n gives its AW in
  // n + 2 and its last W beat in n + 18, so the set buffer is free by n + 20
  localparam int unsigned SnapRoomCycles = 20;

  // bus
  logic [AxiIdW-1:0] axi_awid;
  logic [AddrW-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [AxiDataW-1:0] axi_wdata;
  logic [AxiStrbW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AxiIdW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AxiIdW-1:0] axi_arid;
  logic [AddrW-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [AxiIdW-1:0] axi_rid;
  logic [AxiDataW-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  // stream side
  logic drain = 1'b0;
  logic idle;
  logic [31:0] bus_timeout = 32'd3000;
  logic timeout;
  logic [SlotW-1:0] timeout_slot;
  logic [RdStreams-1:0] rd_cmd_valid = '0;
  logic [RdStreams-1:0] rd_cmd_ready;
  slp_stream_cmd_t [RdStreams-1:0] rd_cmd = '0;
  logic [RdStreams-1:0] rd_cancel = '0;
  logic [SlotW-1:0] rd_cancel_slot = '0;
  slp_rd_beat_t [RdStreams-1:0] rd_beat;
  logic [RdStreams-1:0] rd_valid;
  logic [RdStreams-1:0] rd_ready = '0;
  logic [WrStreams-1:0] wr_cmd_valid = '0;
  logic [WrStreams-1:0] wr_cmd_ready;
  slp_stream_cmd_t [WrStreams-1:0] wr_cmd = '0;
  slp_rec_beat_t rec_beat = '0;
  logic rec_valid = 1'b0;
  logic rec_ready;
  logic rec_end = 1'b0;
  slp_byte_beat_t byte_beat = '0;
  logic byte_valid = 1'b0;
  logic byte_ready;
  slp_cmpl_t cmpl = '0;
  logic cmpl_valid = 1'b0;
  logic cmpl_ready;
  logic cmpl_done;
  logic cmpl_err;
  slp_snap_beat_t snap_beat = '0;
  logic snap_valid = 1'b0;
  logic snap_ready;
  logic snap_room;
  logic snap_pending;
  logic [31:0] rec_bytes;
  logic rec_overflow;
  logic rec_hdr_done;
  logic rec_hdr_fits;
  logic [JobRing-1:0] wr_pending;
  slp_bus_errs_t bus_err;

  slp_axi u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_awid_o      (axi_awid),
      .axi_awaddr_o    (axi_awaddr),
      .axi_awlen_o     (axi_awlen),
      .axi_awsize_o    (axi_awsize),
      .axi_awburst_o   (axi_awburst),
      .axi_awcache_o   (axi_awcache),
      .axi_awprot_o    (axi_awprot),
      .axi_awvalid_o   (axi_awvalid),
      .axi_awready_i   (axi_awready),
      .axi_wdata_o     (axi_wdata),
      .axi_wstrb_o     (axi_wstrb),
      .axi_wlast_o     (axi_wlast),
      .axi_wvalid_o    (axi_wvalid),
      .axi_wready_i    (axi_wready),
      .axi_bid_i       (axi_bid),
      .axi_bresp_i     (axi_bresp),
      .axi_bvalid_i    (axi_bvalid),
      .axi_bready_o    (axi_bready),
      .axi_arid_o      (axi_arid),
      .axi_araddr_o    (axi_araddr),
      .axi_arlen_o     (axi_arlen),
      .axi_arsize_o    (axi_arsize),
      .axi_arburst_o   (axi_arburst),
      .axi_arcache_o   (axi_arcache),
      .axi_arprot_o    (axi_arprot),
      .axi_arvalid_o   (axi_arvalid),
      .axi_arready_i   (axi_arready),
      .axi_rid_i       (axi_rid),
      .axi_rdata_i     (axi_rdata),
      .axi_rresp_i     (axi_rresp),
      .axi_rlast_i     (axi_rlast),
      .axi_rvalid_i    (axi_rvalid),
      .axi_rready_o    (axi_rready),
      .drain_i         (drain),
      .idle_o          (idle),
      .bus_timeout_i   (bus_timeout),
      .timeout_o       (timeout),
      .timeout_slot_o  (timeout_slot),
      .rd_cmd_valid_i  (rd_cmd_valid),
      .rd_cmd_ready_o  (rd_cmd_ready),
      .rd_cmd_i        (rd_cmd),
      .rd_cancel_i     (rd_cancel),
      .rd_cancel_slot_i(rd_cancel_slot),
      .rd_beat_o       (rd_beat),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .wr_cmd_valid_i  (wr_cmd_valid),
      .wr_cmd_ready_o  (wr_cmd_ready),
      .wr_cmd_i        (wr_cmd),
      .rec_beat_i      (rec_beat),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_end_i       (rec_end),
      .byte_beat_i     (byte_beat),
      .byte_valid_i    (byte_valid),
      .byte_ready_o    (byte_ready),
      .cmpl_i          (cmpl),
      .cmpl_valid_i    (cmpl_valid),
      .cmpl_ready_o    (cmpl_ready),
      .snap_beat_i     (snap_beat),
      .snap_valid_i    (snap_valid),
      .snap_ready_o    (snap_ready),
      .snap_room_o     (snap_room),
      .snap_pending_o  (snap_pending),
      .cmpl_done_o     (cmpl_done),
      .cmpl_err_o      (cmpl_err),
      .rec_bytes_o     (rec_bytes),
      .rec_overflow_o  (rec_overflow),
      .rec_hdr_done_o  (rec_hdr_done),
      .rec_hdr_fits_o  (rec_hdr_fits),
      .wr_pending_o    (wr_pending),
      .bus_err_o       (bus_err)
  );

  axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (axi_awid),
      .awaddr_i (axi_awaddr),
      .awlen_i  (axi_awlen),
      .awsize_i (axi_awsize),
      .awburst_i(axi_awburst),
      .awcache_i(axi_awcache),
      .awprot_i (axi_awprot),
      .awvalid_i(axi_awvalid),
      .awready_o(axi_awready),
      .wdata_i  (axi_wdata),
      .wstrb_i  (axi_wstrb),
      .wlast_i  (axi_wlast),
      .wvalid_i (axi_wvalid),
      .wready_o (axi_wready),
      .bid_o    (axi_bid),
      .bresp_o  (axi_bresp),
      .bvalid_o (axi_bvalid),
      .bready_i (axi_bready),
      .arid_i   (axi_arid),
      .araddr_i (axi_araddr),
      .arlen_i  (axi_arlen),
      .arsize_i (axi_arsize),
      .arburst_i(axi_arburst),
      .arcache_i(axi_arcache),
      .arprot_i (axi_arprot),
      .arvalid_i(axi_arvalid),
      .arready_o(axi_arready),
      .rid_o    (axi_rid),
      .rdata_o  (axi_rdata),
      .rresp_o  (axi_rresp),
      .rlast_o  (axi_rlast),
      .rvalid_o (axi_rvalid),
      .rready_i (axi_rready)
  );

  // random numbers, fixed seed
  int unsigned rng_q = 32'h2545_F491;
  int errors = 0;

  function automatic int unsigned rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    return rng_q;
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return lo + rnd() % (hi - lo + 1);
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rnd() % 100) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("FAIL: %0t %s", $time, msg);
    if (errors > 20) begin
      $fatal(1, "FAIL: too many errors");
    end
  endfunction

  // test settings
  bit stop = 1'b0;
  bit kill = 1'b0;
  int drivers = 0;
  int unsigned rd_ready_pct = 70;
  int unsigned gap_max = 6;
  bit cancel_on = 1'b0;
  bit big_blocks = 1'b0;
  bit timeout_allowed = 1'b0;
  bit hang_mode = 1'b0;

  // checker state
  typedef struct {
    addr_t addr;
    int unsigned len;
    logic [SlotW-1:0] slot;
    bit may_cut;
    bit errs;
  } rd_exp_t;

  rd_exp_t rd_exp[RdStreams][$];
  slp_rd_beat_t rd_got[RdStreams][$];
  logic [SlotW-1:0] rd_slot_of[RdStreams][addr_t];
  logic [SlotW-1:0] wr_slot_of[WrStreams][addr_t];
  addr_t exp_err[32][$];
  int unsigned packets[RdStreams];
  int unsigned cut_packets;

  logic [7:0] exp_wmem[addr_t];
  longint unsigned prod[addr_t];
  int exp_job[addr_t];
  bit written[addr_t];
  bit hdr_slot[addr_t];

  // write jobs: 0 open, 1 done, 2 verified, 3 abandoned
  int job_count = 0;
  int job_state[int];
  int job_stream[int];
  logic [SlotW-1:0] job_slot[int];
  int unsigned job_need[int];
  int unsigned job_got[int];
  longint unsigned job_done_cycle[int];
  int unsigned jobs_verified = 0;
  int open_jobs[$];

  typedef struct {
    bit active;
    int job;
    addr_t pos;
    addr_t hdr_pos;
    bit in_block;
    longint room;
    int unsigned bytes;
    bit overflow;
    logic [SlotW-1:0] slot;
  } rec_model_t;

  rec_model_t rec_m;
  int unsigned rec_check_bytes;
  bit rec_check_overflow;
  longint unsigned rec_check_at = 0;
  int unsigned overflows_seen = 0;

  // the capacity check of a header beat, reported in the cycle after the beat is taken
  bit hdr_armed = 1'b0;
  bit hdr_exp = 1'b0;
  bit hdr_exp_fits = 1'b0;
  int unsigned hdr_checks = 0;
  int unsigned hdr_misfits = 0;

  typedef struct {
    bit active;
    int job;
    addr_t addr;
    int unsigned offset;
    logic [SlotW-1:0] slot;
  } slice_model_t;

  slice_model_t slice_m;

  typedef struct {
    int job;
    addr_t addr;
    logic [SlotW-1:0] slot;
    bit err;
  } cmpl_exp_t;

  cmpl_exp_t cmpl_cmd_m;
  cmpl_exp_t cmpl_exp[$];

  typedef struct {
    bit active;
    int job;
    addr_t addr;
    int unsigned beat;
    logic [SlotW-1:0] slot;
  } snap_model_t;

  snap_model_t snap_m;
  aw_event_t snap_aws[$];
  int unsigned snap_errs = 0;
  longint unsigned snap_last_cycle = 0;
  int unsigned cmpl_dones = 0;

  typedef struct {
    logic [SlotW-1:0] slot;
    longint unsigned cycle;
  } pulse_t;

  pulse_t pulses[$];
  int unsigned bus_errs_seen = 0;
  int unsigned both_errs_seen = 0;

  longint unsigned drain_start = 0;
  bit aw_watch = 1'b0;
  logic [AxiIdW-1:0] aw_order[$];
  bit ar_prev_valid = 1'b0;
  bit ar_prev_hs = 1'b0;
  bit aw_prev_valid = 1'b0;
  bit aw_prev_hs = 1'b0;
  int unsigned since_reset = 0;

  function automatic int new_job(int stream, logic [SlotW-1:0] slot);
    int j;
    j = job_count++;
    job_state[j] = 0;
    job_stream[j] = stream;
    job_slot[j] = slot;
    job_need[j] = 0;
    job_got[j] = 0;
    job_done_cycle[j] = 0;
    open_jobs.push_back(j);
    return j;
  endfunction

  function automatic void expect_byte(int stream, int job, addr_t a, logic [7:0] d);
    if (exp_wmem.exists(a)) begin
      fail($sformatf("byte %h expected twice", a));
    end
    exp_wmem[a] = d;
    prod[a] = u_mem.cycle;
    exp_job[a] = job;
    job_need[job]++;
    wr_slot_of[stream][a>>4] = job_slot[job];
  endfunction

  function automatic void abandon_jobs();
    foreach (open_jobs[i]) begin
      job_state[open_jobs[i]] = 3;
    end
    open_jobs.delete();
  endfunction

  function automatic void clear_streams();
    for (int s = 0; s < RdStreams; s++) begin
      rd_exp[s].delete();
      rd_got[s].delete();
    end
    abandon_jobs();
    rec_m.active = 1'b0;
    slice_m.active = 1'b0;
    snap_m.active = 1'b0;
    cmpl_cmd_m.job = -1;
    cmpl_exp.delete();
    rec_check_at = 0;
  endfunction

  // bursts of a read command, as beat counts in order
  function automatic void split(addr_t addr, int unsigned len, int unsigned most,
                                ref int unsigned bursts[$]);
    addr_t beat;
    int unsigned left;
    int unsigned n;
    bursts.delete();
    beat = addr >> 4;
    left = int'(((addr & 15) + len + 15) >> 4);
    while (left != 0) begin
      n = most;
      if (256 - int'(beat & 255) < n) begin
        n = 256 - int'(beat & 255);
      end
      if (left < n) begin
        n = left;
      end
      bursts.push_back(n);
      beat += n;
      left -= n;
    end
  endfunction

  function automatic void check_packet(int s, rd_exp_t e);
    int unsigned nb;
    int unsigned k;
    int unsigned bursts[$];
    int unsigned sum;
    bit boundary;
    addr_t base;
    packets[s]++;
    if (e.len == 0) begin
      if (rd_got[s].size() != 1 || rd_got[s][0].count != 0) begin
        fail($sformatf("stream %0d: empty command gave %0d beats", s, rd_got[s].size()));
      end
      return;
    end
    nb = int'(((e.addr & 15) + e.len + 15) >> 4);
    k = 0;
    while (k < rd_got[s].size() && rd_got[s][k].count != 0) begin
      k++;
    end
    if (!e.may_cut) begin
      if (k != nb || rd_got[s].size() != nb) begin
        fail($sformatf("stream %0d: packet at %h len %0d has %0d beats (%0d with data), want %0d",
                       s, e.addr, e.len, rd_got[s].size(), k, nb));
        return;
      end
    end else begin
      split(e.addr, e.len, (s == RdDesc) ? 8 : 16, bursts);
      boundary = (k == 0);
      sum = 0;
      foreach (bursts[i]) begin
        sum += bursts[i];
        if (sum == k) begin
          boundary = 1'b1;
        end
      end
      if (!boundary) begin
        fail($sformatf("stream %0d: cancelled packet at %h cut after %0d beats, not a burst end", s,
                       e.addr, k));
      end
      if (k < nb) begin
        cut_packets++;
        if (rd_got[s].size() != k + 1 || !rd_got[s][k].last) begin
          fail($sformatf("stream %0d: cancelled packet at %h does not end in one empty beat", s,
                         e.addr));
        end
      end else if (rd_got[s].size() != nb) begin
        fail($sformatf("stream %0d: cancelled packet at %h has extra beats", s, e.addr));
      end
    end
    base = e.addr & ~addr_t'(15);
    for (int unsigned i = 0; i < k && i < nb; i++) begin
      slp_rd_beat_t b;
      int unsigned lo;
      int unsigned hi;
      addr_t a;
      b = rd_got[s][i];
      a = base + 16 * i;
      lo = (i == 0) ? int'(e.addr & 15) : 0;
      hi = (i == nb - 1) ? int'((e.addr + e.len - 1) & 15) : 15;
      if (int'(b.lo) != lo || int'(b.count) != hi - lo + 1) begin
        fail($sformatf("stream %0d: beat %0d at %h lo %0d count %0d, want %0d %0d", s, i, a, b.lo,
                       b.count, lo, hi - lo + 1));
      end
      if (b.last != (i == nb - 1)) begin
        fail($sformatf("stream %0d: beat %0d of %0d last %0d", s, i, nb, b.last));
      end
      if (b.err != (err_resp(a, 1'b0, e.errs) != 0)) begin
        fail($sformatf("stream %0d: beat at %h err %0d", s, a, b.err));
      end
      for (int unsigned j = lo; j <= hi; j++) begin
        if (b.data[8*j+:8] != pattern(a + j)) begin
          fail($sformatf("stream %0d: byte %h read %h want %h", s, a + j, b.data[8*j+:8],
                         pattern(a + j)));
          break;
        end
      end
    end
  endfunction

  // record placement: header slot reserved at a block's first beat
  function automatic void rec_place(addr_t beat_addr, logic [AxiDataW-1:0] data);
    for (int i = 0; i < 16; i++) begin
      expect_byte(WrRecord, rec_m.job, (beat_addr << 4) + addr_t'(i), data[8*i+:8]);
    end
  endfunction

  function automatic void rec_model_beat(slp_rec_beat_t b);
    longint need;
    if (!rec_m.active) begin
      fail("record beat accepted without a command");
      return;
    end
    hdr_exp = b.hdr;
    hdr_exp_fits = 1'b0;
    if (rec_m.overflow) begin
      return;
    end
    need = b.hdr ? (rec_m.in_block ? 0 : 16) : (rec_m.in_block ? 16 : 32);
    if (need > rec_m.room) begin
      rec_m.overflow = 1'b1;
      return;
    end
    hdr_exp_fits = b.hdr;
    rec_m.room -= need;
    rec_m.bytes += int'(need);
    if (b.hdr && !rec_m.in_block) begin
      hdr_slot[rec_m.pos] = 1'b1;
      rec_place(rec_m.pos, b.data);
      rec_m.pos++;
    end else if (b.hdr) begin
      rec_place(rec_m.hdr_pos, b.data);
      rec_m.in_block = 1'b0;
    end else if (!rec_m.in_block) begin
      rec_m.hdr_pos = rec_m.pos;
      hdr_slot[rec_m.pos] = 1'b1;
      rec_place(rec_m.pos + 1, b.data);
      rec_m.pos += 2;
      rec_m.in_block = 1'b1;
    end else begin
      rec_place(rec_m.pos, b.data);
      rec_m.pos++;
    end
  endfunction

  function automatic logic [AxiIdW-1:0] stream_id(bit write, int s);
    return write ? wr_id(s) : rd_id(s);
  endfunction

  function automatic int id_stream(bit write, logic [AxiIdW-1:0] id);
    for (int s = 0; s < (write ? WrStreams : RdStreams); s++) begin
      if (stream_id(write, s) == id) begin
        return s;
      end
    end
    return -1;
  endfunction

  // white-box probe of the slice buffer: a slice burst heads the W order while the beat it
  // needs is still on its way through the buffer's RAM
  bit tail_watch = 1'b0;
  int unsigned tail_waits = 0;

  always @(negedge clk_i) begin
    if (tail_watch && u_dut.order_valid && (u_dut.order_head.stream == 2'(WrSlice)) &&
        !u_dut.u_wr_slice.u_issue.w_valid_o &&
        (u_dut.u_wr_slice.u_issue.data_count_o != '0)) begin
      tail_waits++;
    end
  end

  // the monitor samples at the falling edge, so it sees what the next rising edge takes
  logic [RdStreams-1:0] rd_cmd_hs;
  logic [WrStreams-1:0] wr_cmd_hs;
  logic rec_hs;
  logic byte_hs;
  logic cmpl_hs;
  logic snap_hs;

  always @(negedge clk_i) begin
    longint unsigned now;
    now = u_mem.cycle;
    rd_cmd_hs = rd_cmd_valid & rd_cmd_ready;
    wr_cmd_hs = wr_cmd_valid & wr_cmd_ready;
    rec_hs = rec_valid && rec_ready;
    byte_hs = byte_valid && byte_ready;
    cmpl_hs = cmpl_valid && cmpl_ready;
    snap_hs = snap_valid && snap_ready;

    if (hdr_armed && rst_ni) begin
      if (rec_hdr_done !== hdr_exp) begin
        fail($sformatf("header check %b, expected %b", rec_hdr_done, hdr_exp));
      end else if (hdr_exp && rec_hdr_fits !== hdr_exp_fits) begin
        fail($sformatf("header check fits %b, expected %b", rec_hdr_fits, hdr_exp_fits));
      end
      hdr_checks += int'(hdr_exp);
      hdr_misfits += int'(hdr_exp && !hdr_exp_fits);
    end
    hdr_armed = 1'b0;
    hdr_exp = 1'b0;

    if (!rst_ni || since_reset < 1) begin
      // nothing is taken or driven in reset, nor in the first cycle after it
      if (axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready) begin
        fail("bus valid or ready in reset");
      end
      if ((|rd_cmd_ready) || (|wr_cmd_ready) || rec_ready || byte_ready || cmpl_ready ||
          snap_ready || snap_room || (|rd_valid)) begin
        fail("stream port active in reset");
      end
    end else if (!(axi_rready && axi_bready)) begin
      fail($sformatf("RREADY %b BREADY %b low out of reset", axi_rready, axi_bready));
    end
    if (!rst_ni) begin
      since_reset = 0;
      clear_streams();
      for (int i = 0; i < 32; i++) begin
        exp_err[i].delete();
      end
      u_mem.err_log.delete();
      u_mem.aw_log.delete();
      u_mem.wr_log.delete();
      ar_prev_valid = 1'b0;
      aw_prev_valid = 1'b0;
    end else begin
      since_reset++;

      // memory logs
      while (u_mem.err_log.size() != 0) begin
        err_event_t e;
        e = u_mem.err_log.pop_front();
        exp_err[(e.write ? 16 : 0)+int'(e.id)].push_back(e.addr);
      end
      while (u_mem.aw_log.size() != 0) begin
        aw_event_t a;
        a = u_mem.aw_log.pop_front();
        if (aw_watch) begin
          aw_order.push_back(a.id);
        end
        if (a.id == IdSnapWr) begin
          snap_aws.push_back(a);
        end
        if (a.id == IdRecordWr && a.len != 0) begin
          for (int unsigned i = 0; i <= a.len; i++) begin
            if (hdr_slot.exists((a.addr >> 4) + i)) begin
              fail($sformatf("record burst at %h of %0d beats covers a header slot", a.addr,
                             a.len + 1));
            end
          end
        end
      end
      while (u_mem.wr_log.size() != 0) begin
        wr_event_t w;
        w = u_mem.wr_log.pop_front();
        if (!exp_wmem.exists(w.addr)) begin
          fail($sformatf("write to %h, no byte expected there", w.addr));
        end else begin
          if (exp_wmem[w.addr] != w.data) begin
            fail($sformatf("write to %h data %h want %h", w.addr, w.data, exp_wmem[w.addr]));
          end
          // a burst's address goes out only after all of its data is buffered
          if (w.valid_cycle < prod[w.addr] + 3) begin
            fail($sformatf("AW for byte %h presented at %0d, data taken at %0d", w.addr,
                           w.valid_cycle, prod[w.addr]));
          end
          if (!written.exists(w.addr)) begin
            written[w.addr] = 1'b1;
            job_got[exp_job[w.addr]]++;
          end
        end
      end

      // no new burst in a drain
      if (drain && now >= drain_start + 1) begin
        if (axi_arvalid && (!ar_prev_valid || ar_prev_hs)) begin
          fail("AR issued during drain");
        end
        if (axi_awvalid && (!aw_prev_valid || aw_prev_hs)) begin
          fail("AW issued during drain");
        end
      end
      ar_prev_valid = axi_arvalid;
      ar_prev_hs = axi_arvalid && axi_arready;
      aw_prev_valid = axi_awvalid;
      aw_prev_hs = axi_awvalid && axi_awready;

      if (!drain) begin
        // read commands, then cancels of the same cycle
        for (int s = 0; s < RdStreams; s++) begin
          if (rd_cmd_hs[s]) begin
            rd_exp_t e;
            e.addr = addr_t'(rd_cmd[s].addr);
            e.len = rd_cmd[s].len;
            e.slot = rd_cmd[s].slot;
            e.may_cut = 1'b0;
            e.errs = u_mem.err_enable;
            rd_exp[s].push_back(e);
            for (addr_t b = e.addr >> 4; b <= (e.addr + e.len) >> 4; b++) begin
              rd_slot_of[s][b] = e.slot;
            end
          end
          if (rd_cancel[s]) begin
            for (int i = 0; i < rd_exp[s].size(); i++) begin
              if (rd_exp[s][i].slot == rd_cancel_slot) begin
                rd_exp[s][i].may_cut = 1'b1;
              end
            end
          end
        end

        // read packets
        for (int s = 0; s < RdStreams; s++) begin
          if (rd_valid[s] && rd_ready[s]) begin
            rd_got[s].push_back(rd_beat[s]);
            if (rd_beat[s].last) begin
              if (rd_exp[s].size() == 0) begin
                fail($sformatf("stream %0d: packet without a command", s));
              end else begin
                check_packet(s, rd_exp[s].pop_front());
              end
              rd_got[s].delete();
            end
          end
        end

        // write commands
        if (wr_cmd_hs[WrRecord]) begin
          if (rec_m.active && job_state[rec_m.job] == 0) begin
            job_state[rec_m.job] = 1;
            job_done_cycle[rec_m.job] = now;
          end
          rec_m.active = 1'b1;
          rec_m.slot = wr_cmd[WrRecord].slot;
          rec_m.job = new_job(WrRecord, rec_m.slot);
          rec_m.pos = addr_t'(wr_cmd[WrRecord].addr) >> 4;
          rec_m.in_block = 1'b0;
          rec_m.room = longint'(wr_cmd[WrRecord].len);
          rec_m.bytes = 0;
          rec_m.overflow = 1'b0;
        end
        if (wr_cmd_hs[WrSlice]) begin
          slice_m.active = 1'b1;
          slice_m.addr = addr_t'(wr_cmd[WrSlice].addr);
          slice_m.offset = 0;
          slice_m.slot = wr_cmd[WrSlice].slot;
          slice_m.job = new_job(WrSlice, slice_m.slot);
        end
        if (wr_cmd_hs[WrSnap]) begin
          if (!snap_room) begin
            fail("saved-set command taken without room");
          end
          snap_m.active = 1'b1;
          snap_m.addr = addr_t'(wr_cmd[WrSnap].addr);
          snap_m.beat = 0;
          snap_m.slot = wr_cmd[WrSnap].slot;
          snap_m.job = new_job(WrSnap, snap_m.slot);
        end
        if (wr_cmd_hs[WrCmpl]) begin
          cmpl_cmd_m.addr = addr_t'(wr_cmd[WrCmpl].addr) & ~addr_t'(31);
          cmpl_cmd_m.slot = wr_cmd[WrCmpl].slot;
          cmpl_cmd_m.job = new_job(WrCmpl, cmpl_cmd_m.slot);
        end

        // write data
        hdr_armed = 1'b1;
        if (rec_hs) begin
          rec_model_beat(rec_beat);
        end
        if (rec_end && rec_m.active) begin
          job_state[rec_m.job] = 1;
          job_done_cycle[rec_m.job] = now;
          rec_check_at = now + 3;
          rec_check_bytes = rec_m.bytes;
          rec_check_overflow = rec_m.overflow;
        end
        if (rec_check_at != 0 && now == rec_check_at) begin
          if (rec_bytes != rec_check_bytes || rec_overflow != rec_check_overflow) begin
            fail($sformatf("record bytes %0d overflow %0d, want %0d %0d", rec_bytes, rec_overflow,
                           rec_check_bytes, rec_check_overflow));
          end
          overflows_seen += rec_overflow;
          rec_check_at = 0;
        end
        if (byte_hs) begin
          if (!slice_m.active) begin
            fail("slice bytes without a command");
          end else begin
            for (int unsigned i = 0; i < byte_beat.count; i++) begin
              expect_byte(WrSlice, slice_m.job, slice_m.addr + slice_m.offset + i,
                          byte_beat.data[8*i+:8]);
            end
            slice_m.offset += byte_beat.count;
            if (byte_beat.last) begin
              job_state[slice_m.job] = 1;
              job_done_cycle[slice_m.job] = now;
              slice_m.active = 1'b0;
            end
          end
        end
        if (snap_valid && !snap_ready && snap_m.active) begin
          fail("saved-set beat stalled");
        end
        if (snap_hs) begin
          if (!snap_m.active) begin
            fail("saved-set beat without a command");
          end else begin
            for (int unsigned i = 0; i < 16; i++) begin
              expect_byte(WrSnap, snap_m.job, snap_m.addr + 16 * snap_m.beat + i,
                          snap_beat.data[8*i+:8]);
            end
            if (snap_beat.last != (snap_m.beat == SnapBeats - 1)) begin
              fail($sformatf("saved-set beat %0d last %0d", snap_m.beat, snap_beat.last));
            end
            snap_m.beat++;
            if (snap_m.beat == SnapBeats) begin
              job_state[snap_m.job] = 1;
              job_done_cycle[snap_m.job] = now;
              snap_m.active = 1'b0;
              snap_last_cycle = now;
            end
          end
        end
        if (cmpl_hs) begin
          cmpl_exp_t c;
          logic [2*AxiDataW-1:0] bits;
          bits = cmpl;
          c = cmpl_cmd_m;
          c.err = (err_resp(c.addr, 1'b1, u_mem.err_enable) != 0) ||
              (err_resp(c.addr + 16, 1'b1, u_mem.err_enable) != 0);
          for (int i = 0; i < 32; i++) begin
            expect_byte(WrCmpl, c.job, c.addr + addr_t'(i), bits[8*i+:8]);
          end
          cmpl_exp.push_back(c);
        end
        if (cmpl_done) begin
          if (cmpl_exp.size() == 0) begin
            fail("completion done without a record");
          end else begin
            cmpl_exp_t c;
            c = cmpl_exp.pop_front();
            cmpl_dones++;
            if (cmpl_err != c.err) begin
              fail($sformatf("completion at %h err %0d want %0d", c.addr, cmpl_err, c.err));
            end
            if (job_got[c.job] != job_need[c.job]) begin
              fail($sformatf("completion at %h done with %0d of %0d bytes written", c.addr,
                             job_got[c.job], job_need[c.job]));
            end
            job_state[c.job] = 2;
            jobs_verified++;
          end
        end

        // a job whose slot is no longer pending is completely written
        for (int i = open_jobs.size() - 1; i >= 0; i--) begin
          int j;
          j = open_jobs[i];
          if (job_state[j] == 2) begin
            open_jobs.delete(i);
          end else if (job_state[j] == 1 && job_stream[j] != WrCmpl &&
                       now >= job_done_cycle[j] + 3 && !wr_pending[job_slot[j][3:0]]) begin
            if (job_got[j] != job_need[j]) begin
              fail($sformatf("job %0d slot %0d not pending with %0d of %0d bytes written", j,
                             job_slot[j], job_got[j], job_need[j]));
            end
            job_state[j] = 2;
            jobs_verified++;
            open_jobs.delete(i);
          end
        end
      end

      // a saved set counts as pending from its command until its bytes are written and
      // acknowledged, except that a burst reported by the bus timeout no longer counts
      if (wr_cmd_valid[WrSnap] && !snap_pending) begin
        fail("saved-set command offered while snap_pending is low");
      end
      foreach (open_jobs[i]) begin
        int j;
        j = open_jobs[i];
        if (job_stream[j] == WrSnap && job_state[j] <= 1 && job_got[j] < job_need[j] &&
            !snap_pending && !drain) begin
          fail($sformatf("saved set of slot %0d not written while snap_pending is low",
                         job_slot[j]));
        end
      end

      // error reports, charged to the slot of the burst
      for (int w = 0; w < 2; w++) begin
        slp_bus_err_t report;
        logic [AxiIdW-1:0] id;
        int q;
        report = (w == 1) ? bus_err.wr : bus_err.rd;
        if (report.valid) begin
          bus_errs_seen++;
          if (w == 1 && report.stream == 2'(WrSnap)) begin
            snap_errs++;
          end
          id = stream_id(w == 1, int'(report.stream));
          q = (w == 1 ? 16 : 0) + int'(id);
          if (exp_err[q].size() == 0) begin
            fail($sformatf("bus error write %0d stream %0d without an error response", w,
                           report.stream));
          end else begin
            addr_t a;
            logic [SlotW-1:0] want;
            a = exp_err[q].pop_front();
            want = (w == 1) ? wr_slot_of[report.stream][a>>4] : rd_slot_of[report.stream][a>>4];
            if (report.slot != want) begin
              fail($sformatf("bus error at %h slot %0d want %0d", a, report.slot, want));
            end
          end
        end
      end
      if (bus_err.rd.valid && bus_err.wr.valid) begin
        both_errs_seen++;
      end

      if (timeout) begin
        pulses.push_back('{slot: timeout_slot, cycle: now});
        if (!timeout_allowed) begin
          fail($sformatf("unexpected timeout, slot %0d", timeout_slot));
        end
      end
    end
  end

  // consumers
  always @(posedge clk_i) begin
    for (int s = 0; s < RdStreams; s++) begin
      rd_ready[s] <= chance(rd_ready_pct);
    end
  end

  // drivers
  addr_t next_free[2][RdStreams+WrStreams];
  int unsigned wr_slot_turn[WrStreams];

  function automatic addr_t next_addr(bit write, int idx, addr_t base, int unsigned len,
                                      int unsigned align);
    addr_t a;
    int k;
    k = (write ? RdStreams : 0) + idx;
    a = (next_free[hang_mode][k] + addr_t'(urange(16, 80)) + addr_t'(align - 1)) &
        ~addr_t'(align - 1);
    if (a < base || a + len + 64 > base + (hang_mode ? RegionSize / 16 : RegionSize)) begin
      a = base;
    end
    next_free[hang_mode][k] = ((a + len + 15) & ~addr_t'(15)) + 16;
    return a;
  endfunction

  function automatic slp_stream_cmd_t make_rd_cmd(int s);
    slp_stream_cmd_t c;
    int unsigned len;
    int unsigned align;
    addr_t a;
    case (s)
      RdDesc: begin
        len = chance(80) ? 64 : urange(1, 200);
        align = 16;
      end
      RdTable: begin
        len = chance(50) ? 512 : urange(1, 600);
        align = 16;
      end
      RdSlice: begin
        len = chance(20) ? urange(1, 40) : urange(40, 1500);
        align = 1;
      end
      default: begin
        len = 16 * urange(1, 80);
        align = chance(50) ? 16 : 1;
      end
    endcase
    if (chance(5)) begin
      len = 0;
    end
    if (hang_mode) begin
      a = next_addr(1'b0, s, HangBase + RegionSize / 8 * s, len, align);
    end else begin
      a = next_addr(1'b0, s, RdRegionBase + RegionSize * s, len, align);
    end
    a = a + (align == 1 ? addr_t'(urange(0, 15)) : 0);
    c.addr = AddrW'(a);
    c.len = len;
    c.slot = chance(10) ? SlotNone : SlotW'(urange(0, 15));
    return c;
  endfunction

  // drivers change their signals one step after the rising edge
  task automatic tick();
    @(posedge clk_i);
    #1;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) tick();
  endtask

  // as the job sequencer does before it writes a completion
  task automatic wait_written(logic [SlotW-1:0] slot);
    int unsigned n;
    n = 0;
    wait_cycles(3);
    while (wr_pending[slot[3:0]] && !kill && n < 5000) begin
      tick();
      n++;
    end
    if (n == 5000) begin
      fail($sformatf("writes of slot %0d still pending after its job ended", slot));
    end
  endtask

  task automatic rd_driver(int s);
    drivers++;
    while (!stop && !kill) begin
      rd_cmd[s] = make_rd_cmd(s);
      rd_cmd_valid[s] = 1'b1;
      do tick(); while (!rd_cmd_hs[s] && !kill);
      rd_cmd_valid[s] = 1'b0;
      wait_cycles(urange(0, gap_max * 8));
    end
    rd_cmd_valid[s] = 1'b0;
    drivers--;
  endtask

  // saved sets share slots 0 to 3 with the record stream, as the running job takes them
  function automatic logic [SlotW-1:0] next_wr_slot(int w);
    wr_slot_turn[w] = (wr_slot_turn[w] + 1) % 5;
    if (w == WrSnap) begin
      return SlotW'((15 + int'(wr_slot_turn[w])) % 16);
    end
    return SlotW'(5 * w + int'(wr_slot_turn[w]));
  endfunction

  task automatic send_wr_cmd(int w, addr_t a, int unsigned len, logic [SlotW-1:0] slot);
    slp_stream_cmd_t c;
    c.addr = AddrW'(a);
    c.len = len;
    c.slot = slot;
    wr_cmd[w] = c;
    wr_cmd_valid[w] = 1'b1;
    do tick(); while (!wr_cmd_hs[w] && !kill);
    wr_cmd_valid[w] = 1'b0;
  endtask

  task automatic rec_driver();
    drivers++;
    while (!stop && !kill) begin
      int unsigned blocks[$];
      int unsigned need;
      int unsigned cap;
      int unsigned cut_at;
      int unsigned sent;
      addr_t a;
      logic [SlotW-1:0] slot;
      blocks.delete();
      need = 0;
      repeat (urange(1, big_blocks ? 4 : 10)) begin
        int unsigned n;
        case (urange(0, 9))
          0, 1: n = 0;
          2, 3, 4, 5: n = urange(1, 4);
          6, 7, 8: n = urange(5, 63);
          default: n = 64;
        endcase
        if (big_blocks && chance(60)) begin
          n = 64;
        end
        blocks.push_back(n);
        need += 16 + 32 * n;
      end
      cap = need + 16 * urange(0, 4);
      if (chance(15)) begin
        cap = urange(0, need);
      end
      cut_at = chance(10) ? urange(0, need / 16) : 32'hFFFF_FFFF;
      a = next_addr(1'b1, WrRecord, hang_mode ? HangBase + 40'h80_0000 :
                        WrRegionBase + RegionSize * WrRecord, need, 16);
      slot = next_wr_slot(WrRecord);
      send_wr_cmd(WrRecord, a, cap, slot);
      sent = 0;
      foreach (blocks[b]) begin
        for (int unsigned i = 0; i <= 2 * blocks[b] && !kill && sent < cut_at; i++) begin
          slp_rec_beat_t beat;
          for (int k = 0; k < 4; k++) begin
            beat.data[32*k+:32] = rnd();
          end
          beat.hdr = (i == 2 * blocks[b]);
          rec_beat = beat;
          rec_valid = 1'b1;
          do tick(); while (!rec_hs && !kill);
          rec_valid = 1'b0;
          sent++;
          if (chance(30)) begin
            wait_cycles(urange(1, gap_max));
          end
        end
      end
      if (kill) begin
        break;
      end
      wait_cycles(urange(0, 4));
      rec_end = 1'b1;
      tick();
      rec_end = 1'b0;
      wait_cycles(urange(5, 5 + gap_max * 4));
      if (chance(25)) begin
        wait_written(slot);
      end
    end
    rec_valid = 1'b0;
    rec_end = 1'b0;
    drivers--;
  endtask

  task automatic slice_driver();
    drivers++;
    while (!stop && !kill) begin
      int unsigned total;
      int unsigned left;
      addr_t a;
      logic [SlotW-1:0] slot;
      total = chance(10) ? 0 : (chance(30) ? urange(1, 40) : urange(40, 1200));
      a = next_addr(1'b1, WrSlice, hang_mode ? HangBase + 40'h90_0000 :
                        WrRegionBase + RegionSize * WrSlice, total, 1) + addr_t'(urange(0, 15));
      slot = next_wr_slot(WrSlice);
      send_wr_cmd(WrSlice, a, total + 100, slot);
      left = total;
      while (!kill) begin
        slp_byte_beat_t beat;
        int unsigned n;
        n = chance(70) ? 16 : urange(0, 16);
        if (n > left) begin
          n = left;
        end
        for (int k = 0; k < 4; k++) begin
          beat.data[32*k+:32] = rnd();
        end
        beat.count = 5'(n);
        left -= n;
        beat.last = (left == 0) && !(n != 0 && chance(10));
        byte_beat = beat;
        byte_valid = 1'b1;
        do tick(); while (!byte_hs && !kill);
        byte_valid = 1'b0;
        if (beat.last) begin
          break;
        end
        if (chance(25)) begin
          wait_cycles(urange(1, gap_max));
        end
      end
      if (!kill && chance(25)) begin
        wait_written(slot);
      end
      wait_cycles(urange(0, gap_max * 4));
    end
    byte_valid = 1'b0;
    drivers--;
  endtask

  task automatic cmpl_driver();
    drivers++;
    while (!stop && !kill) begin
      addr_t a;
      slp_cmpl_t c;
      logic [2*AxiDataW-1:0] bits;
      a = next_addr(1'b1, WrCmpl, hang_mode ? HangBase + 40'hA0_0000 :
                        WrRegionBase + RegionSize * WrCmpl, 32, 32);
      send_wr_cmd(WrCmpl, a + addr_t'(urange(0, 1) * 7), 0, next_wr_slot(WrCmpl));
      for (int k = 0; k < 8; k++) begin
        bits[32*k+:32] = rnd();
      end
      c = bits;
      wait_cycles(urange(0, 3));
      cmpl = c;
      cmpl_valid = 1'b1;
      do tick(); while (!cmpl_hs && !kill);
      cmpl_valid = 1'b0;
      wait_cycles(urange(0, gap_max * 10));
    end
    cmpl_valid = 1'b0;
    drivers--;
  endtask

  // a saved set as the context store hands it over: the command in a cycle with room, then
  // 32 beats on consecutive cycles, which a started copy always completes
  task automatic send_set(addr_t a, logic [SlotW-1:0] slot, int unsigned delay);
    slp_stream_cmd_t c;
    c.addr = AddrW'(a);
    c.len = SnapBytes;
    c.slot = slot;
    wr_cmd[WrSnap] = c;
    wr_cmd_valid[WrSnap] = 1'b1;
    do tick(); while (!wr_cmd_hs[WrSnap] && !kill);
    wr_cmd_valid[WrSnap] = 1'b0;
    if (!wr_cmd_hs[WrSnap]) begin
      return;
    end
    wait_cycles(delay);
    for (int unsigned i = 0; i < SnapBeats && rst_ni; i++) begin
      slp_snap_beat_t beat;
      for (int k = 0; k < 4; k++) begin
        beat.data[32*k+:32] = rnd();
      end
      beat.last = (i == SnapBeats - 1);
      snap_beat = beat;
      snap_valid = 1'b1;
      do tick(); while (!snap_hs && rst_ni);
    end
    snap_valid = 1'b0;
  endtask

  task automatic snap_driver();
    drivers++;
    while (!stop && !kill) begin
      addr_t a;
      while (!snap_room && !stop && !kill) begin
        tick();
      end
      if (stop || kill) begin
        break;
      end
      a = next_addr(1'b1, WrSnap, hang_mode ? HangBase + 40'hB0_0000 :
                        WrRegionBase + RegionSize * WrSnap, SnapBytes, SnapBytes);
      send_set(a, next_wr_slot(WrSnap), urange(0, 3));
      if (chance(50)) begin
        wait_cycles(urange(0, gap_max * 20));
      end
    end
    wr_cmd_valid[WrSnap] = 1'b0;
    snap_valid = 1'b0;
    drivers--;
  endtask

  task automatic cancel_driver();
    drivers++;
    while (!stop && !kill) begin
      int s;
      wait_cycles(urange(10, 150));
      s = int'(urange(0, RdStreams - 1));
      if (rd_exp[s].size() != 0 && chance(80)) begin
        rd_cancel_slot = rd_exp[s][urange(0, rd_exp[s].size() - 1)].slot;
      end else begin
        rd_cancel_slot = chance(10) ? SlotNone : SlotW'(urange(0, 15));
      end
      rd_cancel = '0;
      rd_cancel[s] = 1'b1;
      if (chance(20)) begin
        rd_cancel[urange(0, RdStreams-1)] = 1'b1;
      end
      tick();
      rd_cancel = '0;
    end
    rd_cancel = '0;
    drivers--;
  endtask

  task automatic start_drivers();
    tick();
    stop = 1'b0;
    for (int s = 0; s < RdStreams; s++) begin
      automatic int stream = s;
      fork
        rd_driver(stream);
      join_none
    end
    fork
      rec_driver();
      slice_driver();
      cmpl_driver();
      snap_driver();
    join_none
    if (cancel_on) begin
      fork
        cancel_driver();
      join_none
    end
    #1;
  endtask

  task automatic stop_drivers();
    stop = 1'b1;
    wait (drivers == 0);
    stop = 1'b0;
  endtask

  function automatic bit all_settled();
    if (!idle) begin
      return 1'b0;
    end
    for (int s = 0; s < RdStreams; s++) begin
      if (rd_exp[s].size() != 0) begin
        return 1'b0;
      end
    end
    if (open_jobs.size() != 0) begin
      return 1'b0;
    end
    return (cmpl_exp.size() == 0);
  endfunction

  // wait until every packet, write and report of the phase is done
  task automatic settle(string phase);
    int unsigned n;
    n = 0;
    // a record job stays open until its next command, so close it
    if (rec_m.active && job_state[rec_m.job] == 0) begin
      job_state[rec_m.job] = 1;
      job_done_cycle[rec_m.job] = u_mem.cycle;
    end
    while (!all_settled() && n < 20000) begin
      @(posedge clk_i);
      n++;
    end
    wait_cycles(5);
    if (!all_settled()) begin
      fail($sformatf("%s: not settled (idle %0d)", phase, idle));
      for (int s = 0; s < RdStreams; s++) begin
        if (rd_exp[s].size() != 0) begin
          $display("  stream %0d: %0d packets owed", s, rd_exp[s].size());
        end
      end
    end
    for (int i = 0; i < 32; i++) begin
      if (exp_err[i].size() != 0) begin
        fail($sformatf("%s: %0d error responses of ID %0d not reported", phase, exp_err[i].size(),
                       i % 16));
        exp_err[i].delete();
      end
    end
    if (wr_pending != '0) begin
      fail($sformatf("%s: writes pending %h when idle", phase, wr_pending));
    end
    if (snap_pending) begin
      fail($sformatf("%s: saved-set writes pending when idle", phase));
    end
  endtask

  task automatic pin_reset(int unsigned cycles);
    #2;
    rst_ni = 1'b0;
    wait_cycles(cycles);
    #2;
    rst_ni = 1'b1;
  endtask

  task automatic mem_profile(int unsigned lat_min, int unsigned lat_max, int unsigned long_pct,
                             int unsigned long_lat, int unsigned pct);
    u_mem.lat_min = lat_min;
    u_mem.lat_max = lat_max;
    u_mem.long_pct = long_pct;
    u_mem.long_lat = long_lat;
    u_mem.ar_pct = pct;
    u_mem.aw_pct = pct;
    u_mem.w_pct = pct;
    u_mem.r_pct = pct;
    u_mem.b_pct = pct;
  endtask

  task automatic random_phase(string name, int unsigned cycles);
    longint unsigned start;
    int unsigned jobs_before;
    start = u_mem.cycle;
    jobs_before = jobs_verified;
    start_drivers();
    wait_cycles(cycles);
    stop_drivers();
    settle(name);
    $display("%s: %0d cycles, packets %0d/%0d/%0d/%0d, write jobs %0d, read bursts %0d",
             name, u_mem.cycle - start, packets[0], packets[1], packets[2], packets[3],
             jobs_verified - jobs_before, u_mem.rd_bursts);
  endtask

  // direct read for the bandwidth check
  task automatic send_rd(int s, addr_t a, int unsigned len, logic [SlotW-1:0] slot);
    slp_stream_cmd_t c;
    c.addr = AddrW'(a);
    c.len = len;
    c.slot = slot;
    rd_cmd[s] = c;
    rd_cmd_valid[s] = 1'b1;
    do tick(); while (!rd_cmd_hs[s]);
    rd_cmd_valid[s] = 1'b0;
  endtask

  task automatic bandwidth_phase();
    longint unsigned start;
    longint unsigned cycles;
    mem_profile(100, 100, 0, 100, 100);
    rd_ready_pct = 100;
    u_mem.id_out_max[IdSliceRd] = 0;
    u_mem.id_out_max[IdRecordRd] = 0;
    tick();
    start = u_mem.cycle;
    fork
      send_rd(RdSlice, RdRegionBase + RegionSize * RdSlice, 4096, 5'd1);
      send_rd(RdRecord, RdRegionBase + RegionSize * RdRecord, 4096, 5'd2);
    join
    while (rd_exp[RdSlice].size() != 0 || rd_exp[RdRecord].size() != 0) begin
      @(posedge clk_i);
    end
    cycles = u_mem.cycle - start;
    $display("bandwidth: 2 x 256 beats in %0d cycles at latency 100, bursts in flight %0d/%0d",
             cycles, u_mem.id_out_max[IdSliceRd], u_mem.id_out_max[IdRecordRd]);
    if (u_mem.id_out_max[IdSliceRd] < 3 || u_mem.id_out_max[IdRecordRd] < 3) begin
      fail("slice or record stream kept fewer than three bursts in flight");
    end
    settle("bandwidth");
  endtask

  // eight bursts in flight: reads with the consumer stalled, so that the buffer credit alone
  // must cover them, and writes behind slow B responses
  task automatic inflight_phase();
    addr_t a;
    logic [SlotW-1:0] slot;
    int unsigned n;
    mem_profile(100, 100, 0, 100, 100);
    foreach (InflightRdStreams[i]) begin
      int s;
      s = InflightRdStreams[i];
      rd_ready_pct = 0;
      wait_cycles(3);
      u_mem.rd_out_max = 0;
      send_rd(s, RdRegionBase + RegionSize * s, 4096, 5'd3);
      wait_cycles(150);
      $display("in flight: stream %0d, %0d read bursts", s, u_mem.rd_out_max);
      if (u_mem.rd_out_max != ReadBurstsMax) begin
        fail($sformatf(
             "stream %0d: %0d read bursts in flight, %0d expected",
             s,
             u_mem.rd_out_max,
             ReadBurstsMax
             ));
      end
      rd_ready_pct = 100;
      n = 0;
      while (rd_exp[s].size() != 0 && n < 5000) begin
        tick();
        n++;
      end
    end
    settle("in flight reads");

    mem_profile(400, 400, 0, 400, 100);
    wait_cycles(3);
    u_mem.wr_out_max = 0;
    a = next_addr(1'b1, WrSlice, WrRegionBase + RegionSize * WrSlice, InflightBytes, 16);
    send_wr_cmd(WrSlice, a, InflightBytes + 100, next_wr_slot(WrSlice));
    for (int unsigned i = 0; i < InflightBytes / 16; i++) begin
      slp_byte_beat_t beat;
      for (int k = 0; k < 4; k++) begin
        beat.data[32*k+:32] = rnd();
      end
      beat.count = 5'd16;
      beat.last  = (i == InflightBytes / 16 - 1);
      byte_beat  = beat;
      byte_valid = 1'b1;
      do tick(); while (!byte_hs);
      byte_valid = 1'b0;
    end
    settle("in flight slice writes");
    $display("in flight: slice stream, %0d write bursts", u_mem.wr_out_max);
    if (u_mem.wr_out_max != WriteBurstsMax) begin
      fail(
          $sformatf(
          "slice stream: %0d write bursts in flight, %0d expected", u_mem.wr_out_max, WriteBurstsMax
          ));
    end

    u_mem.wr_out_max = 0;
    a = next_addr(1'b1, WrRecord, WrRegionBase + RegionSize * WrRecord, 16 + 32 * 64, 16);
    slot = next_wr_slot(WrRecord);
    send_wr_cmd(WrRecord, a, 16 + 32 * 64, slot);
    for (int unsigned i = 0; i <= 2 * 64; i++) begin
      slp_rec_beat_t beat;
      for (int k = 0; k < 4; k++) begin
        beat.data[32*k+:32] = rnd();
      end
      beat.hdr  = (i == 2 * 64);
      rec_beat  = beat;
      rec_valid = 1'b1;
      do tick(); while (!rec_hs);
      rec_valid = 1'b0;
    end
    rec_end = 1'b1;
    tick();
    rec_end = 1'b0;
    wait_written(slot);
    settle("in flight record writes");
    $display("in flight: record stream, %0d write bursts", u_mem.wr_out_max);
    if (u_mem.wr_out_max != WriteBurstsMax) begin
      fail($sformatf(
           "record stream: %0d write bursts in flight, %0d expected",
           u_mem.wr_out_max,
           WriteBurstsMax
           ));
    end
    rd_ready_pct = 70;
  endtask

  // saved sets: two bursts per set, an error charged to its slot, sets back to back, and a
  // drain with one burst of a set issued
  task automatic snap_phase();
    localparam int unsigned BackToBack = 4;
    addr_t a;
    logic [SlotW-1:0] slot;
    int unsigned n;
    int unsigned errs_before;
    int unsigned gap_most;
    mem_profile(2, 40, 0, 100, 100);
    wait_cycles(3);

    snap_aws.delete();
    a = next_addr(1'b1, WrSnap, WrRegionBase + RegionSize * WrSnap, SnapBytes, SnapBytes);
    send_set(a, 5'd15, 0);
    settle("saved set");
    if (snap_aws.size() != 2) begin
      fail($sformatf("saved set written in %0d bursts", snap_aws.size()));
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (snap_aws[i].addr != a + addr_t'(256 * i) || snap_aws[i].len != 15) begin
          fail($sformatf("saved-set burst %0d at %h of %0d beats", i, snap_aws[i].addr,
                         snap_aws[i].len + 1));
        end
      end
    end

    u_mem.err_enable = 1'b1;
    do begin
      a = next_addr(1'b1, WrSnap, WrRegionBase + RegionSize * WrSnap, SnapBytes, SnapBytes);
    end while (err_resp(a, 1'b1, 1'b1) == 2'b00);
    errs_before = snap_errs;
    slot = 5'd2;
    send_set(a, slot, 1);
    wait_written(slot);
    settle("saved set with errors");
    if (snap_errs != errs_before + 2) begin
      fail($sformatf("%0d saved-set errors reported, 2 expected", snap_errs - errs_before));
    end
    u_mem.err_enable = 1'b0;

    gap_most = 0;
    snap_last_cycle = 0;
    repeat (BackToBack) begin
      n = 0;
      while (!snap_room) begin
        tick();
        n++;
      end
      if (snap_last_cycle != 0 && u_mem.cycle - snap_last_cycle > gap_most) begin
        gap_most = int'(u_mem.cycle - snap_last_cycle);
      end
      a = next_addr(1'b1, WrSnap, WrRegionBase + RegionSize * WrSnap, SnapBytes, SnapBytes);
      send_set(a, next_wr_slot(WrSnap), 0);
    end
    settle("saved sets back to back");
    $display("saved sets: room again at most %0d cycles after the last beat of a set", gap_most);
    if (gap_most > SnapRoomCycles) begin
      fail($sformatf("saved-set room %0d cycles after the last beat, at most %0d allowed",
                     gap_most, SnapRoomCycles));
    end

    u_mem.aw_pct = 0;
    a = next_addr(1'b1, WrSnap, WrRegionBase + RegionSize * WrSnap, SnapBytes, SnapBytes);
    send_set(a, next_wr_slot(WrSnap), 0);
    wait_cycles(5);
    if (!axi_awvalid || addr_t'(axi_awaddr) != a) begin
      fail("first saved-set burst not waiting on AW");
    end
    drain <= 1'b1;
    drain_start = u_mem.cycle + 1;
    @(posedge clk_i);
    clear_streams();
    wait_cycles(3);
    u_mem.aw_pct = 100;
    n = 0;
    while (!idle && n < 2000) begin
      tick();
      n++;
    end
    if (!idle || snap_pending) begin
      fail("drain with a saved set half issued did not reach idle");
    end
    for (int unsigned i = 0; i < SnapBytes; i++) begin
      if (written.exists(a + i) != (i < SnapBytes / 2)) begin
        fail($sformatf("drain: saved-set byte %0d %s", i,
                       (i < SnapBytes / 2) ? "of the issued burst not written" :
                                              "of the discarded burst written"));
        break;
      end
    end
    wait_cycles(3);
    drain <= 1'b0;
    @(posedge clk_i);
    clear_streams();
    wait_cycles(2);
    a = next_addr(1'b1, WrSnap, WrRegionBase + RegionSize * WrSnap, SnapBytes, SnapBytes);
    send_set(a, next_wr_slot(WrSnap), 0);
    settle("saved set after drain");

    // a set that is never answered stops counting as pending at its timeouts
    pulses.delete();
    bus_timeout = 300;
    timeout_allowed = 1'b1;
    slot = 5'd3;
    hang_mode = 1'b1;
    a = next_addr(1'b1, WrSnap, HangBase + 40'hB0_0000, SnapBytes, SnapBytes);
    hang_mode = 1'b0;
    send_set(a, slot, 0);
    wait_cycles(300 + 100);
    if (pulses.size() != 2 || pulses[0].slot != slot || pulses[1].slot != slot) begin
      fail($sformatf("%0d timeouts for the saved set that is never answered", pulses.size()));
    end
    if (snap_pending || idle) begin
      fail($sformatf("saved set timed out: snap_pending %0d idle %0d", snap_pending, idle));
    end
    pulses.delete();
    pin_reset(3);
    clear_streams();
    timeout_allowed = 1'b0;
    bus_timeout = 3000;
    mem_profile(2, 40, 10, 100, 70);
    wait_cycles(3);
  endtask

  task automatic drain_phase();
    int unsigned n;
    start_drivers();
    wait_cycles(urange(300, 2000));
    kill = 1'b1;
    drain <= 1'b1;
    drain_start = u_mem.cycle + 1;
    @(posedge clk_i);
    clear_streams();
    wait (drivers == 0);
    kill = 1'b0;
    n = 0;
    while (!idle && n < 10000) begin
      @(posedge clk_i);
      n++;
    end
    if (!idle) begin
      fail("drain did not reach idle");
    end else begin
      open_txn_t open[$];
      u_mem.open_txns(open);
      if (open.size() != 0) begin
        fail($sformatf("idle with %0d transactions open", open.size()));
      end
      $display("drain: idle after %0d cycles", n);
    end
    wait_cycles(3);
    drain <= 1'b0;
    @(posedge clk_i);
    clear_streams();
    first_commands();
  endtask

  // the drain leaves every stream empty, so commands offered in the first cycle after it
  // ends are taken at once
  task automatic first_commands();
    slp_stream_cmd_t c;
    #1;
    for (int s = 0; s < RdStreams; s++) begin
      rd_cmd[s] = make_rd_cmd(s);
      rd_cmd_valid[s] = 1'b1;
    end
    c.addr = AddrW'(next_addr(1'b1, WrRecord, WrRegionBase + RegionSize * WrRecord, 16, 16));
    c.len = 32'd16;
    c.slot = next_wr_slot(WrRecord);
    wr_cmd[WrRecord] = c;
    wr_cmd_valid[WrRecord] = 1'b1;
    tick();
    for (int s = 0; s < RdStreams; s++) begin
      if (!rd_cmd_hs[s]) begin
        fail($sformatf("stream %0d: read command not taken in the first cycle after a drain", s));
      end
    end
    if (!wr_cmd_hs[WrRecord]) begin
      fail("record command not taken in the first cycle after a drain");
    end
    while (rd_cmd_valid != '0 || wr_cmd_valid[WrRecord]) begin
      rd_cmd_valid = rd_cmd_valid & ~rd_cmd_hs;
      if (wr_cmd_hs[WrRecord]) begin
        wr_cmd_valid[WrRecord] = 1'b0;
      end
      if (rd_cmd_valid != '0 || wr_cmd_valid[WrRecord]) begin
        tick();
      end
    end
  endtask

  // with record and slice bursts all waiting behind a stalled AW channel, the round-robin
  // arbiter must alternate between the two streams until one runs out
  task automatic aw_order_phase();
    localparam int unsigned RecBursts = 4;
    localparam int unsigned SliceBursts = 3;
    int unsigned n;
    int unsigned left_rec;
    int unsigned left_slice;
    addr_t a;
    mem_profile(2, 40, 0, 100, 100);
    u_mem.aw_pct = 0;
    wait_cycles(3);

    // header-only blocks, one single-beat burst each
    a = next_addr(1'b1, WrRecord, WrRegionBase + RegionSize * WrRecord, 16 * RecBursts, 16);
    send_wr_cmd(WrRecord, a, 16 * RecBursts, next_wr_slot(WrRecord));
    repeat (RecBursts) begin
      slp_rec_beat_t beat;
      for (int k = 0; k < 4; k++) begin
        beat.data[32*k+:32] = rnd();
      end
      beat.hdr = 1'b1;
      rec_beat = beat;
      rec_valid = 1'b1;
      do tick(); while (!rec_hs);
      rec_valid = 1'b0;
    end

    // one full beat per slice packet, one burst each
    repeat (SliceBursts) begin
      slp_byte_beat_t beat;
      a = next_addr(1'b1, WrSlice, WrRegionBase + RegionSize * WrSlice, 16, 16);
      send_wr_cmd(WrSlice, a, 116, next_wr_slot(WrSlice));
      for (int k = 0; k < 4; k++) begin
        beat.data[32*k+:32] = rnd();
      end
      beat.count = 5'd16;
      beat.last = 1'b1;
      byte_beat = beat;
      byte_valid = 1'b1;
      do tick(); while (!byte_hs);
      byte_valid = 1'b0;
    end

    wait_cycles(20);
    aw_order.delete();
    aw_watch = 1'b1;
    u_mem.aw_pct = 100;
    n = 0;
    while (aw_order.size() < RecBursts + SliceBursts && n < 1000) begin
      tick();
      n++;
    end
    aw_watch = 1'b0;
    if (aw_order.size() != RecBursts + SliceBursts) begin
      fail($sformatf("aw order: %0d of %0d bursts issued", aw_order.size(),
                     RecBursts + SliceBursts));
    end else begin
      left_rec = RecBursts;
      left_slice = SliceBursts;
      foreach (aw_order[i]) begin
        if (i > 0 && aw_order[i] == aw_order[i-1] &&
            ((aw_order[i] == IdRecordWr) ? left_slice : left_rec) != 0) begin
          fail($sformatf("aw order: ID %0d granted twice in a row while the other stream waited",
                         aw_order[i]));
        end
        if (aw_order[i] == IdRecordWr) begin
          left_rec--;
        end else begin
          left_slice--;
        end
      end
    end
    mem_profile(2, 40, 10, 100, 70);
    settle("aw order");
    $display("aw order: %p", aw_order);
  endtask

  // Slice packets of 32 full beats and a 10-byte tail held back by 0 to 24 cycles. In some
  // of them the tail goes into the RAM behind a read in flight while the burst before it is
  // sent, and its one-beat burst heads the W order before the beat reaches the output.
  task automatic slice_tail_phase();
    localparam int unsigned FullBeats = 32;
    localparam int unsigned TailBytes = 10;
    localparam int unsigned GapMax = 24;
    addr_t a;
    logic [SlotW-1:0] slot;
    mem_profile(2, 2, 0, 2, 100);
    wait_cycles(3);
    tail_waits = 0;
    tail_watch = 1'b1;
    for (int unsigned gap = 0; gap <= GapMax; gap++) begin
      a = next_addr(1'b1, WrSlice, WrRegionBase + RegionSize * WrSlice,
                    16 * FullBeats + TailBytes, 16);
      slot = next_wr_slot(WrSlice);
      send_wr_cmd(WrSlice, a, 16 * FullBeats + TailBytes + 100, slot);
      for (int unsigned i = 0; i <= FullBeats; i++) begin
        slp_byte_beat_t beat;
        if (i == FullBeats) begin
          wait_cycles(gap);
        end
        for (int k = 0; k < 4; k++) begin
          beat.data[32*k+:32] = rnd();
        end
        beat.count = (i == FullBeats) ? 5'(TailBytes) : 5'd16;
        beat.last = (i == FullBeats);
        byte_beat = beat;
        byte_valid = 1'b1;
        do tick(); while (!byte_hs);
        byte_valid = 1'b0;
      end
      wait_written(slot);
    end
    settle("slice tail");
    tail_watch = 1'b0;
    $display("slice tail: %0d cycles with a slice burst heading W and its buffer output empty",
             tail_waits);
    if (tail_waits == 0) begin
      fail("slice tail: the buffer output was never empty under a waiting slice burst");
    end
    mem_profile(2, 40, 10, 100, 70);
  endtask

  task automatic reset_phase();
    start_drivers();
    wait_cycles(urange(1500, 3000));
    kill = 1'b1;
    #2;
    rst_ni = 1'b0;
    wait (drivers == 0);
    kill = 1'b0;
    wait_cycles(3);
    // drivers present their first transfers while the reset is still asserted
    start_drivers();
    wait_cycles(2);
    #2;
    rst_ni = 1'b1;
  endtask

  // one transaction in each stream goes to the range that never answers
  task automatic hang_phase(int unsigned limit);
    open_txn_t open[$];
    int unsigned matched;
    pin_reset(4);
    clear_streams();
    pulses.delete();
    bus_timeout = limit;
    timeout_allowed = 1'b1;
    hang_mode = 1'b1;
    start_drivers();
    wait_cycles(200);
    kill = 1'b1;
    wait (drivers == 0);
    kill = 1'b0;
    wait_cycles(limit + 400);
    u_mem.open_txns(open);
    matched = 0;
    if (limit == 0) begin
      if (pulses.size() != 0) begin
        fail($sformatf("%0d timeouts with the check disabled", pulses.size()));
      end
    end else begin
      // each open transaction gets one pulse, in issue order per stream
      for (int write = 0; write <= 1; write++) begin
        for (int s = 0; s < (write ? WrStreams : RdStreams); s++) begin
          longint unsigned starts[$];
          logic [SlotW-1:0] slots[$];
          foreach (open[i]) begin
            if (int'(open[i].write) == write && id_stream(write != 0, open[i].id) == s) begin
              starts.push_back(open[i].valid_cycle);
              slots.push_back((write != 0) ? wr_slot_of[s][open[i].addr>>4] :
                                  rd_slot_of[s][open[i].addr>>4]);
            end
          end
          foreach (starts[i]) begin
            int hit;
            hit = -1;
            foreach (pulses[p]) begin
              if (hit < 0 && pulses[p].slot == slots[i] && pulses[p].cycle >= starts[i] + limit &&
                  pulses[p].cycle <= starts[i] + limit + 40) begin
                hit = p;
              end
            end
            if (hit < 0) begin
              fail($sformatf("no timeout for %s stream %0d slot %0d started at %0d",
                             (write != 0) ? "write" : "read", s, slots[i], starts[i]));
            end else begin
              pulses.delete(hit);
              matched++;
            end
          end
        end
      end
      if (pulses.size() != 0) begin
        fail($sformatf("%0d timeouts without an open transaction", pulses.size()));
      end
      if (open.size() == 0) begin
        fail("hang phase left nothing open");
      end
    end
    $display("hang (limit %0d): %0d open transactions, %0d timeouts matched", limit, open.size(),
             matched);

    // a drain cannot finish while transactions stay open
    drain <= 1'b1;
    drain_start = u_mem.cycle + 1;
    wait_cycles(limit + 300);
    if (idle) begin
      fail("idle while transactions are open");
    end
    pulses.delete();
    pin_reset(3);
    drain <= 1'b0;
    hang_mode = 1'b0;
    timeout_allowed = 1'b0;
    bus_timeout = 3000;
    wait_cycles(3);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_q = seed | 1;
      u_mem.rng = seed * 7 + 1;
    end
    for (int k = 0; k < RdStreams + WrStreams; k++) begin
      next_free[0][k] = 0;
      next_free[1][k] = 0;
    end
    for (int w = 0; w < WrStreams; w++) begin
      wr_slot_turn[w] = 0;
    end
    cmpl_cmd_m.job = -1;
    wait_cycles(4);
    #2;
    rst_ni = 1'b1;
    wait_cycles(3);

    bandwidth_phase();
    inflight_phase();
    snap_phase();

    mem_profile(2, 40, 10, 100, 70);
    rd_ready_pct = 70;
    u_mem.err_enable = 1'b1;
    random_phase("random", 25000);

    mem_profile(80, 120, 20, 200, 50);
    rd_ready_pct = 50;
    big_blocks = 1'b1;
    random_phase("slow", 20000);
    big_blocks = 1'b0;

    mem_profile(2, 40, 10, 100, 70);
    rd_ready_pct = 80;
    cancel_on = 1'b1;
    bus_timeout = 0;
    random_phase("cancel", 20000);
    cancel_on = 1'b0;
    bus_timeout = 3000;

    repeat (10) begin
      drain_phase();
    end
    random_phase("after drain", 4000);

    reset_phase();
    wait_cycles(6000);
    stop_drivers();
    settle("after reset");

    u_mem.err_enable = 1'b0;
    hang_phase(300);
    hang_phase(0);
    random_phase("after hang", 6000);
    aw_order_phase();
    slice_tail_phase();

    $display("packets %0d/%0d/%0d/%0d (%0d cut), write jobs verified %0d, completions %0d",
             packets[0], packets[1], packets[2], packets[3], cut_packets, jobs_verified,
             cmpl_dones);
    $display(
        "record overflows %0d, bus errors %0d (%0d cycles with a read and a write one), bursts %0d read %0d write",
        overflows_seen, bus_errs_seen, both_errs_seen, u_mem.rd_bursts, u_mem.wr_bursts);
    $display("header checks %0d, %0d of them not placed", hdr_checks, hdr_misfits);
    if (cut_packets == 0 || overflows_seen == 0 || bus_errs_seen == 0 || both_errs_seen == 0 ||
        hdr_checks == 0 || hdr_misfits == 0) begin
      fail("a checked case never occurred");
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
  end

  initial begin
    #20_000_000;
    $fatal(1, "FAIL: time limit");
  end

endmodule
