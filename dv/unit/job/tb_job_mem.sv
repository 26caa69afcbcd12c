module tb_job_mem
  import slp_pkg::*;
  import tb_job_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [AxiIdW-1:0] awid_i,
    input logic [AddrW-1:0] awaddr_i,
    input logic [7:0] awlen_i,
    input logic [2:0] awsize_i,
    input logic [1:0] awburst_i,
    input logic awvalid_i,
    output logic awready_o,
    input logic [AxiDataW-1:0] wdata_i,
    input logic [AxiStrbW-1:0] wstrb_i,
    input logic wlast_i,
    input logic wvalid_i,
    output logic wready_o,
    output logic [AxiIdW-1:0] bid_o,
    output logic [1:0] bresp_o,
    output logic bvalid_o,
    input logic bready_i,
    input logic [AxiIdW-1:0] arid_i,
    input logic [AddrW-1:0] araddr_i,
    input logic [7:0] arlen_i,
    input logic [2:0] arsize_i,
    input logic [1:0] arburst_i,
    input logic arvalid_i,
    output logic arready_o,
    output logic [AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [1:0] rresp_o,
    output logic rlast_o,
    output logic rvalid_o,
    input logic rready_i
);

  typedef struct {
    logic [AddrW-1:0] lo;
    logic [AddrW-1:0] hi;
    bit on_read;
    bit on_write;
    logic [1:0] resp;
    int unsigned delay;
    bit hang;
  } region_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0] addr;
    int unsigned beats;
    longint unsigned due;
    logic [1:0] resp;
    bit hang;
  } burst_t;

  logic [7:0] mem[logic [AddrW-1:0]];
  region_t regions[$];
  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  longint unsigned now;
  int unsigned rd_beat;
  int unsigned wr_beat;
  int unsigned ready_pct = 70;
  int unsigned max_latency = 24;
  int unsigned protocol_errors = 0;
  int unsigned reads = 0;
  int unsigned writes = 0;

  // backdoor
  function automatic logic [7:0] peek(input logic [AddrW-1:0] addr);
    return mem.exists(addr) ? mem[addr] : fill_byte(addr);
  endfunction

  function automatic void poke(input logic [AddrW-1:0] addr, input logic [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic logic [31:0] peek32(input logic [AddrW-1:0] addr);
    return {peek(addr + 3), peek(addr + 2), peek(addr + 1), peek(addr)};
  endfunction

  function automatic void poke32(input logic [AddrW-1:0] addr, input logic [31:0] value);
    for (int i = 0; i < 4; i++) begin
      poke(addr + AddrW'(i), value[8*i+:8]);
    end
  endfunction

  function automatic void add_region(input logic [AddrW-1:0] lo, input logic [AddrW-1:0] hi,
                                     input bit on_read, input bit on_write, input logic [1:0] resp,
                                     input int unsigned delay, input bit hang);
    region_t r;
    r.lo = lo;
    r.hi = hi;
    r.on_read = on_read;
    r.on_write = on_write;
    r.resp = resp;
    r.delay = delay;
    r.hang = hang;
    regions.push_back(r);
  endfunction

  function automatic void clear_regions();
    regions.delete();
  endfunction

  function automatic void classify(input logic [AddrW-1:0] addr, input int unsigned beats,
                                   input bit write, output logic [1:0] resp,
                                   output int unsigned delay, output bit hang);
    logic [AddrW-1:0] last;
    last  = addr + AddrW'(16 * beats - 1);
    resp  = AxiRespOkay;
    delay = 0;
    hang  = 1'b0;
    foreach (regions[i]) begin
      if ((write ? regions[i].on_write : regions[i].on_read) && (addr <= regions[i].hi) &&
          (last >= regions[i].lo)) begin
        if (regions[i].resp != AxiRespOkay) begin
          resp = regions[i].resp;
        end
        delay = delay + regions[i].delay;
        hang  = hang || regions[i].hang;
      end
    end
  endfunction

  function automatic void check_burst(input logic [AddrW-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst);
    if ((size != 3'd4) || (burst != 2'b01) || (len > 8'd15) || (addr[3:0] != 4'd0) ||
        ((32'(addr[11:4]) + 32'(len)) > 255)) begin
      protocol_errors++;
      $error("tb_job_mem: bad burst addr %h len %0d size %0d burst %0d", addr, len, size, burst);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      rd_beat = 0;
      wr_beat = 0;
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
      now = 0;
    end else begin
      burst_t b;
      logic [1:0] resp;
      int unsigned delay;
      bit hang;
      now++;

      // read address
      if (arvalid_i && arready_o) begin
        check_burst(araddr_i, arlen_i, arsize_i, arburst_i);
        classify(araddr_i, 32'(arlen_i) + 1, 1'b0, resp, delay, hang);
        b.id = arid_i;
        b.addr = araddr_i;
        b.beats = 32'(arlen_i) + 1;
        b.due = now + 64'($urandom_range(max_latency)) + 64'(delay);
        b.resp = resp;
        b.hang = hang;
        rd_q.push_back(b);
        reads++;
      end
      arready_o <= ($urandom_range(99) < ready_pct);

      // read data, in order
      if (rvalid_o && rready_i) begin
        rd_beat++;
        if (rd_beat == rd_q[0].beats) begin
          void'(rd_q.pop_front());
          rd_beat = 0;
        end
      end
      if (!(rvalid_o && !rready_i)) begin
        if ((rd_q.size() != 0) && !rd_q[0].hang && (now >= rd_q[0].due) && ($urandom_range(
                99
            ) < 85)) begin
          rvalid_o <= 1'b1;
          rid_o <= rd_q[0].id;
          rresp_o <= rd_q[0].resp;
          rlast_o <= (rd_beat + 1 == rd_q[0].beats);
          for (int i = 0; i < 16; i++) begin
            rdata_o[8*i+:8] <= peek(rd_q[0].addr + AddrW'(16 * rd_beat + i));
          end
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // write address and data
      if (awvalid_i && awready_o) begin
        check_burst(awaddr_i, awlen_i, awsize_i, awburst_i);
        classify(awaddr_i, 32'(awlen_i) + 1, 1'b1, resp, delay, hang);
        b.id = awid_i;
        b.addr = awaddr_i;
        b.beats = 32'(awlen_i) + 1;
        b.due = 64'(delay);
        b.resp = resp;
        b.hang = hang;
        aw_q.push_back(b);
        writes++;
      end
      awready_o <= ($urandom_range(99) < ready_pct);

      if (wvalid_i && wready_o) begin
        if (aw_q.size() == 0) begin
          protocol_errors++;
          $error("tb_job_mem: W beat before its AW");
        end else begin
          if (aw_q[0].resp == AxiRespOkay) begin
            for (int i = 0; i < 16; i++) begin
              if (wstrb_i[i]) begin
                poke(aw_q[0].addr + AddrW'(16 * wr_beat + i), wdata_i[8*i+:8]);
              end
            end
          end
          if (wlast_i != (wr_beat + 1 == aw_q[0].beats)) begin
            protocol_errors++;
            $error("tb_job_mem: WLAST at beat %0d of %0d", wr_beat + 1, aw_q[0].beats);
          end
          if (wlast_i) begin
            b = aw_q.pop_front();
            b.due = now + 64'($urandom_range(max_latency)) + b.due;
            b_q.push_back(b);
            wr_beat = 0;
          end else begin
            wr_beat++;
          end
        end
      end
      wready_o <= (aw_q.size() != 0) && ($urandom_range(99) < ready_pct);

      // write responses, in order
      if (bvalid_o && bready_i) begin
        void'(b_q.pop_front());
      end
      if (!(bvalid_o && !bready_i)) begin
        if ((b_q.size() != 0) && !b_q[0].hang && (now >= b_q[0].due) && ($urandom_range(
                99
            ) < 80)) begin
          bvalid_o <= 1'b1;
          bid_o <= b_q[0].id;
          bresp_o <= b_q[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
