module slp_tb_apb_host
  import slp_pkg::*;
  import slp_tb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [ApbDataW-1:0] pwdata_o,
    output logic [         3:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic                pready_i,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pslverr_i
);

  localparam int unsigned WaitLimit = 64;

  // The specification bounds the first high pready from below only, so waits are
  // accepted this long after the pin reset; reset_pin measures the figure.
  localparam int unsigned ResetWaitCycles = 8;

  bit busy = 0;
  int unsigned transfers = 0;
  int unsigned wait_states = 0;
  int unsigned idle_pct = 0;
  bit allow_waits = 0;
  int unsigned rst_high_cycles = 0;
  longint unsigned last_done_cycle = 0;
  slp_rng rng = new(64'hA9B);

  initial begin
    psel_o = 0;
    penable_o = 0;
    pwrite_o = 0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) rst_high_cycles <= 0;
    else if (rst_high_cycles < 1000) rst_high_cycles <= rst_high_cycles + 1;
  end

  function automatic void seed(longint unsigned value);
    rng = new(value ^ 64'h0A0B);
  endfunction

  // transfers live in a class, so that Verilator compiles them once
  class slp_tb_apb_requester;

    // one transfer; the access phase waits for pready, which may be low only in reset
    task transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                  input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                  output bit slverr);
      int unsigned waits;
      bit in_reset;

      while (busy) @(posedge clk_i);
      busy = 1;
      if (idle_pct != 0) while (rng.chance(idle_pct)) @(posedge clk_i);

      psel_o <= 1;
      penable_o <= 0;
      pwrite_o <= write;
      paddr_o <= addr;
      pwdata_o <= write ? wdata : ApbDataW'(rng.next());
      pstrb_o <= write ? 4'hF : 4'h0;
      @(posedge clk_i);
      penable_o <= 1;

      waits = 0;
      in_reset = 0;
      forever begin
        @(posedge clk_i);
        if (!rst_ni || rst_high_cycles < ResetWaitCycles) in_reset = 1;
        if (pready_i === 1'b1) break;
        check(pready_i === 1'b0, $sformatf("apb: pready unknown at %h", addr));
        waits++;
        if (waits > WaitLimit && rst_ni) begin
          fail($sformatf("apb: no pready for %0d cycles at %h", waits, addr));
          break;
        end
      end

      if (!in_reset && !allow_waits && waits != 0) begin
        wait_states += waits;
        fail($sformatf("apb: %0d wait states at %h outside reset", waits, addr));
      end
      rdata  = prdata_i;
      slverr = pslverr_i;
      check(!$isunknown(pslverr_i), $sformatf("apb: pslverr unknown at %h", addr));
      if (!write && !pslverr_i)
        check(!$isunknown(prdata_i), $sformatf("apb: read data unknown at %h", addr));

      psel_o <= 0;
      penable_o <= 0;
      transfers++;
      last_done_cycle = cycle;
      busy = 0;
    endtask

    task write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
      logic [ApbDataW-1:0] unused;
      bit slverr;
      transfer(1, addr, data, unused, slverr);
      check(!slverr, $sformatf("apb: write of %h to %h got pslverr", data, addr));
    endtask

    task read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
      bit slverr;
      transfer(0, addr, '0, data, slverr);
      check(!slverr, $sformatf("apb: read of %h got pslverr", addr));
    endtask

    task write_status(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                      output bit slverr);
      logic [ApbDataW-1:0] unused;
      transfer(1, addr, data, unused, slverr);
    endtask

    task read_status(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                     output bit slverr);
      transfer(0, addr, '0, data, slverr);
    endtask
  endclass

  slp_tb_apb_requester requester = new();

  task automatic transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                          input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                          output bit slverr);
    requester.transfer(write, addr, wdata, rdata, slverr);
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    requester.write(addr, data);
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    requester.read(addr, data);
  endtask

  task automatic write_status(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                              output bit slverr);
    requester.write_status(addr, data, slverr);
  endtask

  task automatic read_status(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                             output bit slverr);
    requester.read_status(addr, data, slverr);
  endtask

  // protocol rules seen from the requester
  logic setup_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      setup_q <= 0;
    end else begin
      setup_q <= psel_o && !penable_o;
      if (setup_q) check(psel_o && penable_o, "apb: setup phase not followed by the access phase");
    end
  end

endmodule
