module axi_mem
  import slp_pkg::*;
  import axi_tb_pkg::*;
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

  // settings, written by the testbench
  int unsigned lat_min = 2;
  int unsigned lat_max = 40;
  int unsigned long_pct = 10;
  int unsigned long_lat = 100;
  int unsigned ar_pct = 70;
  int unsigned aw_pct = 70;
  int unsigned w_pct = 70;
  int unsigned r_pct = 70;
  int unsigned b_pct = 70;
  bit err_enable = 1'b0;
  int unsigned rng = 32'h1234_5678;

  // observations, read by the testbench
  longint unsigned cycle = 0;
  int unsigned rd_out;
  int unsigned wr_out;
  int unsigned rd_out_max;
  int unsigned wr_out_max;
  int unsigned id_out[16];
  int unsigned id_out_max[16];
  int unsigned rd_bursts;
  int unsigned wr_bursts;
  err_event_t err_log[$];
  aw_event_t aw_log[$];
  wr_event_t wr_log[$];

  typedef struct {
    addr_t addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned ready_cycle;
    longint unsigned valid_cycle;
    bit hang;
    bit err_seen;
  } rd_burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    addr_t addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned valid_cycle;
    logic [1:0] resp;
    bit hang;
  } wr_burst_t;

  typedef struct {
    addr_t addr;
    logic [1:0] resp;
    longint unsigned ready_cycle;
    longint unsigned valid_cycle;
    bit hang;
  } b_entry_t;

  rd_burst_t rd_q[16][$];
  wr_burst_t aw_q[$];
  b_entry_t b_q[16][$];
  bit ar_seen;
  bit aw_seen;
  longint unsigned ar_since;
  longint unsigned aw_since;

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
    if (chance(long_pct)) begin
      return longint'(long_lat);
    end
    return longint'(lat_min + rand32() % (lat_max - lat_min + 1));
  endfunction

  function automatic void check_attr(string ch, logic [2:0] size, logic [1:0] burst,
                                     logic [3:0] cache, logic [2:0] prot, addr_t addr,
                                     int unsigned len);
    if (size != 3'd4 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000) begin
      $error("axi_mem: %s attributes size %0d burst %0d cache %0h prot %0d", ch, size, burst,
             cache, prot);
    end
    if (len > 15) begin
      $error("axi_mem: %s length %0d beats", ch, len + 1);
    end
    if (addr[3:0] != 0) begin
      $error("axi_mem: %s address %h not beat aligned", ch, addr);
    end
    if ((addr & 12'hFFF) + 16 * (len + 1) > 4096) begin
      $error("axi_mem: %s burst at %h of %0d beats crosses 4 KB", ch, addr, len + 1);
    end
  endfunction

  // every transaction that has not completed
  function automatic void open_txns(ref open_txn_t list[$]);
    open_txn_t t;
    list.delete();
    for (int id = 0; id < 16; id++) begin
      for (int i = 0; i < rd_q[id].size(); i++) begin
        t.write = 1'b0;
        t.id = 4'(id);
        t.addr = rd_q[id][i].addr;
        t.valid_cycle = rd_q[id][i].valid_cycle;
        list.push_back(t);
      end
    end
    foreach (aw_q[i]) begin
      t.write = 1'b1;
      t.id = aw_q[i].id;
      t.addr = aw_q[i].addr;
      t.valid_cycle = aw_q[i].valid_cycle;
      list.push_back(t);
    end
    for (int id = 0; id < 16; id++) begin
      for (int i = 0; i < b_q[id].size(); i++) begin
        t.write = 1'b1;
        t.id = 4'(id);
        t.addr = b_q[id][i].addr;
        t.valid_cycle = b_q[id][i].valid_cycle;
        list.push_back(t);
      end
    end
  endfunction

  function automatic void clear_state();
    for (int id = 0; id < 16; id++) begin
      rd_q[id].delete();
      b_q[id].delete();
      id_out[id] = 0;
    end
    aw_q.delete();
    rd_out = 0;
    wr_out = 0;
    ar_seen = 0;
    aw_seen = 0;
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
      int unsigned pick[$];

      cycle = cycle + 1;

      // AR
      if (arvalid_i && !ar_seen) begin
        ar_seen = 1'b1;
        ar_since = cycle;
      end
      if (arvalid_i && arready_o) begin
        rd_burst_t b;
        check_attr("AR", arsize_i, arburst_i, arcache_i, arprot_i, addr_t'(araddr_i),
                   int'(arlen_i));
        b.addr = addr_t'(araddr_i);
        b.len = int'(arlen_i);
        b.beat = 0;
        b.ready_cycle = cycle + latency();
        b.valid_cycle = ar_since;
        b.hang = is_hang(b.addr);
        b.err_seen = 1'b0;
        rd_q[arid_i].push_back(b);
        rd_out++;
        rd_bursts++;
        id_out[arid_i]++;
        if (id_out[arid_i] > id_out_max[arid_i]) begin
          id_out_max[arid_i] = id_out[arid_i];
        end
        if (rd_out > rd_out_max) begin
          rd_out_max = rd_out;
        end
        if (rd_out > ReadBurstsMax) begin
          $error("axi_mem: %0d read bursts in flight", rd_out);
        end
        ar_seen = 1'b0;
      end
      arready_o <= chance(ar_pct);

      // R, interleaved by ID at beat granularity
      if (rvalid_o && rready_i) begin
        rd_burst_t b;
        b = rd_q[rid_o][0];
        if (rresp_o[1] && !b.err_seen) begin
          err_log.push_back('{write: 1'b0, id: rid_o, addr: b.addr});
          rd_q[rid_o][0].err_seen = 1'b1;
        end
        if (b.beat == b.len) begin
          void'(rd_q[rid_o].pop_front());
          rd_out--;
          id_out[rid_o]--;
        end else begin
          rd_q[rid_o][0].beat = b.beat + 1;
        end
      end
      if (!rvalid_o || rready_i) begin
        pick.delete();
        for (int id = 0; id < 16; id++) begin
          if (rd_q[id].size() != 0 && !rd_q[id][0].hang && rd_q[id][0].ready_cycle <= cycle) begin
            pick.push_back(id);
          end
        end
        if (pick.size() != 0 && chance(r_pct)) begin
          int id;
          rd_burst_t b;
          addr_t a;
          logic [AxiDataW-1:0] data;
          id = pick[rand32()%pick.size()];
          b = rd_q[id][0];
          a = b.addr + 16 * b.beat;
          for (int i = 0; i < 16; i++) begin
            data[8*i+:8] = pattern(a + addr_t'(i));
          end
          rvalid_o <= 1'b1;
          rid_o <= 4'(id);
          rdata_o <= data;
          rresp_o <= err_resp(a, 1'b0, err_enable);
          rlast_o <= (b.beat == b.len);
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // AW
      if (awvalid_i && !aw_seen) begin
        aw_seen = 1'b1;
        aw_since = cycle;
      end
      if (awvalid_i && awready_o) begin
        wr_burst_t w;
        check_attr("AW", awsize_i, awburst_i, awcache_i, awprot_i, addr_t'(awaddr_i),
                   int'(awlen_i));
        w.id = awid_i;
        w.addr = addr_t'(awaddr_i);
        w.len = int'(awlen_i);
        w.beat = 0;
        w.valid_cycle = aw_since;
        w.resp = 2'b00;
        for (int i = 0; i <= w.len; i++) begin
          if (w.resp == 2'b00) begin
            w.resp = err_resp(w.addr + addr_t'(16 * i), 1'b1, err_enable);
          end
        end
        w.hang = is_hang(w.addr);
        aw_q.push_back(w);
        aw_log.push_back('{id: w.id, addr: w.addr, len: w.len, valid_cycle: w.valid_cycle});
        wr_out++;
        wr_bursts++;
        id_out[awid_i]++;
        if (id_out[awid_i] > id_out_max[awid_i]) begin
          id_out_max[awid_i] = id_out[awid_i];
        end
        if (wr_out > wr_out_max) begin
          wr_out_max = wr_out;
        end
        if (wr_out > WriteBurstsMax) begin
          $error("axi_mem: %0d write bursts in flight", wr_out);
        end
        aw_seen = 1'b0;
      end
      awready_o <= chance(aw_pct);

      // W, taken only behind an accepted AW
      if (wvalid_i && wready_o) begin
        wr_burst_t w;
        if (aw_q.size() == 0) begin
          $error("axi_mem: W beat without AW");
        end else begin
          w = aw_q[0];
          if (wlast_i != (w.beat == w.len)) begin
            $error("axi_mem: WLAST %0d at beat %0d of %0d", wlast_i, w.beat, w.len + 1);
          end
          for (int i = 0; i < 16; i++) begin
            if (wstrb_i[i]) begin
              wr_log.push_back('{id: w.id, addr: w.addr + addr_t'(16 * w.beat + i),
                                 data: wdata_i[8*i+:8], valid_cycle: w.valid_cycle});
            end
          end
          if (w.beat == w.len) begin
            b_q[w.id].push_back('{addr: w.addr, resp: w.resp, ready_cycle: cycle + latency(),
                                  valid_cycle: w.valid_cycle, hang: w.hang});
            void'(aw_q.pop_front());
          end else begin
            aw_q[0].beat = w.beat + 1;
          end
        end
      end
      wready_o <= (aw_q.size() != 0) && chance(w_pct);

      // B
      if (bvalid_o && bready_i) begin
        b_entry_t e;
        e = b_q[bid_o].pop_front();
        if (e.resp[1]) begin
          err_log.push_back('{write: 1'b1, id: bid_o, addr: e.addr});
        end
        wr_out--;
        id_out[bid_o]--;
      end
      if (!bvalid_o || bready_i) begin
        pick.delete();
        for (int id = 0; id < 16; id++) begin
          if (b_q[id].size() != 0 && !b_q[id][0].hang && b_q[id][0].ready_cycle <= cycle) begin
            pick.push_back(id);
          end
        end
        if (pick.size() != 0 && chance(b_pct)) begin
          int id;
          id = pick[rand32()%pick.size()];
          bvalid_o <= 1'b1;
          bid_o <= 4'(id);
          bresp_o <= b_q[id][0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
