module tb_rdo;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

  logic clk_i;
  logic rst_ni;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [ApbDataW-1:0] prdata;
  logic pslverr;

  // axi
  logic [AxiIdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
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
  logic [AddrW-1:0] araddr;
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
  logic irq;

  // request and result streams
  logic req_valid;
  logic req_ready;
  slp_rdo_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  slp_rdo_rsp_t rsp;

  // the clock starts after the reset has fallen, so every flop sees a reset edge
  initial begin
    clk_i = 1'b0;
    #4;
    forever #1 clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  slp_rdo u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .axi_awid_o   (awid),
      .axi_awaddr_o (awaddr),
      .axi_awlen_o  (awlen),
      .axi_awsize_o (awsize),
      .axi_awburst_o(awburst),
      .axi_awcache_o(awcache),
      .axi_awprot_o (awprot),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o  (wdata),
      .axi_wstrb_o  (wstrb),
      .axi_wlast_o  (wlast),
      .axi_wvalid_o (wvalid),
      .axi_wready_i (wready),
      .axi_bid_i    (bid),
      .axi_bresp_i  (bresp),
      .axi_bvalid_i (bvalid),
      .axi_bready_o (bready),
      .axi_arid_o   (arid),
      .axi_araddr_o (araddr),
      .axi_arlen_o  (arlen),
      .axi_arsize_o (arsize),
      .axi_arburst_o(arburst),
      .axi_arcache_o(arcache),
      .axi_arprot_o (arprot),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(arready),
      .axi_rid_i    (rid),
      .axi_rdata_i  (rdata),
      .axi_rresp_i  (rresp),
      .axi_rlast_i  (rlast),
      .axi_rvalid_i (rvalid),
      .axi_rready_o (rready),
      .irq_o        (irq),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid),
      .rsp_ready_i  (rsp_ready),
      .rsp_o        (rsp)
  );

  slp_tb_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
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
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  slp_tb_apb_host u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  slp_rdo_tb_req u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_o(req_valid),
      .req_ready_i(req_ready),
      .req_o      (req)
  );

  slp_rdo_tb_rsp u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rsp_valid_i(rsp_valid),
      .rsp_ready_o(rsp_ready),
      .rsp_i      (rsp)
  );

  slp_rdo_tb_env u_env (
      .clk_i(clk_i),
      .irq_i(irq)
  );

  // outputs that must stay low in reset and for two cycles after it
  int unsigned since_reset;
  logic quiet_outputs;

  assign quiet_outputs = pready || arvalid || awvalid || wvalid || rready || bready || req_ready ||
      rsp_valid || irq;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // From a random start a flop may miss the first reset edge and clear only at the
  // first clock edge, so the check starts one cycle into the power-on reset.
  always @(posedge clk_i) begin
    if ((!rst_ni || since_reset < 2) && cycle > 0)
      check(quiet_outputs === 1'b0, $sformatf(
            "outputs active in reset or %0d cycles after it: pready %b arvalid %b awvalid %b wvalid %b rready %b bready %b request ready %b result valid %b irq %b",
            since_reset, pready, arvalid, awvalid, wvalid, rready, bready, req_ready, rsp_valid,
            irq));
  end

