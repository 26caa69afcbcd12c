module tb_rdo_cross;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

  logic clk_i;
  logic rst_ni;

  // apb of each block
  logic rdo_psel;
  logic rdo_penable;
  logic rdo_pwrite;
  logic [ApbAddrW-1:0] rdo_paddr;
  logic [ApbDataW-1:0] rdo_pwdata;
  logic [3:0] rdo_pstrb;
  logic [2:0] rdo_pprot;
  logic rdo_pready;
  logic [ApbDataW-1:0] rdo_prdata;
  logic rdo_pslverr;

  logic enc_psel;
  logic enc_penable;
  logic enc_pwrite;
  logic [ApbAddrW-1:0] enc_paddr;
  logic [ApbDataW-1:0] enc_pwdata;
  logic [3:0] enc_pstrb;
  logic [2:0] enc_pprot;
  logic enc_pready;
  logic [ApbDataW-1:0] enc_prdata;
  logic enc_pslverr;

  // axi manager outputs of each block, index 0 slp_rdo and 1 slp_cabac_enc
  logic [1:0][AxiIdW-1:0] awid;
  logic [1:0][AddrW-1:0] awaddr;
  logic [1:0][7:0] awlen;
  logic [1:0][2:0] awsize;
  logic [1:0][1:0] awburst;
  logic [1:0][3:0] awcache;
  logic [1:0][2:0] awprot;
  logic [1:0] awvalid;
  logic [1:0][AxiDataW-1:0] wdata;
  logic [1:0][AxiStrbW-1:0] wstrb;
  logic [1:0] wlast;
  logic [1:0] wvalid;
  logic [1:0] bready;
  logic [1:0][AxiIdW-1:0] arid;
  logic [1:0][AddrW-1:0] araddr;
  logic [1:0][7:0] arlen;
  logic [1:0][2:0] arsize;
  logic [1:0][1:0] arburst;
  logic [1:0][3:0] arcache;
  logic [1:0][2:0] arprot;
  logic [1:0] arvalid;
  logic [1:0] rready;

  // memory side, and what each block sees of it
  logic mem_awready;
  logic mem_wready;
  logic [AxiIdW-1:0] mem_bid;
  logic [1:0] mem_bresp;
  logic mem_bvalid;
  logic mem_arready;
  logic [AxiIdW-1:0] mem_rid;
  logic [AxiDataW-1:0] mem_rdata;
  logic [1:0] mem_rresp;
  logic mem_rlast;
  logic mem_rvalid;
  logic [1:0] awready;
  logic [1:0] wready;
  logic [1:0] bvalid;
  logic [1:0] arready;
  logic [1:0] rvalid;

  logic rdo_irq;
  logic enc_irq;

  // request and result streams of slp_rdo
  logic req_valid;
  logic req_ready;
  slp_rdo_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  slp_rdo_rsp_t rsp;

  // syntax port of slp_cabac_enc
  logic syn_req_valid;
  logic syn_req_ready;
  slp_syn_req_t syn_req;
  logic syn_rsp_valid;
  logic syn_rsp_ready;
  slp_syn_rsp_t syn_rsp;

  initial begin
    clk_i = 1'b0;
    #4;
    forever #1 clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  slp_rdo u_rdo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (rdo_psel),
      .penable_i    (rdo_penable),
      .pwrite_i     (rdo_pwrite),
      .paddr_i      (rdo_paddr),
      .pwdata_i     (rdo_pwdata),
      .pstrb_i      (rdo_pstrb),
      .pprot_i      (rdo_pprot),
      .pready_o     (rdo_pready),
      .prdata_o     (rdo_prdata),
      .pslverr_o    (rdo_pslverr),
      .axi_awid_o   (awid[0]),
      .axi_awaddr_o (awaddr[0]),
      .axi_awlen_o  (awlen[0]),
      .axi_awsize_o (awsize[0]),
      .axi_awburst_o(awburst[0]),
      .axi_awcache_o(awcache[0]),
      .axi_awprot_o (awprot[0]),
      .axi_awvalid_o(awvalid[0]),
      .axi_awready_i(awready[0]),
      .axi_wdata_o  (wdata[0]),
      .axi_wstrb_o  (wstrb[0]),
      .axi_wlast_o  (wlast[0]),
      .axi_wvalid_o (wvalid[0]),
      .axi_wready_i (wready[0]),
      .axi_bid_i    (mem_bid),
      .axi_bresp_i  (mem_bresp),
      .axi_bvalid_i (bvalid[0]),
      .axi_bready_o (bready[0]),
      .axi_arid_o   (arid[0]),
      .axi_araddr_o (araddr[0]),
      .axi_arlen_o  (arlen[0]),
      .axi_arsize_o (arsize[0]),
      .axi_arburst_o(arburst[0]),
      .axi_arcache_o(arcache[0]),
      .axi_arprot_o (arprot[0]),
      .axi_arvalid_o(arvalid[0]),
      .axi_arready_i(arready[0]),
      .axi_rid_i    (mem_rid),
      .axi_rdata_i  (mem_rdata),
      .axi_rresp_i  (mem_rresp),
      .axi_rlast_i  (mem_rlast),
      .axi_rvalid_i (rvalid[0]),
      .axi_rready_o (rready[0]),
      .irq_o        (rdo_irq),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid),
      .rsp_ready_i  (rsp_ready),
      .rsp_o        (rsp)
  );

  slp_cabac_enc u_enc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (enc_psel),
      .penable_i      (enc_penable),
      .pwrite_i       (enc_pwrite),
      .paddr_i        (enc_paddr),
      .pwdata_i       (enc_pwdata),
      .pstrb_i        (enc_pstrb),
      .pprot_i        (enc_pprot),
      .pready_o       (enc_pready),
      .prdata_o       (enc_prdata),
      .pslverr_o      (enc_pslverr),
      .axi_awid_o     (awid[1]),
      .axi_awaddr_o   (awaddr[1]),
      .axi_awlen_o    (awlen[1]),
      .axi_awsize_o   (awsize[1]),
      .axi_awburst_o  (awburst[1]),
      .axi_awcache_o  (awcache[1]),
      .axi_awprot_o   (awprot[1]),
      .axi_awvalid_o  (awvalid[1]),
      .axi_awready_i  (awready[1]),
      .axi_wdata_o    (wdata[1]),
      .axi_wstrb_o    (wstrb[1]),
      .axi_wlast_o    (wlast[1]),
      .axi_wvalid_o   (wvalid[1]),
      .axi_wready_i   (wready[1]),
      .axi_bid_i      (mem_bid),
      .axi_bresp_i    (mem_bresp),
      .axi_bvalid_i   (bvalid[1]),
      .axi_bready_o   (bready[1]),
      .axi_arid_o     (arid[1]),
      .axi_araddr_o   (araddr[1]),
      .axi_arlen_o    (arlen[1]),
      .axi_arsize_o   (arsize[1]),
      .axi_arburst_o  (arburst[1]),
      .axi_arcache_o  (arcache[1]),
      .axi_arprot_o   (arprot[1]),
      .axi_arvalid_o  (arvalid[1]),
      .axi_arready_i  (arready[1]),
      .axi_rid_i      (mem_rid),
      .axi_rdata_i    (mem_rdata),
      .axi_rresp_i    (mem_rresp),
      .axi_rlast_i    (mem_rlast),
      .axi_rvalid_i   (rvalid[1]),
      .axi_rready_o   (rready[1]),
      .irq_o          (enc_irq),
      .syn_req_valid_i(syn_req_valid),
      .syn_req_ready_o(syn_req_ready),
      .syn_req_i      (syn_req),
      .syn_rsp_valid_o(syn_rsp_valid),
      .syn_rsp_ready_i(syn_rsp_ready),
      .syn_rsp_o      (syn_rsp)
  );

  // One memory behind a switch. Both blocks read sets with ID 1 and write them with
  // ID 11, so the test hands the memory to one block at a time, with the bus idle.
  int unsigned owner = 0;

  always_comb begin
    awready = '0;
    wready = '0;
    bvalid = '0;
    arready = '0;
    rvalid = '0;
    awready[owner] = mem_awready;
    wready[owner] = mem_wready;
    bvalid[owner] = mem_bvalid;
    arready[owner] = mem_arready;
    rvalid[owner] = mem_rvalid;
  end

  slp_tb_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (awid[owner]),
      .awaddr_i (awaddr[owner]),
      .awlen_i  (awlen[owner]),
      .awsize_i (awsize[owner]),
      .awburst_i(awburst[owner]),
      .awvalid_i(awvalid[owner]),
      .awready_o(mem_awready),
      .wdata_i  (wdata[owner]),
      .wstrb_i  (wstrb[owner]),
      .wlast_i  (wlast[owner]),
      .wvalid_i (wvalid[owner]),
      .wready_o (mem_wready),
      .bid_o    (mem_bid),
      .bresp_o  (mem_bresp),
      .bvalid_o (mem_bvalid),
      .bready_i (bready[owner]),
      .arid_i   (arid[owner]),
      .araddr_i (araddr[owner]),
      .arlen_i  (arlen[owner]),
      .arsize_i (arsize[owner]),
      .arburst_i(arburst[owner]),
      .arvalid_i(arvalid[owner]),
      .arready_o(mem_arready),
      .rid_o    (mem_rid),
      .rdata_o  (mem_rdata),
      .rresp_o  (mem_rresp),
      .rlast_o  (mem_rlast),
      .rvalid_o (mem_rvalid),
      .rready_i (rready[owner])
  );

  // the block without the memory must not start a burst
  always @(posedge clk_i) begin
    if (rst_ni && cycle > 8) begin
      check(!(arvalid[1-owner] || awvalid[1-owner] || wvalid[1-owner]), $sformatf(
            "%s starts a burst while the memory belongs to the other block",
            (owner == 0) ? "slp_cabac_enc" : "slp_rdo"));
    end
  end

  // One APB requester reaches either block. Verilator shares the requester class of
  // the host module between instances, so a second host would drive the first's pins.
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  int unsigned apb_target = 0;

  assign rdo_psel = psel && apb_target == 0;
  assign enc_psel = psel && apb_target == 1;
  assign rdo_penable = penable;
  assign enc_penable = penable;
  assign rdo_pwrite = pwrite;
  assign enc_pwrite = pwrite;
  assign rdo_paddr = paddr;
  assign enc_paddr = paddr;
  assign rdo_pwdata = pwdata;
  assign enc_pwdata = pwdata;
  assign rdo_pstrb = pstrb;
  assign enc_pstrb = pstrb;
  assign rdo_pprot = pprot;
  assign enc_pprot = pprot;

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
      .pready_i ((apb_target == 0) ? rdo_pready : enc_pready),
      .prdata_i ((apb_target == 0) ? rdo_prdata : enc_prdata),
      .pslverr_i((apb_target == 0) ? rdo_pslverr : enc_pslverr)
  );

  slp_tb_syn_driver u_syn (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_o(syn_req_valid),
      .req_ready_i(syn_req_ready),
      .req_o      (syn_req),
      .rsp_valid_i(syn_rsp_valid),
      .rsp_ready_o(syn_rsp_ready),
      .rsp_i      (syn_rsp)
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

  slp_rdo_test_cross u_test ();

  longint unsigned cycle_limit = 2_000_000;

  always @(posedge clk_i) begin
    if (cycle > cycle_limit) begin
      $display("FAIL %s: testbench watchdog after %0d cycles (%0d errors before)", test_name,
               cycle, errors);
      $fatal(1);
    end
  end

  task automatic finish_test();
    $display("checked: %0d results, %0d encoder responses, %0d saved sets", results_checked,
             u_syn.answered, u_test.sets_checked);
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

    $assertoff(0, tb_rdo_cross.u_rdo);
    $assertoff(0, tb_rdo_cross.u_enc);
    rst_ni = 1'b1;
    #2;
    rst_ni = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rdo_cross";
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    $display("test %s seed %0d", test_name, test_seed);
    u_mem.seed(test_seed);
    u_apb.seed(test_seed);
    u_syn.seed(test_seed);
    u_req.seed(test_seed);
    u_rsp.seed(test_seed);

    repeat (2) @(posedge clk_i);
    $asserton(0, tb_rdo_cross.u_rdo);
    $asserton(0, tb_rdo_cross.u_enc);
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (8) @(posedge clk_i);

    found = 0;
    u_test.run(test_name, found);
    if (!found) fail($sformatf("no test named %s", test_name));
    finish_test();
  end

endmodule
