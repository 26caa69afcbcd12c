`include "slp_tb_dut.svh"

module tb_top;

  import slp_pkg::*;
  import slp_tb_pkg::*;

  logic clk_i;
  logic rst_ni;
  logic mem_rst_ni;
  logic syn_rst_ni;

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

  // syntax port
  logic syn_req_valid;
  logic syn_req_ready;
  slp_syn_req_t syn_req;
  logic syn_rsp_valid;
  logic syn_rsp_ready;
  slp_syn_rsp_t syn_rsp;

  // the clock starts after the reset has fallen, so every flop sees a reset edge
  initial begin
    clk_i = 1'b0;
    #4;
    forever #1 clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  `SLP_TB_DUT u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .axi_awid_o     (awid),
      .axi_awaddr_o   (awaddr),
      .axi_awlen_o    (awlen),
      .axi_awsize_o   (awsize),
      .axi_awburst_o  (awburst),
      .axi_awcache_o  (awcache),
      .axi_awprot_o   (awprot),
      .axi_awvalid_o  (awvalid),
      .axi_awready_i  (awready),
      .axi_wdata_o    (wdata),
      .axi_wstrb_o    (wstrb),
      .axi_wlast_o    (wlast),
      .axi_wvalid_o   (wvalid),
      .axi_wready_i   (wready),
      .axi_bid_i      (bid),
      .axi_bresp_i    (bresp),
      .axi_bvalid_i   (bvalid),
      .axi_bready_o   (bready),
      .axi_arid_o     (arid),
      .axi_araddr_o   (araddr),
      .axi_arlen_o    (arlen),
      .axi_arsize_o   (arsize),
      .axi_arburst_o  (arburst),
      .axi_arcache_o  (arcache),
      .axi_arprot_o   (arprot),
      .axi_arvalid_o  (arvalid),
      .axi_arready_i  (arready),
      .axi_rid_i      (rid),
      .axi_rdata_i    (rdata),
      .axi_rresp_i    (rresp),
      .axi_rlast_i    (rlast),
      .axi_rvalid_i   (rvalid),
      .axi_rready_o   (rready),
      .irq_o          (irq),
      .syn_req_valid_i(syn_req_valid),
      .syn_req_ready_o(syn_req_ready),
      .syn_req_i      (syn_req),
      .syn_rsp_valid_o(syn_rsp_valid),
      .syn_rsp_ready_i(syn_rsp_ready),
      .syn_rsp_o      (syn_rsp)
  );

  slp_tb_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (mem_rst_ni),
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

  slp_tb_syn_driver u_syn (
      .clk_i      (clk_i),
      .rst_ni     (syn_rst_ni),
      .req_valid_o(syn_req_valid),
      .req_ready_i(syn_req_ready),
      .req_o      (syn_req),
      .rsp_valid_i(syn_rsp_valid),
      .rsp_ready_o(syn_rsp_ready),
      .rsp_i      (syn_rsp)
  );

  slp_tb_env u_env (
      .clk_i(clk_i),
      .irq_i(irq)
  );

  slp_tb_bind u_bind ();
  slp_tb_cov_bind u_cov_bind ();
  slp_tb_cov u_cov ();

  slp_test_basic u_test_basic ();
  slp_test_func u_test_func ();
  slp_test_err u_test_err ();
  slp_test_reset u_test_reset ();
  slp_test_perf u_test_perf ();
  slp_test_enc u_test_enc ();
  slp_test_saved u_test_saved ();
  slp_test_perf_avc u_test_perf_avc ();
  slp_test_bursts u_test_bursts ();
  slp_test_cover u_test_cover ();
  slp_test_review u_test_review ();
  slp_test_stress u_test_stress ();
  slp_test_repair_bus u_test_repair_bus ();
  slp_test_repair_order u_test_repair_order ();
  slp_test_repair_err u_test_repair_err ();
  slp_test_repair_walk u_test_repair_walk ();
  slp_test_repair_range u_test_repair_range ();
  slp_test_repair_unit u_test_repair_unit ();
  slp_test_repair_abort u_test_repair_abort ();

  // outputs that must stay low in reset and for two cycles after it
  int unsigned since_reset;
  logic quiet_outputs;

  assign quiet_outputs = pready || arvalid || awvalid || wvalid || rready || bready ||
      syn_req_ready || syn_rsp_valid || irq;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // From a random start a flop may miss the first reset edge and clear only at the
  // first clock edge, so the check starts one cycle into the power-on reset.
  always @(posedge clk_i) begin
    if ((!rst_ni || since_reset < 2) && cycle > 0)
      check(quiet_outputs === 1'b0, $sformatf(
            "outputs active in pin reset or %0d cycles after it: pready %b arvalid %b awvalid %b wvalid %b rready %b bready %b syntax ready %b response valid %b irq %b",
            since_reset,
            pready,
            arvalid,
            awvalid,
            wvalid,
            rready,
            bready,
            syn_req_ready,
            syn_rsp_valid,
            irq
            ));
  end

  int unsigned engine_reset_cycles = 0;

