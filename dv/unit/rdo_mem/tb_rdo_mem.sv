module tb_rdo_mem;

  import slp_pkg::*;
  import slp_rdo_pkg::*;

  localparam int unsigned SetBytes = NumCtx;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [StateW-1:0] state_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
  } burst_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    longint unsigned cycle;
  } seen_t;

  // what one command must produce, fixed when it is taken
  typedef struct {
    slp_rdo_rsp_e kind;
    slp_rdo_err_e status;
    bit reads;
    bit writes;
    bit timed;
    addr_t addr;
    logic [7:0] image[SetBytes];
    longint unsigned accept_cycle;
    int unsigned ar_first;
    int unsigned aw_first;
    int unsigned b_before;
    int unsigned gen;
  } expect_t;

  localparam addr_t PoolBase = 40'h40_0000_0000;
  localparam int unsigned PoolSets = 12;
  localparam int unsigned TimeoutCycles = 300;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = !clk_i;

  logic tbl_load_i;
  addr_t table_base_i;
  logic [31:0] bus_timeout_i;
  logic tbl_done_o;
  logic tbl_error_o;
  logic loading_o;
  logic base_valid_o;
  logic bus_hang_o;
  slp_rdo_err_ev_t err_o;
  logic idle_o;
  slp_rdo_cmd_t cmd_i;
  logic cmd_valid_i;
  logic cmd_ready_o;
  logic mem_hold_o;
  slp_rdo_rsp_t mem_rsp_o;
  logic mem_rsp_valid_o;
  logic mem_rsp_ready_i;
  logic mem_rsp_pending_o;
  slp_rdo_base_beat_t base_wr_o;
  logic base_wr_valid_o;
  logic [SetBeatW-1:0] base_rd_index_o;
  logic [StatesPerBeat-1:0][StateW-1:0] base_rd_i;
  logic tbl_start_o;
  slp_rdo_tbl_beat_t tbl_beat_o;
  logic tbl_beat_valid_o;
  logic tbl_end_o;
  logic tbl_ok_o;
  logic tbl_busy_i;

  logic [AxiIdW-1:0] awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  slp_rdo_mem u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tbl_load_i       (tbl_load_i),
      .table_base_i     (table_base_i),
      .bus_timeout_i    (bus_timeout_i),
      .tbl_done_o       (tbl_done_o),
      .tbl_error_o      (tbl_error_o),
      .loading_o        (loading_o),
      .base_valid_o     (base_valid_o),
      .bus_hang_o       (bus_hang_o),
      .err_o            (err_o),
      .idle_o           (idle_o),
      .cmd_i            (cmd_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .mem_hold_o       (mem_hold_o),
      .mem_rsp_o        (mem_rsp_o),
      .mem_rsp_valid_o  (mem_rsp_valid_o),
      .mem_rsp_ready_i  (mem_rsp_ready_i),
      .mem_rsp_pending_o(mem_rsp_pending_o),
      .base_wr_o        (base_wr_o),
      .base_wr_valid_o  (base_wr_valid_o),
      .base_rd_index_o  (base_rd_index_o),
      .base_rd_i        (base_rd_i),
      .tbl_start_o      (tbl_start_o),
      .tbl_beat_o       (tbl_beat_o),
      .tbl_beat_valid_o (tbl_beat_valid_o),
      .tbl_end_o        (tbl_end_o),
      .tbl_ok_o         (tbl_ok_o),
      .tbl_busy_i       (tbl_busy_i),
      .axi_awid_o       (awid),
      .axi_awaddr_o     (awaddr),
      .axi_awlen_o      (awlen),
      .axi_awsize_o     (awsize),
      .axi_awburst_o    (awburst),
      .axi_awcache_o    (awcache),
      .axi_awprot_o     (awprot),
      .axi_awvalid_o    (awvalid),
      .axi_awready_i    (awready),
      .axi_wdata_o      (wdata),
      .axi_wstrb_o      (wstrb),
      .axi_wlast_o      (wlast),
      .axi_wvalid_o     (wvalid),
      .axi_wready_i     (wready),
      .axi_bid_i        (bid),
      .axi_bresp_i      (bresp),
      .axi_bvalid_i     (bvalid),
      .axi_bready_o     (bready),
      .axi_arid_o       (arid),
      .axi_araddr_o     (araddr),
      .axi_arlen_o      (arlen),
      .axi_arsize_o     (arsize),
      .axi_arburst_o    (arburst),
      .axi_arcache_o    (arcache),
      .axi_arprot_o     (arprot),
      .axi_arvalid_o    (arvalid),
      .axi_arready_i    (arready),
      .axi_rid_i        (rid),
      .axi_rdata_i      (rdata),
      .axi_rresp_i      (rresp),
      .axi_rlast_i      (rlast),
      .axi_rvalid_i     (rvalid),
      .axi_rready_o     (rready)
  );

  rdo_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  int errors = 0;
  int unsigned rng = 32'h1D87_2B41;
  longint unsigned cycle = 0;
  longint unsigned since_reset = 0;

  // the store the base beats go to, and the testbench's view of memory
  state_t base_model[NumCtx];
  logic [7:0] image[addr_t];
  bit set_known[addr_t];
  bit exp_base_valid = 1'b0;
  bit exp_hung = 1'b0;

  expect_t exp_q[$];
  seen_t ar_seen[$];
  seen_t aw_seen[$];
  longint unsigned b_seen[$];
  int unsigned beat_writes[SetBeats];
  int unsigned save_gen[addr_t];
  bit cur_read = 1'b0;
  bit cur_read_ok = 1'b0;
  logic [7:0] cur_image[SetBytes];
  int unsigned bus_saves = 0;
  int unsigned results = 0;
  int unsigned total_ar = 0;
  int unsigned total_aw = 0;
  int unsigned owed = 0;
  bit ar_open = 1'b0;
  bit aw_open = 1'b0;
  bit rsp_random = 1'b1;
  int unsigned busy_left = 0;
  int unsigned hold_cycles = 0;
  bit save_copying = 1'b0;
  longint unsigned last_accept = 0;

  // table load checks
  bit load_active = 1'b0;
  addr_t load_base;
  int unsigned load_next = 0;
  bit load_ended = 1'b0;
  bit load_exp_ok = 1'b0;
  bit load_busy_seen = 1'b0;
  int unsigned starts = 0;
  int unsigned dones = 0;
  int unsigned load_errors = 0;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned range(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL tb_rdo_mem");
      $finish;
    end
  endfunction

  function automatic logic [7:0] mem_byte(addr_t a);
    return image.exists(a) ? image[a] : u_mem.fill(a);
  endfunction

  // bursts of up to 16 beats that end at every 4 KB page
  function automatic void split(addr_t start, int unsigned beats, ref burst_t list[$]);
    addr_t a;
    int unsigned left;
    list.delete();
    a = start;
    left = beats;
    while (left != 0) begin
      int unsigned n;
      n = 16;
      if (left < n) n = left;
      if (256 - int'(a[11:4]) < n) n = 256 - int'(a[11:4]);
      list.push_back('{addr: a, beats: n});
      a = a + addr_t'(16 * n);
      left = left - n;
    end
  endfunction

  function automatic bit read_has_error(addr_t start, int unsigned beats);
    for (int i = 0; i < beats; i++) begin
      foreach (u_mem.rd_err_beats[j]) begin
        if (u_mem.rd_err_beats[j] == start + addr_t'(16 * i)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit write_has_error(addr_t burst);
    foreach (u_mem.wr_err_bursts[j]) begin
      if (u_mem.wr_err_bursts[j] == burst) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic addr_t pool_addr(int unsigned i);
    return PoolBase + addr_t'(i) * 40'h1_0200;
  endfunction

  // monitors
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      since_reset++;

      if (since_reset > 1 && (!rready || !bready)) fail("RREADY or BREADY low after reset");
      if (mem_rsp_pending_o != (owed != 0)) begin
        fail($sformatf("pending %0d with %0d results owed", mem_rsp_pending_o, owed));
      end

      // bursts as the manager presents them
      if (arvalid && !ar_open) begin
        ar_seen.push_back('{addr: araddr, beats: arlen + 1, cycle: cycle});
        total_ar++;
      end
      ar_open = arvalid && !arready;
      if (awvalid && !aw_open) begin
        aw_seen.push_back('{addr: awaddr, beats: awlen + 1, cycle: cycle});
        total_aw++;
        // each half only once its 16 beats can be in the buffer
        if (cycle < last_accept + 17 + 16 * awaddr[8]) begin
          fail($sformatf("AW of half %0d presented %0d cycles after the save was taken",
                         awaddr[8], cycle - last_accept));
        end
      end
      aw_open = awvalid && !awready;
      if (bvalid && bready) b_seen.push_back(cycle);

      // commands taken
      if (cmd_valid_i && cmd_ready_o) begin
        owed++;
        last_accept = cycle;
      end

      // the store
      if (base_wr_valid_o) begin
        if (!cur_read) fail("base write outside a setup");
        for (int i = 0; i < StatesPerBeat; i++) begin
          int unsigned c;
          c = StatesPerBeat * base_wr_o.index + i;
          base_model[c] = base_wr_o.states[i];
          if (base_wr_o.states[i] != cur_image[c][6:0]) begin
            fail($sformatf("base state %0d written %h, expected %h", c, base_wr_o.states[i],
                           cur_image[c][6:0]));
          end
        end
        beat_writes[base_wr_o.index]++;
      end

      // a read ends with the hold
      if (cur_read && !mem_hold_o) begin
        cur_read = 1'b0;
        if (base_valid_o != cur_read_ok) fail($sformatf("base valid %0d after a read", base_valid_o));
        for (int i = 0; i < SetBeats; i++) begin
          if (cur_read_ok && beat_writes[i] != 1) begin
            fail($sformatf("base beat %0d written %0d times", i, beat_writes[i]));
            break;
          end
        end
      end

      // save copy length
      if (save_copying) begin
        if (mem_hold_o) begin
          hold_cycles++;
        end else begin
          if (hold_cycles != SetBeats) fail($sformatf("save held for %0d cycles", hold_cycles));
          save_copying = 1'b0;
        end
      end

      // results
      if (mem_rsp_valid_o && mem_rsp_ready_i) begin
        owed--;
        check_result();
      end

      // table stream and the cost engine's row build
      if (tbl_start_o) begin
        starts++;
        if (!load_active) fail("table start without a load");
        load_next = RdoTableFirstBeat;
      end
      if (tbl_beat_valid_o) begin
        logic [AxiDataW-1:0] want;
        for (int i = 0; i < 16; i++) begin
          want[8*i+:8] = u_mem.fill(load_base + addr_t'(16 * tbl_beat_o.index + i));
        end
        if (!load_active || load_ended) fail("table beat outside a load");
        if (tbl_beat_o.index != 6'(load_next)) begin
          fail($sformatf("table beat %0d, expected %0d", tbl_beat_o.index, load_next));
        end
        if (tbl_beat_o.data != want) fail($sformatf("table beat %0d data", tbl_beat_o.index));
        load_next++;
      end
      if (busy_left != 0) begin
        busy_left--;
      end
      if (tbl_end_o) begin
        if (load_ended) fail("second table end");
        load_ended = 1'b1;
        if (tbl_ok_o != load_exp_ok) fail($sformatf("table end ok %0d", tbl_ok_o));
        if (tbl_ok_o && load_next != RdoTableLastBeat + 1) fail("table end before the last beat");
        busy_left = range(0, 12);
      end
      if (tbl_done_o || tbl_error_o) begin
        if (load_active && (!load_ended || busy_left != 0 || tbl_busy_i)) begin
          fail("table load reported before the rows were built");
        end
        if (tbl_done_o) dones++;
        if (tbl_error_o) load_errors++;
      end

      // error events follow their results
      if (err_o.valid && err_o.code == RdoOk) fail("error event with status RdoOk");
    end
  end

  // inputs change only at the falling edge
  always @(negedge clk_i) begin
    for (int i = 0; i < StatesPerBeat; i++) begin
      base_rd_i[i] = base_model[StatesPerBeat*base_rd_index_o+i];
    end
    tbl_busy_i = (busy_left != 0);
    mem_rsp_ready_i = rsp_random ? (rand32() % 4 != 0) : 1'b1;
  end

  // every result against its expectation
  logic last_err_due = 1'b0;
  slp_rdo_err_e last_err_code;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (last_err_due != err_o.valid || (last_err_due && err_o.code != last_err_code)) begin
        fail($sformatf("error event %0d %s, expected %0d %s", err_o.valid, err_o.code.name(),
                       last_err_due, last_err_code.name()));
      end
      last_err_due  <= mem_rsp_valid_o && mem_rsp_ready_i && mem_rsp_o.status != RdoOk;
      last_err_code <= mem_rsp_o.status;
    end else begin
      last_err_due <= 1'b0;
    end
  end

  function automatic void check_result();
    expect_t e;
    results++;
    if (exp_q.size() == 0) begin
      fail("result with none expected");
      return;
    end
    e = exp_q.pop_front();
    if (mem_rsp_o.kind != e.kind || mem_rsp_o.status != e.status) begin
      fail($sformatf("result %s %s, expected %s %s", mem_rsp_o.kind.name(),
                     mem_rsp_o.status.name(), e.kind.name(), e.status.name()));
    end
    if (mem_rsp_o.tag != 0 || mem_rsp_o.index != 0 || mem_rsp_o.rate != 0 ||
        mem_rsp_o.cost != 0 || mem_rsp_o.saturated || mem_rsp_o.committed) begin
      fail("result fields beyond kind and status are not 0");
    end

    // a read: its bursts, its order behind the saves and the base it left
    if (e.reads && e.status != RdoErrBusTimeout) begin
      burst_t want[$];
      split(e.addr, SetBeats, want);
      if (ar_seen.size() < e.ar_first + want.size()) begin
        fail("setup read bursts missing");
      end else begin
        foreach (want[i]) begin
          if (ar_seen[e.ar_first+i].addr != want[i].addr ||
              ar_seen[e.ar_first+i].beats != want[i].beats) begin
            fail($sformatf("setup burst %0d at %h of %0d beats, expected %h of %0d", i,
                           ar_seen[e.ar_first+i].addr, ar_seen[e.ar_first+i].beats,
                           want[i].addr, want[i].beats));
          end
        end
        if (e.b_before != 0 &&
            (b_seen.size() < e.b_before || b_seen[e.b_before-1] >= ar_seen[e.ar_first].cycle)) begin
          fail("setup read issued before the write responses of an earlier save");
        end
      end
    end
    // a save: the bytes that landed
    if (e.writes && e.status == RdoOk && save_gen[e.addr] == e.gen) begin
      for (int i = 0; i < SetBytes; i++) begin
        if (u_mem.peek(e.addr + addr_t'(i)) != e.image[i]) begin
          fail($sformatf("saved byte %0d at %h is %h, expected %h", i, e.addr,
                         u_mem.peek(e.addr + addr_t'(i)), e.image[i]));
          break;
        end
      end
    end
  endfunction


  // driver
  task automatic idle_inputs();
    tbl_load_i = 1'b0;
    cmd_valid_i = 1'b0;
    cmd_i = '0;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic issue(slp_rdo_cmd_t c);
    expect_t e;
    while (mem_hold_o || cur_read) @(negedge clk_i);

    e.kind = (c.kind == CmdSave) ? RspSave : RspSetup;
    e.status = RdoOk;
    e.reads = 1'b0;
    e.writes = 1'b0;
    e.timed = 1'b0;
    e.addr = c.addr;
    e.ar_first = ar_seen.size();
    e.aw_first = aw_seen.size();
    e.b_before = 2 * bus_saves;

    if (c.err != RdoOk) begin
      e.status = c.err;
    end else if (c.kind == CmdSetup && c.source == SrcKeep) begin
      e.status = RdoOk;
    end else if (exp_hung) begin
      e.status = RdoErrBusTimeout;
    end else if (c.kind == CmdSetup) begin
      e.reads = 1'b1;
      if (c.source == SrcInit) begin
        e.addr = table_base_i + 1024 + 512 * {c.standard[0], c.init_type, c.slice_qp};
      end
      for (int i = 0; i < SetBytes; i++) begin
        e.image[i] = mem_byte(e.addr + addr_t'(i));
      end
      e.status = read_has_error(e.addr, SetBeats) ? RdoErrAxiRead : RdoOk;
      exp_base_valid = (e.status == RdoOk);
      for (int i = 0; i < SetBeats; i++) beat_writes[i] = 0;
      cur_image = e.image;
      cur_read_ok = (e.status == RdoOk);
    end else if (!exp_base_valid) begin
      e.status = RdoErrBase;
    end else begin
      e.writes = 1'b1;
      for (int i = 0; i < SetBytes; i++) begin
        e.image[i] = {1'b0, base_model[i]};
      end
      for (int h = 0; h < 2; h++) begin
        if (write_has_error(c.addr + addr_t'(256 * h))) begin
          e.status = RdoErrAxiWrite;
        end else begin
          for (int i = 256 * h; i < 256 * (h + 1); i++) image[c.addr+addr_t'(i)] = e.image[i];
        end
      end
      set_known[c.addr] = (e.status == RdoOk);
      bus_saves++;
      e.gen = save_gen.exists(c.addr) ? save_gen[c.addr] + 1 : 1;
      save_gen[c.addr] = e.gen;
    end

    cmd_i = c;
    cmd_valid_i = 1'b1;
    while (!cmd_ready_o) @(negedge clk_i);
    @(negedge clk_i);
    e.accept_cycle = last_accept;
    exp_q.push_back(e);
    if (e.reads) cur_read = 1'b1;
    if (e.writes) begin
      save_copying = 1'b1;
      hold_cycles = 0;
    end
    cmd_valid_i = 1'b0;
    cmd_i = '0;
    if (e.reads || e.writes) begin
      if (!mem_hold_o) fail("no hold after a command that goes to the bus");
    end else if (mem_hold_o) begin
      fail("hold after a command answered at once");
    end
  endtask

  function automatic slp_rdo_cmd_t setup_cmd(slp_rdo_src_e source, addr_t addr);
    slp_rdo_cmd_t c;
    c = '0;
    c.kind = CmdSetup;
    c.source = source;
    c.standard = 2'(rand32() % 2);
    c.init_type = 2'(rand32() % 4);
    c.slice_qp = QpW'(rand32() % 52);
    c.addr = addr;
    c.err = RdoOk;
    return c;
  endfunction

  function automatic slp_rdo_cmd_t save_cmd(addr_t addr);
    slp_rdo_cmd_t c;
    c = '0;
    c.kind = CmdSave;
    c.addr = addr;
    c.err = RdoOk;
    return c;
  endfunction

  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((exp_q.size() != 0 || !idle_o) && guard < 20000) begin
      @(negedge clk_i);
      guard++;
    end
    if (guard == 20000) fail("commands did not finish");
  endtask

  task automatic settle();
    while (mem_hold_o) @(negedge clk_i);
  endtask

  // the base as merges would leave it
  task automatic scramble_base();
    settle();
    for (int c = 0; c < NumCtx; c++) base_model[c] = state_t'(rand32());
  endtask

  task automatic table_load(addr_t base, bit refuse);
    int unsigned guard;
    int unsigned before_done;
    int unsigned before_error;
    int unsigned before_start;
    int unsigned before_ar;
    before_done = dones;
    before_error = load_errors;
    before_start = starts;
    before_ar = ar_seen.size();
    table_base_i = base;
    load_base = base;
    load_active = !refuse;
    load_ended = 1'b0;
    load_exp_ok = !read_has_error(base + 256, RdoTableBeats);
    tbl_load_i = 1'b1;
    @(negedge clk_i);
    tbl_load_i = 1'b0;
    table_base_i = addr_t'({rand32(), rand32()}) & ~addr_t'(15);
    guard = 0;
    while (dones == before_done && load_errors == before_error && guard < 5000) begin
      @(negedge clk_i);
      guard++;
      if (!refuse && !loading_o && !tbl_done_o && !tbl_error_o && dones == before_done &&
          load_errors == before_error) begin
        fail("loading low while a load runs");
      end
    end
    if (guard == 5000) fail("table load did not finish");
    if (refuse) begin
      if (load_errors != before_error + 1 || starts != before_start ||
          ar_seen.size() != before_ar) begin
        fail("refused table load started or did not report an error");
      end
    end else begin
      burst_t want[$];
      split(base + 256, RdoTableBeats, want);
      if (starts != before_start + 1) fail("table load without start");
      if (load_exp_ok != (dones == before_done + 1)) fail("table load outcome");
      if (ar_seen.size() != before_ar + want.size()) begin
        fail($sformatf("table load in %0d bursts, expected %0d", ar_seen.size() - before_ar,
                       want.size()));
      end else begin
        foreach (want[i]) begin
          if (ar_seen[before_ar+i].addr != want[i].addr ||
              ar_seen[before_ar+i].beats != want[i].beats) begin
            fail($sformatf("table burst %0d at %h of %0d beats", i, ar_seen[before_ar+i].addr,
                           ar_seen[before_ar+i].beats));
          end
        end
      end
    end
    load_active = 1'b0;
    if (loading_o) fail("loading high after the load reported");
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    #3;
    since_reset = 0;
    exp_q.delete();
    owed = 0;
    exp_base_valid = 1'b0;
    exp_hung = 1'b0;
    bus_saves = 0;
    save_copying = 1'b0;
    cur_read = 1'b0;
    busy_left = 0;
    ar_open = 1'b0;
    aw_open = 1'b0;
    ar_seen.delete();
    aw_seen.delete();
    b_seen.delete();
    u_mem.rd_hang_bursts.delete();
    u_mem.wr_hang_bursts.delete();
    u_mem.late_cycles = 0;
    u_mem.stop_accept = 1'b0;
    repeat (3) begin
      @(negedge clk_i);
      if (cmd_ready_o || mem_rsp_valid_o || arvalid || awvalid || wvalid || rready || bready ||
          base_wr_valid_o || tbl_beat_valid_o || tbl_start_o || tbl_end_o || mem_hold_o ||
          mem_rsp_pending_o || base_valid_o || bus_hang_o || err_o.valid) begin
        fail("outputs active in reset");
      end
    end
    rst_ni = 1'b1;
  endtask

  // one pass of random commands
  task automatic random_commands(int unsigned count);
    for (int n = 0; n < count; n++) begin
      int unsigned pick;
      slp_rdo_cmd_t c;
      addr_t a;
      pick = rand32() % 100;
      a = pool_addr(rand32() % PoolSets);
      if (pick < 8) begin
        c = (rand32() % 2) ? save_cmd(a) : setup_cmd(slp_rdo_src_e'(rand32() % 3), a);
        case (rand32() % 3)
          0: c.err = RdoErrField;
          1: c.err = RdoErrAddress;
          default: c.err = RdoErrTables;
        endcase
        issue(c);
      end else if (pick < 18) begin
        issue(setup_cmd(SrcKeep, a));
      end else if (pick < 40) begin
        // initial-state blocks that may cross a 4 KB page
        table_base_i = {8'h01, 20'(rand32()), 8'(rand32() % 16), 4'h0};
        c = setup_cmd(SrcInit, '0);
        if (rand32() % 6 == 0) begin
          drain();
          u_mem.rd_err_beats.push_back(table_base_i + 1024 +
                                       512 * {c.standard[0], c.init_type, c.slice_qp} +
                                       addr_t'(16 * (rand32() % 32)));
        end
        issue(c);
      end else if (pick < 55) begin
        if (set_known.exists(a) && set_known[a]) begin
          if (rand32() % 8 == 0) begin
            drain();
            u_mem.rd_err_beats.push_back(a + addr_t'(16 * (rand32() % 32)));
          end
          issue(setup_cmd(SrcSaved, a));
        end
      end else begin
        settle();
        scramble_base();
        if (rand32() % 8 == 0) begin
          drain();
          u_mem.wr_err_bursts.push_back(a + addr_t'(256 * (rand32() % 2)));
        end
        issue(save_cmd(a));
        case (rand32() % 4)
          0: issue(setup_cmd(SrcSaved, a));
          1: begin
            addr_t b;
            b = pool_addr(rand32() % PoolSets);
            settle();
            scramble_base();
            issue(save_cmd(b));
          end
          default: ;
        endcase
      end
      wait_cycles(rand32() % 4);
      if (rand32() % 10 == 0) begin
        drain();
        u_mem.rd_err_beats.delete();
        u_mem.wr_err_bursts.delete();
      end
    end
    drain();
  endtask

  // a burst that never ends, and everything after it
  task automatic hang_case(int unsigned kind);
    slp_rdo_cmd_t c;
    addr_t a;
    int unsigned ar_before;
    int unsigned aw_before;
    longint unsigned start;
    longint unsigned hung_at;
    a = pool_addr(rand32() % PoolSets);
    bus_timeout_i = TimeoutCycles;

    // a good base first, for the save cases
    issue(setup_cmd(SrcSaved, a));
    drain();
    case (kind)
      0: u_mem.rd_hang_bursts.push_back(a + 256);
      1: begin
        u_mem.rd_hang_bursts.push_back(a + 256);
        u_mem.late_cycles = 2 * TimeoutCycles;
      end
      2: u_mem.wr_hang_bursts.push_back(a);
      default: u_mem.stop_accept = 1'b1;
    endcase
    start = cycle;
    if (kind == 2) begin
      c = save_cmd(a);
      issue(c);
      exp_q[$].status = RdoErrBusTimeout;
    end else begin
      c = setup_cmd(SrcSaved, a);
      issue(c);
      exp_q[$].status = RdoErrBusTimeout;
      exp_base_valid = 1'b0;
      cur_read_ok = 1'b0;
    end
    exp_hung = 1'b1;
    while (!bus_hang_o && cycle < start + 4 * TimeoutCycles) @(negedge clk_i);
    hung_at = cycle;
    if (!bus_hang_o) begin
      fail($sformatf("no bus hang in case %0d", kind));
    end else begin
      longint unsigned presented;
      presented = (kind == 2) ? aw_seen[aw_seen.size()-2].cycle : ar_seen[$].cycle;
      if (hung_at < presented + TimeoutCycles || hung_at > presented + TimeoutCycles + 8) begin
        fail($sformatf("bus hang %0d cycles after the burst, limit %0d", hung_at - presented,
                       TimeoutCycles));
      end
    end
    drain();

    // after the hang: no bus access, immediate answers, refused loads
    ar_before = ar_seen.size();
    aw_before = aw_seen.size();
    issue(setup_cmd(SrcInit, '0));
    issue(save_cmd(a));
    issue(setup_cmd(SrcKeep, a));
    c = save_cmd(a);
    c.err = RdoErrAddress;
    issue(c);
    issue(setup_cmd(SrcSaved, a));
    drain();
    table_load({8'h02, 32'h0000_1000}, 1'b1);
    wait_cycles(3 * TimeoutCycles);
    if (ar_seen.size() != ar_before || aw_seen.size() != aw_before) begin
      fail("bus access after the hang");
    end
    if (!bus_hang_o) fail("bus hang cleared without a reset");
    if (kind == 1 && u_mem.late_beats == 0) fail("late beats never arrived");
  endtask

  // reset while bursts are out, then a command in the first cycle after it
  task automatic reset_case();
    addr_t a;
    a = pool_addr(rand32() % PoolSets);
    issue(setup_cmd(SrcSaved, a));
    drain();
    scramble_base();
    if (rand32() % 2) begin
      issue(save_cmd(a));
    end else begin
      table_base_i = {8'h01, 20'(rand32()), 8'(rand32() % 16), 4'h0};
      issue(setup_cmd(SrcInit, '0));
    end
    set_known[a] = 1'b0;
    wait_cycles(range(1, 40));
    do_reset();
    issue(setup_cmd(SrcKeep, a));
    issue(save_cmd(a));
    drain();
    if (base_valid_o || bus_hang_o) fail("state after reset");
  endtask

  initial begin
    idle_inputs();
    table_base_i = '0;
    bus_timeout_i = BusTimeoutReset;
    mem_rsp_ready_i = 1'b1;
    tbl_busy_i = 1'b0;
    for (int c = 0; c < NumCtx; c++) base_model[c] = '0;
    do_reset();

    // first cycle after reset: answered at once
    issue(save_cmd(pool_addr(0)));
    issue(setup_cmd(SrcKeep, '0));
    drain();

    // table loads, one across a 4 KB page, one with a read error
    table_load({8'h01, 32'h0000_2000}, 1'b0);
    table_load({8'h01, 32'h0000_3EC0}, 1'b0);
    table_load({8'h01, 32'h0000_4F00}, 1'b0);
    u_mem.rd_err_beats.push_back({8'h01, 32'h0000_5000} + 256 + 16 * 7);
    table_load({8'h01, 32'h0000_5000}, 1'b0);
    u_mem.rd_err_beats.delete();

    // each pool set once, so every set is known
    table_base_i = {8'h01, 32'h0001_0000};
    issue(setup_cmd(SrcInit, '0));
    for (int i = 0; i < PoolSets; i++) begin
      scramble_base();
      issue(save_cmd(pool_addr(i)));
    end
    drain();

    // random commands under changing bus settings
    for (int pass = 0; pass < 4; pass++) begin
      u_mem.lat_min = 1 + 20 * pass;
      u_mem.lat_max = 10 + 40 * pass;
      u_mem.ready_pct = 90 - 20 * pass;
      u_mem.resp_pct = 95 - 20 * pass;
      rsp_random = (pass % 2 == 1);
      random_commands(120);
      u_mem.rd_err_beats.delete();
      u_mem.wr_err_bursts.delete();
    end

    // resets in mid-burst
    for (int i = 0; i < 6; i++) reset_case();

    // bus timeouts: no answer, a late answer, no B, no handshake
    for (int kind = 0; kind < 4; kind++) begin
      do_reset();
      table_base_i = {8'h01, 32'h0001_0000};
      issue(setup_cmd(SrcInit, '0));
      drain();
      scramble_base();
      for (int i = 0; i < PoolSets; i++) begin
        if (!(set_known.exists(pool_addr(i)) && set_known[pool_addr(i)])) begin
          issue(save_cmd(pool_addr(i)));
        end
      end
      drain();
      hang_case(kind);
    end
    do_reset();
    issue(setup_cmd(SrcKeep, '0));
    drain();

    if (u_mem.errors != 0) errors += u_mem.errors;
    $display("tb_rdo_mem: %0d results, %0d table loads, %0d bursts read, %0d written", results,
             dones, total_ar, total_aw);
    if (errors == 0) $display("PASS tb_rdo_mem");
    else $display("FAIL tb_rdo_mem: %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_rdo_mem: time-out");
    $finish;
  end

endmodule
