module slp_rdo_mem
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tbl_load_i,
    input logic [AddrW-1:0] table_base_i,
    input logic [31:0] bus_timeout_i,
    output logic tbl_done_o,
    output logic tbl_error_o,
    output logic loading_o,
    output logic base_valid_o,
    output logic bus_hang_o,
    output slp_rdo_err_ev_t err_o,
    output logic idle_o,
    input slp_rdo_cmd_t cmd_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    output logic mem_hold_o,
    output slp_rdo_rsp_t mem_rsp_o,
    output logic mem_rsp_valid_o,
    input logic mem_rsp_ready_i,
    output logic mem_rsp_pending_o,
    output slp_rdo_base_beat_t base_wr_o,
    output logic base_wr_valid_o,
    output logic [SetBeatW-1:0] base_rd_index_o,
    input logic [StatesPerBeat-1:0][StateW-1:0] base_rd_i,
    output logic tbl_start_o,
    output slp_rdo_tbl_beat_t tbl_beat_o,
    output logic tbl_beat_valid_o,
    output logic tbl_end_o,
    output logic tbl_ok_o,
    input logic tbl_busy_i,
    output logic [AxiIdW-1:0] axi_awid_o,
    output logic [AddrW-1:0] axi_awaddr_o,
    output logic [7:0] axi_awlen_o,
    output logic [2:0] axi_awsize_o,
    output logic [1:0] axi_awburst_o,
    output logic [3:0] axi_awcache_o,
    output logic [2:0] axi_awprot_o,
    output logic axi_awvalid_o,
    input logic axi_awready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic axi_wlast_o,
    output logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic [AxiIdW-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    output logic axi_bready_o,
    output logic [AxiIdW-1:0] axi_arid_o,
    output logic [AddrW-1:0] axi_araddr_o,
    output logic [7:0] axi_arlen_o,
    output logic [2:0] axi_arsize_o,
    output logic [1:0] axi_arburst_o,
    output logic [3:0] axi_arcache_o,
    output logic [2:0] axi_arprot_o,
    output logic axi_arvalid_o,
    input logic axi_arready_i,
    input logic [AxiIdW-1:0] axi_rid_i,
    input logic [AxiDataW-1:0] axi_rdata_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    output logic axi_rready_o
);

  `include "slp_assert.svh"

  localparam int unsigned BeatAddrW = AddrW - 4;
  localparam int unsigned ReadCountW = SetBeatW + 1;
  localparam int unsigned PageBeatW = 8;
  localparam int unsigned BurstW = 5;
  localparam int unsigned RspDepth = 2;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);

  typedef enum logic [2:0] {
    FrontIdle,
    FrontWait,
    FrontRead,
    FrontCopy,
    FrontLoad,
    FrontLoadEnd,
    FrontLoadBusy
  } front_e;

  // result queue entry; a tracked save takes its status from its write responses
  typedef struct packed {
    slp_rdo_rsp_e kind;
    slp_rdo_err_e status;
    logic tracked;
  } entry_t;

  front_e front_q;
  logic live_q;
  logic cmd_valid_q;
  slp_rdo_cmd_t cmd_q;
  logic [BeatAddrW-1:0] cmd_base_q;
  logic hang_q;
  logic base_valid_q;
  logic tbl_start_q;
  logic tbl_done_q;
  logic tbl_error_q;
  logic tbl_ok_q;
  slp_rdo_err_ev_t err_q;

  logic [BeatAddrW-1:0] rd_addr_q;
  logic [ReadCountW-1:0] rd_left_q;
  logic [ReadCountW-1:0] rd_expect_q;
  logic [ReadCountW-1:0] rd_index_q;
  logic rd_error_q;
  logic ar_valid_q;
  logic [BeatAddrW-1:0] ar_addr_q;
  logic [BurstW-1:0] ar_beats_q;

  logic r_valid_q;
  logic [AxiDataW-1:0] r_data_q;
  logic r_error_q;
  logic r_last_q;

  logic hang_now;
  logic rd_expired;
  logic wr_expired;
  logic cmd_take;
  logic cmd_start;
  logic cmd_bus;
  logic load_ok;
  logic load_take;
  logic reads;
  logic [8:0] init_block;
  logic [BeatAddrW-1:0] init_beat;
  logic [PageBeatW:0] to_page;
  logic [BurstW-1:0] burst_beats;
  logic ar_load;
  logic r_take;
  logic r_good;
  logic rd_last;
  logic rd_active;
  logic rd_empty;
  logic rd_full;

  logic push;
  entry_t push_entry;
  logic rsp_ready;
  logic rsp_valid;
  entry_t head;
  logic [RspCountW-1:0] rsp_count;
  logic rsp_pop;
  slp_rdo_err_e out_status;

  logic wr_free;
  logic wr_copy_done;
  logic wr_done;
  logic save_done;
  logic save_error;
  logic wr_idle;
  logic setup_start;
  logic save_start;

  // commands one at a time; a save needs the write buffer unless the bus has hung
  assign cmd_ready_o = live_q && !cmd_valid_q && (front_q == FrontIdle) &&
      (rsp_count < RspCountW'(RspDepth)) && (hang_q || wr_free);
  assign cmd_take = cmd_valid_i && cmd_ready_o;

  // a taken command is carried out from its register in the next cycle, so nothing but the
  // register itself sees cmd_i. one taken with a load waits for the load to end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
      cmd_base_q <= '0;
    end else if (cmd_take) begin
      cmd_valid_q <= 1'b1;
      cmd_q <= cmd_i;
      cmd_base_q <= table_base_i[AddrW-1:4];
    end else if (cmd_start) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign cmd_start = cmd_valid_q && (front_q == FrontIdle);
  assign reads = (cmd_q.source != SrcKeep);

  // the registers pass on a load only while the block is idle, so this refusal is a backstop
  assign load_ok = live_q && (front_q == FrontIdle) && (rsp_count == '0) && !cmd_valid_q && !hang_q;
  assign load_take = tbl_load_i && load_ok;

  // initial-state block of the setup, or the saved set
  assign init_block = {cmd_q.standard[0], cmd_q.init_type, cmd_q.slice_qp};
  assign init_beat = cmd_base_q + BeatAddrW'({10'(init_block) + 10'd2, 5'b0});

  assign hang_now = hang_q || rd_expired || wr_expired;

  // a setup that reads and a save of a valid base go to the bus, the rest answer at once
  assign cmd_bus = cmd_valid_q && (cmd_q.err == RdoOk) && !hang_q &&
      ((cmd_q.kind == CmdSetup) ? reads : base_valid_q);
  assign setup_start = cmd_start && cmd_bus && (cmd_q.kind == CmdSetup);
  assign save_start = cmd_start && cmd_bus && (cmd_q.kind == CmdSave);

  // front sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= FrontIdle;
      live_q <= 1'b0;
      hang_q <= 1'b0;
      base_valid_q <= 1'b0;
      tbl_start_q <= 1'b0;
      tbl_done_q <= 1'b0;
      tbl_error_q <= 1'b0;
      tbl_ok_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      tbl_start_q <= 1'b0;
      tbl_done_q <= 1'b0;
      tbl_error_q <= 1'b0;
      if (rd_expired || wr_expired) begin
        hang_q <= 1'b1;
      end

      case (front_q)
        FrontIdle: begin
          if (load_take) begin
            front_q <= FrontLoad;
            tbl_start_q <= 1'b1;
          end else if (setup_start) begin
            front_q <= FrontWait;
          end else if (save_start) begin
            front_q <= FrontCopy;
          end
        end
        FrontWait: begin
          if (hang_now) begin
            front_q <= FrontIdle;
          end else if (wr_done) begin
            front_q <= FrontRead;
            base_valid_q <= 1'b0;
          end
        end
        FrontRead: begin
          if (hang_now) begin
            front_q <= FrontIdle;
            base_valid_q <= 1'b0;
          end else if (rd_last) begin
            front_q <= FrontIdle;
            base_valid_q <= !rd_error_q && !r_error_q;
          end
        end
        FrontCopy: begin
          if (wr_copy_done) begin
            front_q <= FrontIdle;
          end
        end
        FrontLoad: begin
          if (hang_now || rd_last) begin
            front_q  <= FrontLoadEnd;
            tbl_ok_q <= !hang_now && !rd_error_q && !r_error_q;
          end
        end
        FrontLoadEnd: begin
          front_q <= FrontLoadBusy;
        end
        FrontLoadBusy: begin
          if (!tbl_busy_i) begin
            front_q <= FrontIdle;
            tbl_done_q <= tbl_ok_q;
            tbl_error_q <= !tbl_ok_q;
          end
        end
        default: front_q <= FrontIdle;
      endcase

      // refused load
      if (tbl_load_i && !load_ok) begin
        tbl_error_q <= 1'b1;
      end
    end
  end

  // read bursts: 16 beats at most, split at every 4 KB page
  assign rd_active = (front_q == FrontRead) || (front_q == FrontLoad);
  assign to_page   = (PageBeatW + 1)'(1 << PageBeatW) - {1'b0, rd_addr_q[PageBeatW-1:0]};

  always_comb begin
    burst_beats = BurstW'(MaxBurstBeats);
    if (rd_left_q < ReadCountW'(MaxBurstBeats)) begin
      burst_beats = BurstW'(rd_left_q);
    end
    if (to_page < (PageBeatW + 1)'(burst_beats)) begin
      burst_beats = BurstW'(to_page);
    end
  end

  assign ar_load = rd_active && !hang_now && (rd_left_q != '0) && (!ar_valid_q || axi_arready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_addr_q   <= '0;
      rd_left_q   <= '0;
      rd_expect_q <= '0;
      rd_index_q  <= '0;
      rd_error_q  <= 1'b0;
      ar_valid_q  <= 1'b0;
      ar_addr_q   <= '0;
      ar_beats_q  <= '0;
    end else begin
      if (load_take) begin
        rd_addr_q   <= table_base_i[AddrW-1:4] + BeatAddrW'(RdoTableFirstBeat);
        rd_left_q   <= ReadCountW'(RdoTableBeats);
        rd_expect_q <= ReadCountW'(RdoTableBeats);
        rd_index_q  <= '0;
        rd_error_q  <= 1'b0;
      end else if (setup_start) begin
        rd_addr_q   <= (cmd_q.source == SrcInit) ? init_beat : cmd_q.addr[AddrW-1:4];
        rd_left_q   <= ReadCountW'(SetBeats);
        rd_expect_q <= ReadCountW'(SetBeats);
        rd_index_q  <= '0;
        rd_error_q  <= 1'b0;
      end else begin
        if (ar_load) begin
          rd_addr_q <= rd_addr_q + BeatAddrW'(burst_beats);
          rd_left_q <= rd_left_q - ReadCountW'(burst_beats);
        end
        if (r_take) begin
          rd_expect_q <= rd_expect_q - 1'b1;
          rd_index_q  <= rd_index_q + 1'b1;
          if (r_error_q) begin
            rd_error_q <= 1'b1;
          end
        end
      end

      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= rd_addr_q;
        ar_beats_q <= burst_beats;
      end else if (axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  // R beats, registered at the pins; every read has room in the base or the cost rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rvalid_i && axi_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rvalid_i) begin
      r_data_q  <= axi_rdata_i;
      r_error_q <= axi_rresp_i[1];
      r_last_q  <= axi_rlast_i;
    end
  end

  // late beats after a hang are taken and dropped
  assign r_take  = r_valid_q && !hang_q && (rd_expect_q != '0);
  assign r_good  = r_take && !r_error_q && !rd_error_q;
  assign rd_last = r_take && (rd_expect_q == ReadCountW'(1));

  slp_rdo_mem_age #(
      .Depth(4)
  ) u_rd_age (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_i   (ar_load),
      .pop_i    (r_take && r_last_q),
      .timeout_i(bus_timeout_i),
      .full_o   (rd_full),
      .empty_o  (rd_empty),
      .expired_o(rd_expired)
  );

  // base beats, bit 7 of each byte dropped
  always_comb begin
    base_wr_o.index = rd_index_q[SetBeatW-1:0];
    for (int i = 0; i < StatesPerBeat; i++) begin
      base_wr_o.states[i] = r_data_q[8*i+:StateW];
    end
  end

  assign base_wr_valid_o = r_good && (front_q == FrontRead);

  // table beats, indexed from the start of the image
  assign tbl_beat_o.index = 6'(RdoTableFirstBeat) + 6'(rd_index_q);
  assign tbl_beat_o.data = r_data_q;
  assign tbl_beat_valid_o = r_good && (front_q == FrontLoad);
  assign tbl_start_o = tbl_start_q;
  assign tbl_end_o = (front_q == FrontLoadEnd);
  assign tbl_ok_o = tbl_ok_q;
  assign tbl_done_o = tbl_done_q;
  assign tbl_error_o = tbl_error_q;
  assign loading_o = (front_q == FrontLoad) || (front_q == FrontLoadEnd) ||
      (front_q == FrontLoadBusy);

  // results, in command order
  always_comb begin
    push = 1'b0;
    push_entry.kind = (cmd_q.kind == CmdSave) ? RspSave : RspSetup;
    push_entry.status = RdoOk;
    push_entry.tracked = 1'b0;
    if (cmd_start && !cmd_bus) begin
      push = 1'b1;
      if (cmd_q.err != RdoOk) begin
        push_entry.status = cmd_q.err;
      end else if (cmd_q.kind == CmdSetup && !reads) begin
        push_entry.status = RdoOk;
      end else if (hang_q) begin
        push_entry.status = RdoErrBusTimeout;
      end else begin
        push_entry.status = RdoErrBase;
      end
    end
    case (front_q)
      FrontWait: begin
        if (hang_now) begin
          push = 1'b1;
          push_entry.kind = RspSetup;
          push_entry.status = RdoErrBusTimeout;
        end
      end
      FrontRead: begin
        if (hang_now || rd_last) begin
          push = 1'b1;
          push_entry.kind = RspSetup;
          if (hang_now) begin
            push_entry.status = RdoErrBusTimeout;
          end else if (rd_error_q || r_error_q) begin
            push_entry.status = RdoErrAxiRead;
          end
        end
      end
      FrontCopy: begin
        if (wr_copy_done) begin
          push = 1'b1;
          push_entry.kind = RspSave;
          push_entry.tracked = 1'b1;
        end
      end
      default: ;
    endcase
  end

  slp_fifo #(
      .Width        ($bits(entry_t)),
      .Depth        (RspDepth),
      .PushUnchecked(1'b1)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push),
      .push_ready_o(rsp_ready),
      .push_data_i (push_entry),
      .pop_valid_o (rsp_valid),
      .pop_ready_i (rsp_pop),
      .pop_data_o  (head),
      .count_o     (rsp_count)
  );

  // a tracked save answers once both write responses are in, or with the hang
  always_comb begin
    out_status = head.status;
    if (head.tracked) begin
      if (save_done) begin
        out_status = save_error ? RdoErrAxiWrite : RdoOk;
      end else begin
        out_status = RdoErrBusTimeout;
      end
    end
  end

  assign mem_rsp_valid_o = rsp_valid && (!head.tracked || save_done || hang_q);
  assign rsp_pop = mem_rsp_valid_o && mem_rsp_ready_i;

  always_comb begin
    mem_rsp_o = '0;
    mem_rsp_o.kind = head.kind;
    mem_rsp_o.status = out_status;
  end

  // one error event per result that is not RdoOk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= rsp_pop && (out_status != RdoOk);
      err_q.code  <= out_status;
      err_q.tag   <= '0;
    end
  end

  slp_rdo_mem_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hang_i         (hang_q),
      .bus_timeout_i  (bus_timeout_i),
      .save_i         (save_start),
      .save_addr_i    (cmd_q.addr),
      .free_o         (wr_free),
      .copy_done_o    (wr_copy_done),
      .base_rd_index_o(base_rd_index_o),
      .base_rd_i      (base_rd_i),
      .writes_done_o  (wr_done),
      .save_done_o    (save_done),
      .save_error_o   (save_error),
      .save_pop_i     (rsp_pop && head.tracked),
      .expired_o      (wr_expired),
      .idle_o         (wr_idle),
      .axi_awid_o     (axi_awid_o),
      .axi_awaddr_o   (axi_awaddr_o),
      .axi_awlen_o    (axi_awlen_o),
      .axi_awsize_o   (axi_awsize_o),
      .axi_awburst_o  (axi_awburst_o),
      .axi_awcache_o  (axi_awcache_o),
      .axi_awprot_o   (axi_awprot_o),
      .axi_awvalid_o  (axi_awvalid_o),
      .axi_awready_i  (axi_awready_i),
      .axi_wdata_o    (axi_wdata_o),
      .axi_wstrb_o    (axi_wstrb_o),
      .axi_wlast_o    (axi_wlast_o),
      .axi_wvalid_o   (axi_wvalid_o),
      .axi_wready_i   (axi_wready_i),
      .axi_bid_i      (axi_bid_i),
      .axi_bresp_i    (axi_bresp_i),
      .axi_bvalid_i   (axi_bvalid_i),
      .axi_bready_o   (axi_bready_o)
  );

  // AXI read channels
  assign axi_arid_o = RdoIdRead;
  assign axi_araddr_o = {ar_addr_q, 4'b0};
  assign axi_arlen_o = 8'(ar_beats_q - 1'b1);
  assign axi_arsize_o = 3'd4;
  assign axi_arburst_o = 2'b01;
  assign axi_arcache_o = 4'b0011;
  assign axi_arprot_o = 3'b000;
  assign axi_arvalid_o = ar_valid_q;
  assign axi_rready_o = live_q;

  // status
  assign mem_hold_o = cmd_bus || (front_q == FrontWait) || (front_q == FrontRead) ||
      (front_q == FrontCopy);
  assign mem_rsp_pending_o = cmd_valid_q || mem_hold_o || (rsp_count != '0);
  assign base_valid_o = base_valid_q;
  assign bus_hang_o = hang_q;
  assign err_o = err_q;
  assign idle_o = (front_q == FrontIdle) && !cmd_valid_q && (rsp_count == '0) &&
      (hang_q || (wr_idle && rd_empty));

  logic [3:0] unused_base;
  logic [AxiIdW-1:0] unused_rid;
  logic unused_rresp;
  logic unused_rsp_ready;
  assign unused_base = table_base_i[3:0];
  assign unused_rid = axi_rid_i;
  assign unused_rresp = axi_rresp_i[0];
  assign unused_rsp_ready = rsp_ready;

  `SLP_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_i, cmd_ready_o, cmd_i)
  `SLP_ASSERT_HANDSHAKE(rsp_handshake, mem_rsp_valid_o, mem_rsp_ready_i, mem_rsp_o)
  `SLP_ASSERT_HANDSHAKE(ar_handshake, axi_arvalid_o, axi_arready_i, {axi_araddr_o, axi_arlen_o})
  `SLP_ASSERT(rsp_push_room, push |-> rsp_ready)
  `SLP_ASSERT(r_id, axi_rvalid_i |-> axi_rid_i == RdoIdRead)
  `SLP_ASSERT(r_expected, r_valid_q && !hang_q |-> rd_expect_q != '0)
  `SLP_ASSERT(ar_in_page, axi_arvalid_o |-> ({1'b0, axi_araddr_o[11:4]} + 9'(axi_arlen_o) < 9'd256))
  `SLP_ASSERT(ar_room, ar_load |-> !rd_full)
  `SLP_ASSERT(save_aligned, save_start |-> cmd_q.addr[SavedAlignBits-1:0] == '0)
  `SLP_ASSERT(load_apart_from_command, load_take |-> !cmd_start)
  `SLP_ASSERT(rready_high, live_q |-> axi_rready_o)
  `SLP_ASSERT(no_base_write_outside_read, base_wr_valid_o |-> mem_hold_o)
  `SLP_ASSERT_KNOWN(rsp_valid_known, mem_rsp_valid_o)
  `SLP_ASSERT_KNOWN(cmd_ready_known, cmd_ready_o)

endmodule