`ifndef SLP_GATES
  // the engine reset of a soft reset: ports as in a pin reset, while the AXI4 manager, idle
  // after the drain, keeps RREADY and BREADY high (checked by the memory)
  always @(posedge clk_i) begin
    if (rst_ni && since_reset >= 8 && !u_dut.eng_rst_n) begin
      engine_reset_cycles++;
      check((pready || arvalid || awvalid || wvalid || syn_req_ready || syn_rsp_valid || irq) ===
            1'b0, $sformatf(
            "outputs active in the engine reset: pready %b arvalid %b awvalid %b wvalid %b syntax ready %b response valid %b irq %b",
            pready,
            arvalid,
            awvalid,
            wvalid,
            syn_req_ready,
            syn_rsp_valid,
            irq
            ));
    end
  end
`endif

`ifdef SLP_GATES
  // A netlist starts with every register unknown, so once the first reset edge has
  // passed an unknown control output means a register that the reset does not reach.
  logic [8:0] control_outputs;

  assign control_outputs = {
    pready, arvalid, awvalid, wvalid, rready, bready, syn_req_ready, syn_rsp_valid, irq
  };

  control_outputs_known :
  assert property (@(posedge clk_i) cycle > 0 |-> !$isunknown(control_outputs))
  else
    fail($sformatf(
         "control outputs unknown: pready %b arvalid %b awvalid %b wvalid %b rready %b bready %b syntax ready %b response valid %b irq %b",
         pready,
         arvalid,
         awvalid,
         wvalid,
         rready,
         bready,
         syn_req_ready,
         syn_rsp_valid,
         irq
         ));
`endif

  // AXI attributes and IDs
`ifdef SLP_ENC
  localparam logic [15:0] ReadIds = 16'h000B;
  localparam logic [15:0] WriteIds = 16'h0E00;
`else
  localparam logic [15:0] ReadIds = 16'h0007;
  localparam logic [15:0] WriteIds = 16'h0D00;
