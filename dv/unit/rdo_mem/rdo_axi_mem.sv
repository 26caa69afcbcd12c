// AXI4 memory with a byte store, random latency and ready, and error and hang injection
module rdo_axi_mem
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [   AddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic [         3:0] awcache_i,
    input  logic [         2:0] awprot_i,
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [AxiStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    output logic [  AxiIdW-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,
    input  logic [  AxiIdW-1:0] arid_i,
    input  logic [   AddrW-1:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    input  logic [         3:0] arcache_i,
    input  logic [         2:0] arprot_i,
    input  logic                arvalid_i,
    output logic                arready_o,
    output logic [  AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  typedef logic [AddrW-1:0] addr_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    int unsigned beat;
    longint unsigned ready_cycle;
    bit hang;
  } rd_burst_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    int unsigned beat;
    logic [1:0] resp;
    bit hang;
    logic [7:0] data[$];
  } wr_burst_t;

  // settings, written by the testbench
  int unsigned lat_min = 1;
  int unsigned lat_max = 30;
  int unsigned ready_pct = 70;
  int unsigned resp_pct = 70;
  longint unsigned late_cycles = 0;
  addr_t rd_err_beats[$];
  addr_t wr_err_bursts[$];
  addr_t rd_hang_bursts[$];
  addr_t wr_hang_bursts[$];
  bit stop_accept = 1'b0;
  int unsigned rng = 32'h2545_F491;

  // observations, read by the testbench
  longint unsigned cycle = 0;
  int unsigned late_beats = 0;
  int unsigned errors = 0;
  logic [7:0] store[addr_t];

  rd_burst_t rd_q[$];
  wr_burst_t aw_q[$];
  wr_burst_t b_q[$];
  longint unsigned b_ready[$];

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  function automatic longint unsigned latency();
    return longint'(lat_min + rand32() % (lat_max - lat_min + 1));
  endfunction

  // contents of a byte never written: a hash of its address, bit 7 included
  function automatic logic [7:0] fill(addr_t a);
    logic [31:0] x;
    x = 32'(a) * 32'h9E37_79B9 ^ 32'(a >> 32);
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    return x[23:16] ^ x[7:0];
  endfunction

  function automatic logic [7:0] peek(addr_t a);
    return store.exists(a) ? store[a] : fill(a);
  endfunction

  function automatic bit listed(ref addr_t list[$], input addr_t a);
    foreach (list[i]) begin
      if (list[i] == a) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("rdo_axi_mem: %s", msg);
  endfunction

  function automatic void check_attr(string ch, logic [AxiIdW-1:0] id, logic [AxiIdW-1:0] want,
                                     logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                     logic [2:0] prot, addr_t addr, int unsigned beats);
    if (id != want) begin
      fail($sformatf("%s id %0d", ch, id));
    end
    if (size != 3'd4 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000) begin
      fail($sformatf("%s attributes size %0d burst %0d cache %0h prot %0d", ch, size, burst,
                     cache, prot));
    end
    if (beats > 16) begin
      fail($sformatf("%s of %0d beats", ch, beats));
    end
    if (addr[3:0] != 0) begin
      fail($sformatf("%s at %h not beat aligned", ch, addr));
    end
    if (32'(addr[11:0]) + 16 * beats > 4096) begin
      fail($sformatf("%s at %h of %0d beats crosses 4 KB", ch, addr, beats));
    end
  endfunction

  function automatic void clear_state();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    b_ready.delete();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
    end else begin
      cycle = cycle + 1;

      // AR
      if (arvalid_i && arready_o) begin
        rd_burst_t b;
        b.addr = araddr_i;
        b.beats = int'(arlen_i) + 1;
        b.beat = 0;
        b.ready_cycle = cycle + latency();
        b.hang = listed(rd_hang_bursts, b.addr);
        if (b.hang && late_cycles != 0) begin
          b.ready_cycle = cycle + late_cycles;
          b.hang = 1'b0;
        end
        check_attr("AR", arid_i, RdoIdRead, arsize_i, arburst_i, arcache_i, arprot_i, b.addr,
                   b.beats);
        rd_q.push_back(b);
      end
      arready_o <= !stop_accept && chance(ready_pct);

      // R, in order
      if (rvalid_o && rready_i) begin
        if (rd_q[0].beat + 1 == rd_q[0].beats) begin
          void'(rd_q.pop_front());
        end else begin
          rd_q[0].beat++;
        end
      end
      if (!rvalid_o || rready_i) begin
        if (rd_q.size() != 0 && !rd_q[0].hang && rd_q[0].ready_cycle <= cycle &&
            chance(resp_pct)) begin
          addr_t a;
          a = rd_q[0].addr + addr_t'(16 * rd_q[0].beat);
          for (int i = 0; i < 16; i++) begin
            rdata_o[8*i+:8] <= peek(a + addr_t'(i));
          end
          rvalid_o <= 1'b1;
          rid_o <= RdoIdRead;
          rresp_o <= listed(rd_err_beats, a) ? ((rand32() % 2) ? 2'b10 : 2'b11) : 2'b00;
          rlast_o <= (rd_q[0].beat + 1 == rd_q[0].beats);
          if (late_cycles != 0 && listed(rd_hang_bursts, rd_q[0].addr)) begin
            late_beats++;
          end
        end else begin
          rvalid_o <= 1'b0;
        end
      end
      if (rvalid_o && !rready_i) begin
        fail("R held back by RREADY");
      end

      // AW
      if (awvalid_i && awready_o) begin
        wr_burst_t w;
        w.addr = awaddr_i;
        w.beats = int'(awlen_i) + 1;
        w.beat = 0;
        w.resp = listed(wr_err_bursts, w.addr) ? ((rand32() % 2) ? 2'b10 : 2'b11) : 2'b00;
        w.hang = listed(wr_hang_bursts, w.addr);
        w.data.delete();
        check_attr("AW", awid_i, RdoIdWrite, awsize_i, awburst_i, awcache_i, awprot_i, w.addr,
                   w.beats);
        aw_q.push_back(w);
      end
      awready_o <= !stop_accept && chance(ready_pct);

      // W, taken only behind an accepted AW; the data lands with the B response
      if (wvalid_i && wready_o) begin
        if (aw_q.size() == 0) begin
          fail("W beat without AW");
        end else begin
          if (wlast_i != (aw_q[0].beat + 1 == aw_q[0].beats)) begin
            fail($sformatf("WLAST %0d at beat %0d of %0d", wlast_i, aw_q[0].beat, aw_q[0].beats));
          end
          if (wstrb_i != '1) begin
            fail($sformatf("WSTRB %h", wstrb_i));
          end
          for (int i = 0; i < 16; i++) begin
            aw_q[0].data.push_back(wdata_i[8*i+:8]);
          end
          if (aw_q[0].beat + 1 == aw_q[0].beats) begin
            wr_burst_t w;
            w = aw_q.pop_front();
            b_q.push_back(w);
            b_ready.push_back(w.hang ? (late_cycles != 0 ? cycle + late_cycles : '1) :
                                       cycle + latency());
          end else begin
            aw_q[0].beat++;
          end
        end
      end
      wready_o <= !stop_accept && (aw_q.size() != 0) && chance(ready_pct);

      // B, in order
      if (bvalid_o && bready_i) begin
        wr_burst_t w;
        w = b_q.pop_front();
        void'(b_ready.pop_front());
        if (w.resp == 2'b00) begin
          foreach (w.data[i]) begin
            store[w.addr+addr_t'(i)] = w.data[i];
          end
        end
      end
      if (!bvalid_o || bready_i) begin
        if (b_q.size() != 0 && b_ready[0] <= cycle && chance(resp_pct)) begin
          bvalid_o <= 1'b1;
          bid_o <= RdoIdWrite;
          bresp_o <= b_q[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
      if (bvalid_o && !bready_i) begin
        fail("B held back by BREADY");
      end
    end
  end

endmodule
