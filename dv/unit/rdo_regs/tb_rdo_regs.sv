module tb_rdo_regs;

  import slp_pkg::*;
  import slp_rdo_pkg::*;

  localparam int unsigned NumRegs = 15;
  localparam logic [11:0] Offsets[NumRegs] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038
  };

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = !clk_i;

  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [11:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i;
  logic [2:0] pprot_i;
  logic pready_o;
  logic [31:0] prdata_o;
  logic pslverr_o;
  logic [AddrW-1:0] table_base_o;
  logic [31:0] bus_timeout_o;
  logic tbl_load_o;
  logic busy_i = 1'b0;
  logic tables_valid_i = 1'b0;
  logic loading_i = 1'b0;
  logic base_valid_i = 1'b0;
  logic bus_hang_i = 1'b0;
  logic tbl_done_i = 1'b0;
  logic tbl_error_i = 1'b0;
  slp_rdo_err_ev_t mem_err_i = '0;
  slp_rdo_err_ev_t port_err_i = '0;
  slp_rdo_err_ev_t pick_err_i = '0;
  logic decision_i = 1'b0;
  logic candidate_i = 1'b0;
  slp_rdo_bins_t bins_i = '0;
  logic irq_o;

  slp_rdo_regs u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .table_base_o  (table_base_o),
      .bus_timeout_o (bus_timeout_o),
      .tbl_load_o    (tbl_load_o),
      .busy_i        (busy_i),
      .tables_valid_i(tables_valid_i),
      .loading_i     (loading_i),
      .base_valid_i  (base_valid_i),
      .bus_hang_i    (bus_hang_i),
      .tbl_done_i    (tbl_done_i),
      .tbl_error_i   (tbl_error_i),
      .mem_err_i     (mem_err_i),
      .port_err_i    (port_err_i),
      .pick_err_i    (pick_err_i),
      .decision_i    (decision_i),
      .candidate_i   (candidate_i),
      .bins_i        (bins_i),
      .irq_o         (irq_o)
  );

  int errors = 0;
  int unsigned rng = 32'h7F4A_7C15;
  longint unsigned cycle = 0;
  int unsigned accesses = 0;
  int unsigned loads = 0;
  int unsigned refusals = 0;
  bit events_on = 1'b0;
  bit directed = 1'b0;

  // the register file as the specification describes it
  logic [3:0] m_irq;
  logic [3:0] m_enable;
  logic [39:0] m_base;
  logic [31:0] m_timeout;
  logic m_first_valid;
  logic [7:0] m_first_code;
  logic [15:0] m_first_tag;
  logic [31:0] m_count[6];
  logic m_hang_prev;

  // events and the counter clear of the previous cycle, which the registers apply now
  logic [2:0] p_set;
  slp_rdo_err_ev_t p_first;
  int unsigned p_events;
  bit p_clear;
  int unsigned p_inc[6];

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL tb_rdo_regs");
      $finish;
    end
  endfunction

  function automatic void model_reset();
    m_irq = '0;
    m_enable = '0;
    m_base = '0;
    m_timeout = 32'd65536;
    m_first_valid = 1'b0;
    m_first_code = '0;
    m_first_tag = '0;
    for (int i = 0; i < 6; i++) m_count[i] = '0;
    m_hang_prev = 1'b0;
    p_set = '0;
    p_first = '0;
    p_events = 0;
    p_clear = 1'b0;
    for (int i = 0; i < 6; i++) p_inc[i] = 0;
  endfunction

  function automatic bit listed(logic [11:0] a);
    foreach (Offsets[i]) begin
      if (Offsets[i] == a) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] a);
    case (a)
      12'h000: return 32'h534C_0200;
      12'h008: return {27'b0, bus_hang_i, base_valid_i, loading_i, tables_valid_i, busy_i};
      12'h00C: return {28'b0, m_irq};
      12'h010: return {28'b0, m_enable};
      12'h014: return {m_base[31:4], 4'b0};
      12'h018: return {24'b0, m_base[39:32]};
      12'h01C: return m_timeout;
      12'h020: return {m_first_tag, 7'b0, m_first_valid, m_first_code};
      12'h024: return m_count[0];
      12'h028: return m_count[1];
      12'h02C: return m_count[2];
      12'h030: return m_count[3];
      12'h034: return m_count[4];
      12'h038: return m_count[5];
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] add_sat(logic [31:0] count, bit clear, int unsigned inc);
    logic [32:0] sum;
    sum = 33'(clear ? 0 : count) + 33'(inc);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // model step and checks, one per clock
  always @(posedge clk_i) begin
    if (rst_ni) begin
      bit access;
      bit write;
      bit load_request;
      bit refused;
      bit clear;
      bit first_clear;
      logic [3:0] set;
      logic [3:0] irq_clear;
      int unsigned events;
      slp_rdo_err_ev_t first;

      cycle++;
      if (irq_o != |(m_irq & m_enable)) fail($sformatf("irq %0d", irq_o));
      if (table_base_o != {m_base[39:4], 4'b0}) fail("table base output");
      if (bus_timeout_o != m_timeout) fail("bus timeout output");

      access = psel_i && penable_i && pready_o;
      write = access && pwrite_i && listed(paddr_i);
      if (access) begin
        accesses++;
        if (pslverr_o != !listed(paddr_i)) fail($sformatf("pslverr %0d at %h", pslverr_o, paddr_i));
        if (!pwrite_i && prdata_o != model_read(paddr_i)) begin
          fail($sformatf("read %h: %h, expected %h", paddr_i, prdata_o, model_read(paddr_i)));
        end
      end

      load_request = write && paddr_i == 12'h004 && pwdata_i[0];
      refused = load_request && (busy_i || loading_i || bus_hang_i);
      if (tbl_load_o != (load_request && !refused)) fail($sformatf("table load %0d", tbl_load_o));
      if (tbl_load_o) loads++;
      if (refused) refusals++;
      clear = write && paddr_i == 12'h004 && pwdata_i[1];
      first_clear = write && paddr_i == 12'h020 && pwdata_i[8];

      // interrupt causes
      set = '0;
      set[0] = tbl_done_i;
      set[1] = tbl_error_i || refused;
      set[2] = tbl_error_i || refused || mem_err_i.valid || port_err_i.valid || pick_err_i.valid;
      irq_clear = (write && paddr_i == 12'h00C) ? pwdata_i[3:0] : 4'b0;

      // first error: table, memory unit, port, pick
      first = '0;
      if (pick_err_i.valid) first = pick_err_i;
      if (port_err_i.valid) first = port_err_i;
      if (mem_err_i.valid) first = mem_err_i;
      if (tbl_error_i || refused) first = '{valid: 1'b1, code: RdoErrTableLoad, tag: '0};
      events = int'(tbl_error_i) + int'(refused) + int'(mem_err_i.valid) +
          int'(port_err_i.valid) + int'(pick_err_i.valid);

      // register updates: events and the counter clear a cycle late, host clears at once
      m_irq = (m_irq & ~irq_clear) | {bus_hang_i && !m_hang_prev, p_set};
      m_hang_prev = bus_hang_i;
      if (p_first.valid && (!m_first_valid || first_clear)) begin
        m_first_valid = 1'b1;
        m_first_code = p_first.code;
        m_first_tag = p_first.tag;
      end else if (first_clear) begin
        m_first_valid = 1'b0;
        m_first_code = '0;
        m_first_tag = '0;
      end
      m_count[0] = add_sat(m_count[0], p_clear, p_events);
      for (int i = 1; i < 6; i++) m_count[i] = add_sat(m_count[i], p_clear, p_inc[i]);
      p_set = set[2:0];
      p_first = first;
      p_events = events;
      p_clear = clear;
      p_inc[1] = int'(decision_i);
      p_inc[2] = int'(candidate_i);
      p_inc[3] = int'(bins_i.regular);
      p_inc[4] = int'(bins_i.bypass);
      p_inc[5] = int'(bins_i.terminate);
      if (write) begin
        case (paddr_i)
          12'h010: m_enable = pwdata_i[3:0];
          12'h014: m_base[31:4] = pwdata_i[31:4];
          12'h018: m_base[39:32] = pwdata_i[7:0];
          12'h01C: m_timeout = pwdata_i;
          default: ;
        endcase
      end
    end
  end

  // random events at the falling edge
  function automatic slp_rdo_err_ev_t random_event(int unsigned pct);
    slp_rdo_err_ev_t e;
    e.valid = (rand32() % 100) < pct;
    e.code = slp_rdo_err_e'(1 + rand32() % 16);
    e.tag = 16'(rand32());
    return e;
  endfunction

  always @(negedge clk_i) begin
    pstrb_i = 4'(rand32());
    pprot_i = 3'(rand32());
    if (events_on) begin
      busy_i = (rand32() % 3) == 0;
      loading_i = (rand32() % 5) == 0;
      tables_valid_i = rand32() % 2;
      base_valid_i = rand32() % 2;
      tbl_done_i = (rand32() % 20) == 0;
      tbl_error_i = (rand32() % 25) == 0;
      mem_err_i = random_event(5);
      port_err_i = random_event(5);
      pick_err_i = random_event(5);
      decision_i = rand32() % 2;
      candidate_i = rand32() % 2;
      bins_i.regular = 2'(rand32() % 3);
      bins_i.bypass = 5'(rand32() % 17);
      bins_i.terminate = rand32() % 2;
    end else if (!directed) begin
      busy_i = 1'b0;
      loading_i = 1'b0;
      tbl_done_i = 1'b0;
      tbl_error_i = 1'b0;
      mem_err_i = '0;
      port_err_i = '0;
      pick_err_i = '0;
      decision_i = 1'b0;
      candidate_i = 1'b0;
      bins_i = '0;
    end
  end

  // APB requester: setup phase, then access until PREADY
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data);
    @(negedge clk_i);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = addr;
    pwdata_i = data;
    @(negedge clk_i);
    penable_i = 1'b1;
    while (!pready_o) @(negedge clk_i);
    @(negedge clk_i);
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    pwdata_i = 32'(rand32());
  endtask

  task automatic read_all();
    foreach (Offsets[i]) apb(1'b0, Offsets[i], '0);
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    model_reset();
    repeat (3) begin
      @(negedge clk_i);
      if (pready_o || irq_o || tbl_load_o) fail("outputs active in reset");
    end
    rst_ni = 1'b1;
  endtask

  // saturation from a value close to the top, deposited before the next edge
  task automatic saturate();
    @(negedge clk_i);
    force u_dut.error_count_q = 32'hFFFF_FFFC;
    force u_dut.decision_count_q = 32'hFFFF_FFFE;
    force u_dut.candidate_count_q = 32'hFFFF_FFFE;
    force u_dut.regular_count_q = 32'hFFFF_FFF0;
    force u_dut.bypass_count_q = 32'hFFFF_FFE0;
    force u_dut.term_count_q = 32'hFFFF_FFFE;
    m_count[0] = 32'hFFFF_FFFC;
    m_count[1] = 32'hFFFF_FFFE;
    m_count[2] = 32'hFFFF_FFFE;
    m_count[3] = 32'hFFFF_FFF0;
    m_count[4] = 32'hFFFF_FFE0;
    m_count[5] = 32'hFFFF_FFFE;
    #1;
    release u_dut.error_count_q;
    release u_dut.decision_count_q;
    release u_dut.candidate_count_q;
    release u_dut.regular_count_q;
    release u_dut.bypass_count_q;
    release u_dut.term_count_q;
  endtask

  // every mix of events in one cycle, each after a cleared capture
  task automatic first_error_cases();
    for (int mix = 1; mix < 32; mix++) begin
      apb(1'b1, 12'h020, 32'h100);
      @(negedge clk_i);
      if (mix[4]) begin
        psel_i = 1'b1;
        pwrite_i = 1'b1;
        paddr_i = 12'h004;
        pwdata_i = 32'h1;
        @(negedge clk_i);
        penable_i = 1'b1;
      end
      directed = 1'b1;
      tbl_error_i = mix[0];
      mem_err_i = '{valid: mix[1], code: RdoErrAxiRead, tag: 16'h0};
      port_err_i = '{valid: mix[2], code: RdoErrStray, tag: 16'h1234};
      pick_err_i = '{valid: mix[3], code: RdoErrNoValid, tag: 16'h5678};
      busy_i = mix[4];
      @(negedge clk_i);
      directed = 1'b0;
      psel_i = 1'b0;
      penable_i = 1'b0;
      tbl_error_i = 1'b0;
      mem_err_i = '0;
      port_err_i = '0;
      pick_err_i = '0;
      busy_i = 1'b0;
      apb(1'b0, 12'h020, '0);
      apb(1'b0, 12'h024, '0);
    end
  endtask

  initial begin
    pstrb_i = '0;
    pprot_i = '0;
    model_reset();

    // an access waiting through reset, then the reset values
    fork
      begin
        @(negedge clk_i);
        psel_i = 1'b1;
        pwrite_i = 1'b0;
        paddr_i = 12'h01C;
        @(negedge clk_i);
        penable_i = 1'b1;
      end
      do_reset();
    join
    while (!pready_o) @(negedge clk_i);
    @(negedge clk_i);
    psel_i = 1'b0;
    penable_i = 1'b0;
    read_all();

    // unlisted offsets: error, zero, nothing written
    for (int i = 0; i < 60; i++) begin
      logic [11:0] a;
      a = 12'(rand32());
      if (i < 4) a = 12'h03C + 12'(4 * i);
      if (i == 4) a = 12'h001;
      if (i == 5) a = 12'hFFC;
      apb(rand32() % 2, a, 32'(rand32()));
    end
    read_all();

    first_error_cases();

    // read and write every register, read-only ones included
    for (int i = 0; i < 200; i++) begin
      logic [11:0] a;
      a = Offsets[rand32()%NumRegs];
      if (a == 12'h004) a = 12'h010;
      apb(rand32() % 2, a, 32'(rand32()));
    end

    // loads, counts, errors and interrupts under random events
    events_on = 1'b1;
    for (int i = 0; i < 1500; i++) begin
      logic [11:0] a;
      logic [31:0] d;
      a = Offsets[rand32()%NumRegs];
      d = 32'(rand32());
      if (a == 12'h004 && rand32() % 8 != 0) d[1] = 1'b0;
      if (i == 700) bus_hang_i = 1'b1;
      apb(rand32() % 2, a, d);
      if (i % 300 == 299) saturate();
    end
    events_on = 1'b0;
    saturate();
    events_on = 1'b1;
    repeat (40) @(negedge clk_i);
    events_on = 1'b0;
    read_all();

    // reset in mid-traffic, then an access in the first cycle after it
    events_on = 1'b1;
    repeat (7) @(negedge clk_i);
    #2;
    rst_ni = 1'b0;
    bus_hang_i = 1'b0;
    events_on = 1'b0;
    fork
      do_reset();
      begin
        repeat (3) @(negedge clk_i);
        psel_i = 1'b1;
        pwrite_i = 1'b1;
        paddr_i = 12'h010;
        pwdata_i = 32'hF;
        @(negedge clk_i);
        penable_i = 1'b1;
      end
    join
    while (!pready_o) @(negedge clk_i);
    @(negedge clk_i);
    psel_i = 1'b0;
    penable_i = 1'b0;
    read_all();

    if (loads == 0 || refusals == 0) fail("no accepted or no refused table load");
    $display("tb_rdo_regs: %0d accesses, %0d loads, %0d refused", accesses, loads, refusals);
    if (errors == 0) $display("PASS tb_rdo_regs");
    else $display("FAIL tb_rdo_regs: %0d errors", errors);
    $finish;
  end

endmodule