`endif

  always @(posedge clk_i) begin
    if (rst_ni && since_reset >= 8) begin
      if (arvalid)
        check(arcache == 4'b0011 && arprot == 3'b000 && ReadIds[arid], $sformatf(
              "axi AR id %0d cache %b prot %b", arid, arcache, arprot));
      if (awvalid)
        check(awcache == 4'b0011 && awprot == 3'b000 && WriteIds[awid], $sformatf(
              "axi AW id %0d cache %b prot %b", awid, awcache, awprot));
    end
  end

  // pin reset of the engine; the interconnect goes with it unless told otherwise
  task automatic pin_reset(int unsigned length = 5, bit with_memory = 1);
    rst_ni <= 1'b0;
    if (with_memory) mem_rst_ni <= 1'b0;
    syn_rst_ni <= 1'b0;
    repeat (length) @(posedge clk_i);
    rst_ni <= 1'b1;
    mem_rst_ni <= 1'b1;
    syn_rst_ni <= 1'b1;
  endtask

  // watchdog of the testbench
  longint unsigned cycle_limit;

  always @(posedge clk_i) begin
    if (cycle_limit != 0 && cycle > cycle_limit) begin
      $display("FAIL %s: testbench watchdog after %0d cycles (%0d errors before)", test_name,
               cycle, errors);
      $fatal(1);
    end
  end

  task automatic finish_test();
    string codes;
    codes = "";
    foreach (u_env.code_count[code])
      codes = {codes, $sformatf(" %02h:%0d", code, u_env.code_count[code])};
    $display(
        "cover: reads outstanding %0d, writes outstanding %0d, interleaved read beats %0d, error responses %0d read %0d write",
        u_mem.max_reads_out, u_mem.max_writes_out, u_mem.interleaved_beats, u_mem.read_errors,
        u_mem.write_errors);
    $display(
        "cover: responses ok %0d aborted %0d ended %0d, double context writes %0d, on one context %0d, completion codes%s",
        u_syn.status_count[0], u_syn.status_count[1], u_syn.status_count[2], ctx_double_writes,
        ctx_same_writes, codes);
    $display(
        "checked: %0d jobs completed, %0d responses, context banks of %0d jobs after %0d blocks, %0d context reads",
        u_env.completed, u_syn.answered, ctx_jobs_checked, ctx_blocks_checked, ctx_reads_checked);
    $display("checked: %0d saved sets, %0d saved-set write bursts, %0d saved-set reads",
             u_env.sets_checked, u_mem.set_write_bursts, u_mem.set_reads_checked);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
  endtask

  initial begin
    bit found;
    longint unsigned limit;

    // a simulator that models an asynchronous reset only on its edge leaves a flop that
    // starts at 0 unreset until the first clock, so checks wait for that clock
    $assertoff(0, tb_top.u_dut);
    rst_ni = 1'b1;
    mem_rst_ni = 1'b1;
    syn_rst_ni = 1'b1;
    #2;
    rst_ni = 1'b0;
    mem_rst_ni = 1'b0;
    syn_rst_ni = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    if (!$value$plusargs("CYCLES=%d", limit)) limit = DefaultTestCycles;
    cycle_limit = limit;
    $display("test %s seed %0d", test_name, test_seed);

    u_mem.seed(test_seed);
    u_apb.seed(test_seed);
    u_syn.seed(test_seed);
    u_env.setup(test_seed);

    repeat (2) @(posedge clk_i);
    $asserton(0, tb_top.u_dut);
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    mem_rst_ni <= 1'b1;
    syn_rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    found = 0;
    if (!found) u_test_basic.run(test_name, found);
    if (!found) u_test_func.run(test_name, found);
    if (!found) u_test_err.run(test_name, found);
    if (!found) u_test_reset.run(test_name, found);
    if (!found) u_test_perf.run(test_name, found);
    if (!found) u_test_enc.run(test_name, found);
    if (!found) u_test_saved.run(test_name, found);
    if (!found) u_test_perf_avc.run(test_name, found);
    if (!found) u_test_bursts.run(test_name, found);
    if (!found) u_test_cover.run(test_name, found);
    if (!found) u_test_review.run(test_name, found);
    if (!found) u_test_stress.run(test_name, found);
    if (!found) u_test_repair_bus.run(test_name, found);
    if (!found) u_test_repair_order.run(test_name, found);
    if (!found) u_test_repair_err.run(test_name, found);
    if (!found) u_test_repair_walk.run(test_name, found);
    if (!found) u_test_repair_range.run(test_name, found);
    if (!found) u_test_repair_unit.run(test_name, found);
    if (!found) u_test_repair_abort.run(test_name, found);
    if (!found) fail($sformatf("no test named %s", test_name));
    finish_test();
  end

endmodule