`ifdef SLP_GATES
  // A netlist starts with every register unknown, so once the first reset edge has
  // passed an unknown control output means a register that the reset does not reach.
  logic [8:0] control_outputs;

  assign control_outputs = {
    pready, arvalid, awvalid, wvalid, rready, bready, req_ready, rsp_valid, irq
  };

  control_outputs_known :
  assert property (@(posedge clk_i) cycle > 0 |-> !$isunknown(control_outputs))
  else
    fail($sformatf(
         "control outputs unknown: pready %b arvalid %b awvalid %b wvalid %b rready %b bready %b request ready %b result valid %b irq %b",
         pready,
         arvalid,
         awvalid,
         wvalid,
         rready,
         bready,
         req_ready,
         rsp_valid,
         irq
         ));
`endif

  // AXI attributes and IDs
  always @(posedge clk_i) begin
    if (rst_ni && since_reset >= 8) begin
      if (arvalid)
        check(arcache == 4'b0011 && arprot == 3'b000 && arid == RdoIdRead, $sformatf(
              "axi AR id %0d cache %b prot %b", arid, arcache, arprot));
      if (awvalid)
        check(awcache == 4'b0011 && awprot == 3'b000 && awid == RdoIdWrite, $sformatf(
              "axi AW id %0d cache %b prot %b", awid, awcache, awprot));
      if (wvalid) check(wstrb == '1, $sformatf("axi W strobes %h", wstrb));
      check(!$isunknown({req_ready, rsp_valid, irq, pready}), "stream ready, valid or irq unknown");
    end
  end

  // the interrupt line against its registers is checked by the tests that read them;
  // here only that it is known

  // pin reset; the interconnect and both streams go with it
  task automatic pin_reset(int unsigned length = 5);
    rst_ni <= 1'b0;
    repeat (length) @(posedge clk_i);
    rst_ni <= 1'b1;
  endtask

  // watchdogs: the whole run, and results owed without progress
  longint unsigned cycle_limit;
  longint unsigned stall_limit;
  longint unsigned last_progress;

  always @(posedge clk_i) begin
    if (rsp_valid && rsp_ready || req_valid && req_ready || rdo_model == null ||
        rdo_model.expected.size() == 0)
      last_progress <= cycle;
    if (cycle_limit != 0 && cycle > cycle_limit) begin
      $display("FAIL %s: testbench watchdog after %0d cycles (%0d errors before)", test_name,
               cycle, errors);
      $fatal(1);
    end
    if (stall_limit != 0 && cycle > last_progress + stall_limit) begin
      $display("FAIL %s: no item taken and no result for %0d cycles with %0d results owed",
               test_name, stall_limit, rdo_model.expected.size());
      $fatal(1);
    end
  end

  task automatic finish_test();
    $display("checked: %0d results (%0d setups, %0d saves, %0d candidates, %0d decisions)",
             results_checked, results_seen[0], results_seen[1], results_seen[2],
             results_seen[3]);
    $display(
        "cover: reads outstanding %0d, writes outstanding %0d, saved-set reads %0d, error responses %0d read %0d write",
        u_mem.max_reads_out, u_mem.max_writes_out, u_mem.set_reads_checked, u_mem.read_errors,
        u_mem.write_errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
  endtask

  initial begin
    longint unsigned limit;
    string message;

    // a simulator that models an asynchronous reset only on its edge leaves a flop that
    // starts at 0 unreset until the first clock, so checks wait for that clock
    $assertoff(0, tb_rdo.u_dut);
    rst_ni = 1'b1;
    #2;
    rst_ni = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rdo_smoke";
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    if (!$value$plusargs("CYCLES=%d", limit)) limit = DefaultTestCycles;
    cycle_limit = limit;
    stall_limit = 200_000;
    $display("test %s seed %0d", test_name, test_seed);

    u_mem.seed(test_seed);
    u_apb.seed(test_seed);
    u_req.seed(test_seed);
    u_rsp.seed(test_seed);
    u_env.host.setup(test_seed);
    message = code_check();
    check(message == "", message);

    repeat (2) @(posedge clk_i);
    $asserton(0, tb_rdo.u_dut);
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    // every test module looks at the name, and exactly one must claim it
    rdo_test_name = test_name;
    rdo_test_go = 1;
    wait (rdo_test_done == rdo_test_modules);
    if (rdo_test_modules == 0) fail("no test module is bound into the testbench");
    else if (rdo_test_claims == 0) fail($sformatf("no test named %s", test_name));
    else if (rdo_test_claims > 1) fail($sformatf("%0d test modules claim %s", rdo_test_claims,
                                                test_name));
    finish_test();
  end

endmodule
