module slp_tb_axi_mem
  import slp_pkg::*;
  import slp_tb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [   AddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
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
    input  logic                arvalid_i,
    output logic                arready_o,
    output logic [  AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  localparam int unsigned NumIds = 1 << AxiIdW;
  localparam int unsigned SizeBeat = $clog2(BeatBytes);

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned beat;
    longint unsigned due;
    bit hang;
    logic [1:0] resp;
    bit deferred;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    bit last;
  } wbeat_t;

  // a write burst whose data lands in memory only with its B response
  class held_write;
    burst_t aw;
    wbeat_t beats[$];
  endclass

  // fault ranges: reads or writes touching [low, high] get resp, extra latency or no answer
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    bit write;
    logic [1:0] resp;
    bit hang;
    int unsigned extra_latency;
    int count;
  } fault_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } window_t;

  logic [7:0] mem[longint unsigned];
  fault_t faults[$];
  window_t windows[$];
  bit guard_writes = 0;

  burst_t rd_q[NumIds][$];
  burst_t aw_q[$];
  burst_t b_q[NumIds][$];
  wbeat_t w_q[$];
  int unsigned reads_out = 0;
  int unsigned writes_out = 0;
  int r_id = -1;
  int b_id = -1;

  // per ID: B responses held back, and data written only when B is sent
  bit hold_b[NumIds];
  bit commit_at_b[NumIds];
  held_write held_q[NumIds][$];

  // With pair_errors set, the first error beat of a read burst and an error B response wait
  // up to pair_wait cycles for each other and then go out in the same cycle.
  bit pair_errors = 0;
  int unsigned pair_wait = 20000;
  int unsigned paired_errors = 0;
  bit pair_go = 0;
  int pair_r_id = -1;
  int pair_b_id = -1;

  // saved-set writes without their B response, for the read-after-write monitor
  window_t open_sets[$];
  int unsigned sets_open_at_issue = 0;
  int unsigned set_write_bursts = 0;
  int unsigned set_bursts_done = 0;
  int unsigned set_reads_checked = 0;

  slp_rng rng = new(64'h51);
  slp_stretcher stretcher = new(64'h57E7);

  // statistics
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int unsigned read_errors = 0;
  int unsigned write_errors = 0;
  int unsigned max_reads_out = 0;
  int unsigned max_writes_out = 0;
  int unsigned interleaved_beats = 0;
  longint unsigned last_write_cycle = 0;

  // backdoor access
  function automatic void seed(longint unsigned value);
    rng = new(value ^ 64'hA5A5_0F0F);
    stretcher = new(value ^ 64'h57E7_0000);
  endfunction

  function automatic void write8(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned read8(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic void write_bytes(longint unsigned addr, byte unsigned bytes[$]);
    foreach (bytes[i]) mem[addr+i] = bytes[i];
  endfunction

  function automatic void read_bytes(input longint unsigned addr, input int unsigned count,
                                     output byte unsigned bytes[$]);
    bytes.delete();
    for (int unsigned i = 0; i < count; i++) bytes.push_back(read8(addr + i));
  endfunction

  function automatic void fill(longint unsigned addr, int unsigned count, byte unsigned value);
    for (int unsigned i = 0; i < count; i++) mem[addr+i] = value;
  endfunction

  function automatic logic [AxiDataW-1:0] read_beat(longint unsigned addr);
    logic [AxiDataW-1:0] data;
    for (int unsigned b = 0; b < BeatBytes; b++) data[8*b+:8] = read8(addr + b);
    return data;
  endfunction

  function automatic void add_fault(longint unsigned low, longint unsigned high, bit write,
                                    logic [1:0] resp, int count = -1, bit hang = 0,
                                    int unsigned extra_latency = 0);
    fault_t fault;
    fault = '{low, high, write, resp, hang, extra_latency, count};
    faults.push_back(fault);
  endfunction

  function automatic void clear_faults();
    faults.delete();
    foreach (hold_b[i]) hold_b[i] = 0;
  endfunction

  function automatic bit in_table(longint unsigned addr);
    return addr >= TableAddr && addr < TableAddr + slp_model_pkg::table_image_bytes();
  endfunction

  function automatic longint unsigned read_end(longint unsigned addr, logic [7:0] len);
    return (addr & ~longint'(BeatBytes - 1)) + (longint'(len) + 1) * BeatBytes - 1;
  endfunction

  // W beats of a saved-set burst are buffered here but the burst is not complete
  function automatic bit set_burst_partial();
    return aw_q.size() != 0 && aw_q[0].id == IdSnapWr && w_q.size() != 0
        && w_q.size() < aw_q[0].beats;
  endfunction

  function automatic void allow_writes(longint unsigned low, longint unsigned high);
    window_t window;
    window = '{low, high};
    windows.push_back(window);
    guard_writes = 1;
  endfunction

  function automatic void clear_windows();
    windows.delete();
    guard_writes = 0;
  endfunction

  function automatic bit idle();
    return reads_out == 0 && writes_out == 0 && w_q.size() == 0;
  endfunction

  // the first fault that a burst meets; its count runs down per burst
  function automatic bit match_fault(input bit write, input longint unsigned low,
                                     input longint unsigned high, output fault_t hit);
    foreach (faults[i]) begin
      if (faults[i].write == write && faults[i].count != 0 && low <= faults[i].high &&
          high >= faults[i].low) begin
        hit = faults[i];
        if (faults[i].count > 0) faults[i].count--;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic longint unsigned latency(bit write);
    if (write) return rng.range(mem_cfg.wr_lat_min, mem_cfg.wr_lat_max);
    return rng.range(mem_cfg.rd_lat_min, mem_cfg.rd_lat_max);
  endfunction

  function automatic void check_burst(string name, logic [AxiIdW-1:0] id, longint unsigned addr,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    longint unsigned first;
    longint unsigned last;
    first = addr;
    last  = (addr & ~longint'(BeatBytes - 1)) + (longint'(len) + 1) * BeatBytes - 1;
    check(int'(len) < MaxBurstBeats, $sformatf(
          "axi %s id %0d addr %h: burst of %0d beats, limit %0d",
          name,
          id,
          addr,
          len + 1,
          MaxBurstBeats
          ));
    check(size == 3'(SizeBeat), $sformatf("axi %s id %0d addr %h: size %0d", name, id, addr, size));
    check(burst == 2'b01, $sformatf("axi %s id %0d addr %h: burst type %0d", name, id, addr, burst
          ));
    check((first >> 12) == (last >> 12), $sformatf(
          "axi %s id %0d addr %h len %0d crosses a 4 KB boundary", name, id, addr, len));
  endfunction

  function automatic bit write_allowed(longint unsigned addr);
    if (!guard_writes) return 1;
    foreach (windows[i]) if (addr >= windows[i].low && addr <= windows[i].high) return 1;
    return 0;
  endfunction

  function automatic void apply_write(burst_t aw, wbeat_t beats[$]);
    longint unsigned base;
    base = aw.addr & ~longint'(BeatBytes - 1);
    if (aw.resp != AxiRespOkay) return;
    foreach (beats[i])
    for (int unsigned b = 0; b < BeatBytes; b++)
    if (beats[i].strb[b]) mem[base+i*BeatBytes+b] = beats[i].data[8*b+:8];
  endfunction

  // check a complete write burst, and write it unless it waits for its B response
  function automatic void commit_write(burst_t aw, wbeat_t beats[$]);
    longint unsigned base;
    longint unsigned addr;
    bit reported;
    reported = 0;
    base = aw.addr & ~longint'(BeatBytes - 1);
    foreach (beats[i])
    if (aw.id != IdSliceWr && beats[i].strb != '1 && !reported) begin
      fail($sformatf(
           "axi write id %0d addr %h: beat %0d with strobes %h", aw.id, aw.addr, i, beats[i].strb));
      reported = 1;
    end
    foreach (beats[i]) begin
      for (int unsigned b = 0; b < BeatBytes; b++) begin
        if (!beats[i].strb[b]) continue;
        addr = base + i * BeatBytes + b;
        if (i == 0 && addr < aw.addr)
          fail($sformatf("axi write id %0d addr %h: strobe below the start address", aw.id, aw.addr
               ));
        if (!write_allowed(addr) && !reported) begin
          fail($sformatf(
               "axi write id %0d addr %h: byte %h outside every output buffer", aw.id, aw.addr, addr
               ));
          reported = 1;
        end
      end
    end
    if (!aw.deferred) apply_write(aw, beats);
    last_write_cycle = cycle;
  endfunction

  // an R burst at its first beat with an error, or a B with an error, that may go out
  function automatic bit r_err_due(int id);
    return rd_q[id].size() != 0 && rd_q[id][0].due <= cycle && !rd_q[id][0].hang &&
        rd_q[id][0].resp[1] && rd_q[id][0].beat == 0;
  endfunction

  function automatic bit b_err_due(int id);
    return b_q[id].size() != 0 && b_q[id][0].due <= cycle && !b_q[id][0].hang && !hold_b[id] &&
        b_q[id][0].resp[1];
  endfunction

  // an error that waits for its partner in pair mode
  function automatic bit r_err_waits(int id);
    return pair_errors && r_err_due(id) && cycle < rd_q[id][0].due + pair_wait;
  endfunction

  function automatic bit b_err_waits(int id);
    return pair_errors && b_err_due(id) && cycle < b_q[id][0].due + pair_wait;
  endfunction

  // both response channels decide on the same pairing at the next edge
  always @(negedge clk_i) begin
    pair_r_id = -1;
    pair_b_id = -1;
    if (rst_ni && pair_errors && (!rvalid_o || rready_i) && (!bvalid_o || bready_i)) begin
      // a burst on the bus now moves on at the edge, so it is no candidate
      for (int i = 0; i < NumIds; i++) begin
        if (pair_r_id < 0 && r_err_due(i) && !(rvalid_o && r_id == i)) pair_r_id = i;
        if (pair_b_id < 0 && b_err_due(i) && !(bvalid_o && b_id == i)) pair_b_id = i;
      end
    end
    pair_go = (pair_r_id >= 0) && (pair_b_id >= 0);
  end

  // the engine takes every R beat and every B response from the third cycle after the reset
  localparam int unsigned ReadyCycle = 3;
  int unsigned since_reset = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      since_reset <= 0;
    end else begin
      if (since_reset >= ReadyCycle)
        check(rready_i === 1'b1 && bready_i === 1'b1, $sformatf(
              "axi RREADY %b BREADY %b low out of reset", rready_i, bready_i));
      else since_reset <= since_reset + 1;
    end
  end

  // handshake stability checks
  logic ar_held;
  logic aw_held;
  logic w_held;
  logic [AxiIdW+AddrW+8+3+2-1:0] ar_payload;
  logic [AxiIdW+AddrW+8+3+2-1:0] aw_payload;
  logic [AxiDataW+AxiStrbW:0] w_payload;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_held <= 0;
      aw_held <= 0;
      w_held  <= 0;
    end else begin
      if (ar_held) begin
        check(arvalid_i === 1'b1, "axi AR valid dropped before ready");
        check({arid_i, araddr_i, arlen_i, arsize_i, arburst_i} === ar_payload,
              "axi AR payload changed while waiting for ready");
      end
      if (aw_held) begin
        check(awvalid_i === 1'b1, "axi AW valid dropped before ready");
        check({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i} === aw_payload,
              "axi AW payload changed while waiting for ready");
      end
      if (w_held) begin
        check(wvalid_i === 1'b1, "axi W valid dropped before ready");
        check({wdata_i, wstrb_i, wlast_i} === w_payload, "axi W payload changed while waiting");
      end
      check(!$isunknown({arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i}),
            "axi valid or ready unknown");
      ar_held <= arvalid_i && !arready_o;
      aw_held <= awvalid_i && !awready_o;
      w_held <= wvalid_i && !wready_o;
      ar_payload <= {arid_i, araddr_i, arlen_i, arsize_i, arburst_i};
      aw_payload <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i};
      w_payload <= {wdata_i, wstrb_i, wlast_i};
    end
  end

  // read address and data
  always @(posedge clk_i) begin
    burst_t burst;
    fault_t hit;
    int eligible[$];
    int pick;
    longint unsigned base;
    bit ready;
    bit stall_ar;
    bit stall_r;

    if (!rst_ni) begin
      foreach (rd_q[i]) rd_q[i].delete();
      reads_out = 0;
      r_id = -1;
      arready_o <= 0;
      rvalid_o <= 0;
      rlast_o <= 0;
      rid_o <= '0;
      rresp_o <= '0;
      rdata_o <= '0;
    end else begin
      stall_ar = stretcher.held(StretchAr);
      stall_r  = stretcher.held(StretchR);

      // A set read is issued in the first cycle of ARVALID of its first burst and may
      // wait for ARREADY after that, so the ordering rule is judged on the writes open
      // in that cycle. Its second burst belongs to the same read.
      if (arvalid_i && !ar_held && araddr_i[$clog2(InitBlockBytes)-1:0] == 0)
        sets_open_at_issue = open_sets.size();
      if (arvalid_i && arready_o) begin
        check_burst("read", arid_i, araddr_i, arlen_i, arsize_i, arburst_i);
        // a saved-set read waits for the B response of every saved-set write
        if (arid_i == IdTable && !in_table(araddr_i)) begin
          set_reads_checked++;
          foreach (open_sets[i])
          if (araddr_i <= open_sets[i].high && read_end(araddr_i, arlen_i) >= open_sets[i].low)
            fail($sformatf(
                 "axi read id %0d addr %h overlaps the saved-set write at %h, which has no B response",
                 arid_i,
                 araddr_i,
                 open_sets[i].low
                 ));
          if (sets_open_at_issue != 0)
            fail($sformatf(
                 "axi saved-set read at %h issued while %0d saved-set bursts lack their B response",
                 araddr_i,
                 sets_open_at_issue
                 ));
        end
        burst.id = arid_i;
        burst.addr = araddr_i;
        burst.beats = arlen_i + 1;
        burst.beat = 0;
        burst.due = cycle + latency(0);
        burst.hang = 0;
        burst.resp = AxiRespOkay;
        if (match_fault(
                0,
                araddr_i,
                (araddr_i & ~longint'(BeatBytes - 1)) + burst.beats * BeatBytes - 1,
                hit
            )) begin
          burst.resp = hit.resp;
          burst.hang = hit.hang;
          burst.due += hit.extra_latency;
          if (hit.resp != AxiRespOkay) read_errors++;
        end
        rd_q[arid_i].push_back(burst);
        reads_out++;
        read_bursts++;
        if (reads_out > max_reads_out) max_reads_out = reads_out;
        check(reads_out <= ReadBurstsMax, $sformatf(
              "axi: %0d read bursts outstanding, limit %0d", reads_out, ReadBurstsMax));
      end

      if (rvalid_o && rready_i) begin
        rd_q[r_id][0].beat++;
        if (rd_q[r_id][0].beat == rd_q[r_id][0].beats) begin
          void'(rd_q[r_id].pop_front());
          reads_out--;
        end
      end

      if (!rvalid_o || rready_i) begin
        eligible.delete();
        for (int i = 0; i < NumIds; i++)
        if (rd_q[i].size() != 0 && rd_q[i][0].due <= cycle && !rd_q[i][0].hang &&
            (pair_go ? i == pair_r_id : !r_err_waits(i)))
          eligible.push_back(i);
        if (eligible.size() != 0 && (pair_go || (!stall_r && !rng.chance(mem_cfg.r_gap_pct)))) begin
          pick = eligible[rng.below(eligible.size())];
          foreach (eligible[i])
          if (eligible[i] == r_id && rd_q[r_id][0].beat != 0 && !rng.chance(mem_cfg.r_switch_pct))
            pick = r_id;
          if (r_id >= 0 && pick != r_id && rd_q[r_id].size() != 0 && rd_q[r_id][0].beat != 0)
            interleaved_beats++;
          r_id  = pick;
          burst = rd_q[pick][0];
          base  = (burst.addr & ~longint'(BeatBytes - 1)) + burst.beat * BeatBytes;
          rvalid_o <= 1;
          rid_o <= AxiIdW'(pick);
          rdata_o <= read_beat(base);
          rresp_o <= burst.resp;
          rlast_o <= (burst.beat + 1 == burst.beats);
        end else begin
          rvalid_o <= 0;
          rlast_o  <= 0;
        end
      end

      ready = rng.chance(mem_cfg.ar_ready_pct);
      arready_o <= ready && !stall_ar;
    end
  end

  // write address, data and response
  always @(posedge clk_i) begin
    burst_t burst;
    fault_t hit;
    wbeat_t beat;
    wbeat_t beats[$];
    held_write held;
    int eligible[$];
    int pick;
    int unsigned count;
    bit ready;
    bit stall_aw;
    bit stall_w;
    bit stall_b;

    if (!rst_ni) begin
      aw_q.delete();
      w_q.delete();
      foreach (b_q[i]) b_q[i].delete();
      foreach (held_q[i]) held_q[i].delete();
      open_sets.delete();
      writes_out = 0;
      b_id = -1;
      awready_o <= 0;
      wready_o <= 0;
      bvalid_o <= 0;
      bid_o <= '0;
      bresp_o <= '0;
    end else begin
      stall_aw = stretcher.held(StretchAw);
      stall_w  = stretcher.held(StretchW);
      stall_b  = stretcher.held(StretchB);
      if (awvalid_i && awready_o) begin
        check_burst("write", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i);
        burst.id = awid_i;
        burst.addr = awaddr_i;
        burst.beats = awlen_i + 1;
        burst.beat = 0;
        burst.due = 0;
        burst.hang = 0;
        burst.resp = AxiRespOkay;
        burst.deferred = 0;
        aw_q.push_back(burst);
        if (awid_i == IdSnapWr) begin
          open_sets.push_back(
              '{awaddr_i,
              (awaddr_i & ~longint'(BeatBytes - 1)) + (longint'(awlen_i) + 1) * BeatBytes - 1});
          set_write_bursts++;
        end
        writes_out++;
        write_bursts++;
        if (writes_out > max_writes_out) max_writes_out = writes_out;
        check(writes_out <= WriteBurstsMax, $sformatf(
              "axi: %0d write bursts outstanding, limit %0d", writes_out, WriteBurstsMax));
      end

      if (wvalid_i && wready_o) begin
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        w_q.push_back(beat);
      end

      // W data may lead its AW; match complete bursts in AW order
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        count = 0;
        while (count < w_q.size() && count < aw_q[0].beats) begin
          if (w_q[count].last != (count + 1 == aw_q[0].beats)) begin
            fail($sformatf(
                 "axi write id %0d addr %h: WLAST %0d on beat %0d of %0d",
                 aw_q[0].id,
                 aw_q[0].addr,
                 w_q[count].last,
                 count + 1,
                 aw_q[0].beats
                 ));
            w_q[count].last = (count + 1 == aw_q[0].beats);
          end
          count++;
        end
        if (count < aw_q[0].beats) break;
        burst = aw_q.pop_front();
        beats.delete();
        repeat (burst.beats) beats.push_back(w_q.pop_front());
        burst.due = cycle + latency(1);
        if (match_fault(
                1,
                burst.addr,
                (burst.addr & ~longint'(BeatBytes - 1)) + burst.beats * BeatBytes - 1,
                hit
            )) begin
          burst.resp = hit.resp;
          burst.hang = hit.hang;
          burst.due += hit.extra_latency;
          if (hit.resp != AxiRespOkay) write_errors++;
        end
        burst.deferred = commit_at_b[burst.id];
        commit_write(burst, beats);
        if (burst.deferred) begin
          held = new();
          held.aw = burst;
          held.beats = beats;
          held_q[burst.id].push_back(held);
        end
        if (burst.id == IdSnapWr) set_bursts_done++;
        b_q[burst.id].push_back(burst);
      end
      if (aw_q.size() == 0) begin
        foreach (w_q[i])
        if (w_q[i].last && i > MaxBurstBeats)
          fail("axi: W burst longer than the burst limit before its AW");
      end

      if (bvalid_o && bready_i) begin
        if (b_q[b_id][0].deferred) begin
          held = held_q[b_id].pop_front();
          apply_write(b_q[b_id][0], held.beats);
        end
        if (b_id == IdSnapWr) void'(open_sets.pop_front());
        void'(b_q[b_id].pop_front());
        writes_out--;
      end

      if (!bvalid_o || bready_i) begin
        eligible.delete();
        for (int i = 0; i < NumIds; i++)
        if (b_q[i].size() != 0 && b_q[i][0].due <= cycle && !b_q[i][0].hang && !hold_b[i] &&
            (pair_go ? i == pair_b_id : !b_err_waits(i)))
          eligible.push_back(i);
        if (pair_go) paired_errors++;
        if (eligible.size() != 0 && (pair_go || (!stall_b && !rng.chance(mem_cfg.b_gap_pct)))) begin
          pick = eligible[rng.below(eligible.size())];
          b_id = pick;
          bvalid_o <= 1;
          bid_o <= AxiIdW'(pick);
          bresp_o <= b_q[pick][0].resp;
        end else begin
          bvalid_o <= 0;
        end
      end

      ready = rng.chance(mem_cfg.aw_ready_pct);
      awready_o <= ready && !stall_aw;
      ready = rng.chance(mem_cfg.w_ready_pct);
      wready_o <= ready && !stall_w;
    end
  end

  // a response channel holds its beat until ready
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rvalid_o && !rready_i) check(rd_q[r_id].size() != 0, "axi model: R beat lost");
      if (bvalid_o && !bready_i) check(b_q[b_id].size() != 0, "axi model: B lost");
    end
  end

endmodule
