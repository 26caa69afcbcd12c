module axi_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic watch_pick_i,
    input logic axi_awready_i,
    input logic axi_wready_i,
    input logic [AxiIdW-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    input logic axi_arready_i,
    input logic [AxiIdW-1:0] axi_rid_i,
    input logic [AxiDataW-1:0] axi_rdata_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic drain_i,
    input logic [31:0] bus_timeout_i,
    input logic [RdStreams-1:0] rd_cmd_valid_i,
    input slp_stream_cmd_t [RdStreams-1:0] rd_cmd_i,
    input logic [RdStreams-1:0] rd_cancel_i,
    input logic [SlotW-1:0] rd_cancel_slot_i,
    input logic [RdStreams-1:0] rd_ready_i,
    input logic [WrStreams-1:0] wr_cmd_valid_i,
    input slp_stream_cmd_t [WrStreams-1:0] wr_cmd_i,
    input slp_rec_beat_t rec_beat_i,
    input logic rec_valid_i,
    input logic rec_end_i,
    input slp_byte_beat_t byte_beat_i,
    input logic byte_valid_i,
    input slp_cmpl_t cmpl_i,
    input logic cmpl_valid_i,
    input slp_snap_beat_t snap_beat_i,
    input logic snap_valid_i
);

  localparam int unsigned BurstsMax = 8;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned AddrPayloadW = AxiIdW + AddrW + 8 + 3 + 2 + 4 + 3;
  localparam int unsigned DataPayloadW = AxiDataW + AxiStrbW + 1;

  logic [AxiIdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic rready;
  logic idle;
  logic timeout;
  logic [SlotW-1:0] timeout_slot;
  logic [RdStreams-1:0] rd_cmd_ready;
  slp_rd_beat_t [RdStreams-1:0] rd_beat;
  logic [RdStreams-1:0] rd_valid;
  logic [WrStreams-1:0] wr_cmd_ready;
  logic rec_ready;
  logic byte_ready;
  logic cmpl_ready;
  logic snap_ready;
  logic snap_room;
  logic snap_pending;
  logic cmpl_done;
  logic cmpl_err;
  logic [31:0] rec_bytes;
  logic rec_overflow;
  logic [JobRing-1:0] wr_pending;
  slp_bus_errs_t bus_err;

  slp_axi u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_awid_o      (awid),
      .axi_awaddr_o    (awaddr),
      .axi_awlen_o     (awlen),
      .axi_awsize_o    (awsize),
      .axi_awburst_o   (awburst),
      .axi_awcache_o   (awcache),
      .axi_awprot_o    (awprot),
      .axi_awvalid_o   (awvalid),
      .axi_awready_i   (axi_awready_i),
      .axi_wdata_o     (wdata),
      .axi_wstrb_o     (wstrb),
      .axi_wlast_o     (wlast),
      .axi_wvalid_o    (wvalid),
      .axi_wready_i    (axi_wready_i),
      .axi_bid_i       (axi_bid_i),
      .axi_bresp_i     (axi_bresp_i),
      .axi_bvalid_i    (axi_bvalid_i),
      .axi_bready_o    (bready),
      .axi_arid_o      (arid),
      .axi_araddr_o    (araddr),
      .axi_arlen_o     (arlen),
      .axi_arsize_o    (arsize),
      .axi_arburst_o   (arburst),
      .axi_arcache_o   (arcache),
      .axi_arprot_o    (arprot),
      .axi_arvalid_o   (arvalid),
      .axi_arready_i   (axi_arready_i),
      .axi_rid_i       (axi_rid_i),
      .axi_rdata_i     (axi_rdata_i),
      .axi_rresp_i     (axi_rresp_i),
      .axi_rlast_i     (axi_rlast_i),
      .axi_rvalid_i    (axi_rvalid_i),
      .axi_rready_o    (rready),
      .drain_i         (drain_i),
      .idle_o          (idle),
      .bus_timeout_i   (bus_timeout_i),
      .timeout_o       (timeout),
      .timeout_slot_o  (timeout_slot),
      .rd_cmd_valid_i  (rd_cmd_valid_i),
      .rd_cmd_ready_o  (rd_cmd_ready),
      .rd_cmd_i        (rd_cmd_i),
      .rd_cancel_i     (rd_cancel_i),
      .rd_cancel_slot_i(rd_cancel_slot_i),
      .rd_beat_o       (rd_beat),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready_i),
      .wr_cmd_valid_i  (wr_cmd_valid_i),
      .wr_cmd_ready_o  (wr_cmd_ready),
      .wr_cmd_i        (wr_cmd_i),
      .rec_beat_i      (rec_beat_i),
      .rec_valid_i     (rec_valid_i),
      .rec_ready_o     (rec_ready),
      .rec_end_i       (rec_end_i),
      .byte_beat_i     (byte_beat_i),
      .byte_valid_i    (byte_valid_i),
      .byte_ready_o    (byte_ready),
      .cmpl_i          (cmpl_i),
      .cmpl_valid_i    (cmpl_valid_i),
      .cmpl_ready_o    (cmpl_ready),
      .snap_beat_i     (snap_beat_i),
      .snap_valid_i    (snap_valid_i),
      .snap_ready_o    (snap_ready),
      .snap_room_o     (snap_room),
      .snap_pending_o  (snap_pending),
      .cmpl_done_o     (cmpl_done),
      .cmpl_err_o      (cmpl_err),
      .rec_bytes_o     (rec_bytes),
      .rec_overflow_o  (rec_overflow),
      .wr_pending_o    (wr_pending),
      .bus_err_o       (bus_err)
  );

  // handshakes
  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic b_take;

  assign ar_take = arvalid && axi_arready_i;
  assign aw_take = awvalid && axi_awready_i;
  assign w_take = wvalid && axi_wready_i;
  assign r_take = axi_rvalid_i && rready;
  assign b_take = axi_bvalid_i && bready;

  // start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // W bursts owed to accepted AW bursts; one W burst may run ahead of its AW
  logic signed [4:0] lead_q;
  logic [4:0] w_beat_q;
  logic [4:0] last_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
      w_beat_q <= '0;
      last_beats_q <= '0;
    end else begin
      lead_q <= lead_q + 5'(aw_take) - 5'(w_take && wlast);
      if (w_take) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
        if (wlast) begin
          last_beats_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  // bursts in flight per ID, as the slave sees them
  logic [15:0][3:0] rd_out_q;
  logic [15:0][3:0] wr_out_q;
  logic [4:0] rd_total_q;
  logic [4:0] wr_total_q;
  logic b_wait_q;
  logic [AxiIdW-1:0] b_id_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      rd_total_q <= '0;
      wr_total_q <= '0;
      b_wait_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= '0;
    end else begin
      for (int i = 0; i < 16; i++) begin
        rd_out_q[i] <= rd_out_q[i] + 4'(ar_take && arid == 4'(i)) -
            4'(r_take && axi_rlast_i && axi_rid_i == 4'(i));
        wr_out_q[i] <= wr_out_q[i] + 4'(aw_take && awid == 4'(i)) -
            4'(b_take && axi_bid_i == 4'(i));
      end
      rd_total_q <= rd_total_q + 5'(ar_take) - 5'(r_take && axi_rlast_i);
      wr_total_q <= wr_total_q + 5'(aw_take) - 5'(b_take);
      b_wait_q <= axi_bvalid_i && !bready;
      b_id_q <= axi_bid_i;
      b_resp_q <= axi_bresp_i;
    end
  end

  // the slave answers outstanding bursts only and holds a B response until it is taken
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      if (axi_rvalid_i) begin
        assume (rd_out_q[axi_rid_i] != '0);
      end
      if (axi_bvalid_i) begin
        assume (wr_out_q[axi_bid_i] != '0);
        assume ($signed({1'b0, wr_total_q}) > 6'(lead_q));
      end
      if (b_wait_q) begin
        assume (axi_bvalid_i && axi_bid_i == b_id_q && axi_bresp_i == b_resp_q);
      end
      // saved sets are 512-byte aligned
      if (wr_cmd_valid_i[WrSnap]) begin
        assume (wr_cmd_i[WrSnap].addr[SavedAlignBits-1:0] == '0);
      end
    end
  end

  // one write burst, picked freely at its AW handshake, and the W beats of the same burst
  logic watch_armed_q;
  logic [7:0] watch_len_q;
  logic [3:0] watch_wait_q;
  logic watch_active_q;
  logic [4:0] watch_beats_q;
  logic watch_done_q;
  logic watch_pick;

  assign watch_pick = aw_take && watch_pick_i && !watch_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_len_q <= '0;
      watch_wait_q <= '0;
      watch_active_q <= 1'b0;
      watch_beats_q <= '0;
      watch_done_q <= 1'b0;
    end else if (watch_pick) begin
      watch_armed_q <= 1'b1;
      watch_len_q <= awlen;
      if (lead_q < 0) begin
        // its W burst has already been sent
        watch_beats_q <= last_beats_q;
        watch_done_q <= 1'b1;
      end else if (lead_q == 0) begin
        watch_active_q <= !(w_take && wlast);
        watch_beats_q <= w_beat_q + 5'(w_take);
        watch_done_q <= w_take && wlast;
      end else begin
        watch_beats_q <= '0;
        watch_wait_q <= 4'(lead_q) - 4'(w_take && wlast);
        watch_active_q <= (lead_q == 5'sd1) && w_take && wlast;
      end
    end else if (watch_armed_q && w_take) begin
      if (watch_active_q) begin
        watch_beats_q <= watch_beats_q + 1'b1;
        if (wlast) begin
          watch_active_q <= 1'b0;
          watch_done_q <= 1'b1;
        end
      end else if (!watch_done_q && wlast) begin
        watch_wait_q <= watch_wait_q - 1'b1;
        watch_active_q <= (watch_wait_q == 4'd1);
      end
    end
  end

  // order queue entries, oldest first
  logic [3:0] order_count;
  logic w_reg_last;

  assign order_count = u_axi.u_order.count_q;
  assign w_reg_last = u_axi.wvalid_q && u_axi.wlast_q;

  function automatic logic [7:0] order_len(input logic [2:0] position);
    logic [9:0] entry;
    entry = u_axi.u_order.mem_q[3'(u_axi.u_order.rd_ptr_q + position)];
    return entry[7:0];
  endfunction

  // payload registers for the stability checks
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [AddrPayloadW-1:0] ar_payload_q;
  logic [AddrPayloadW-1:0] aw_payload_q;
  logic [DataPayloadW-1:0] w_payload_q;
  logic [AddrPayloadW-1:0] ar_payload;
  logic [AddrPayloadW-1:0] aw_payload;
  logic [DataPayloadW-1:0] w_payload;

  assign ar_payload = {arid, araddr, arlen, arsize, arburst, arcache, arprot};
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
  assign w_payload = {wdata, wstrb, wlast};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= arvalid && !axi_arready_i;
      aw_wait_q <= awvalid && !axi_awready_i;
      w_wait_q <= wvalid && !axi_wready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_payload_q <= ar_payload;
    aw_payload_q <= aw_payload;
    w_payload_q <= w_payload;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      // bursts stay inside a 4 KB page
      if (arvalid) begin
        assert (arsize == BeatSize && arburst == BurstIncr);
        assert (9'(araddr[11:4]) + 9'(arlen) <= 9'd255);
      end
      if (awvalid) begin
        assert (awsize == BeatSize && awburst == BurstIncr);
        assert (9'(awaddr[11:4]) + 9'(awlen) <= 9'd255);
      end

      // AWLEN + 1 beats per W burst, WLAST on the last one only
      if (watch_armed_q) begin
        assert (watch_beats_q <= 5'(watch_len_q) + 5'd1);
        if (watch_done_q) begin
          assert (watch_beats_q == 5'(watch_len_q) + 5'd1);
        end
        if (watch_active_q && w_take) begin
          assert (wlast == (watch_beats_q == 5'(watch_len_q)));
        end
      end
      if (watch_pick && lead_q == 0 && w_take) begin
        assert (wlast == (w_beat_q == 5'(awlen)));
      end

      // at most eight bursts in flight each way
      assert (rd_total_q <= 5'(BurstsMax));
      assert (wr_total_q <= 5'(BurstsMax));

      // valid stays high with a stable payload until it is taken
      if (ar_wait_q) begin
        assert (arvalid && ar_payload == ar_payload_q);
      end
      if (aw_wait_q) begin
        assert (awvalid && aw_payload == aw_payload_q);
      end
      if (w_wait_q) begin
        assert (wvalid && w_payload == w_payload_q);
      end

      // auxiliary invariants: bursts in flight
      for (int i = 0; i < 16; i++) begin
        assert (rd_out_q[i] <= 4'(BurstsMax) && wr_out_q[i] <= 4'(BurstsMax));
        if (!(i inside {0, 1, 2, 3})) begin
          assert (rd_out_q[i] == '0);
        end
        if (!(i inside {8, 9, 10, 11})) begin
          assert (wr_out_q[i] == '0);
        end
      end
      assert (6'(rd_total_q) ==
              6'(rd_out_q[0]) + 6'(rd_out_q[1]) + 6'(rd_out_q[2]) + 6'(rd_out_q[3]));
      assert (6'(wr_total_q) ==
              6'(wr_out_q[8]) + 6'(wr_out_q[9]) + 6'(wr_out_q[10]) + 6'(wr_out_q[11]));
      assert (!u_axi.arvalid_q || u_axi.ar_id_q < 4'd4);
      assert (!u_axi.awvalid_q || u_axi.aw_id_q inside {4'd8, 4'd9, 4'd10, 4'd11});
      assert (!u_axi.r_valid_q || u_axi.r_id_q < 4'd4);
      assert (!u_axi.u_report.b_valid_q ||
              u_axi.u_report.b_id_q inside {4'd8, 4'd9, 4'd10, 4'd11});
      assert (u_axi.rd_out_q == 4'(rd_total_q) + 4'(u_axi.arvalid_q) +
              4'(u_axi.r_valid_q && u_axi.r_last_q));
      assert (u_axi.wr_out_q == 4'(wr_total_q) + 4'(u_axi.awvalid_q) +
              4'(u_axi.u_report.b_valid_q));
      assert (u_axi.rd_out_q <= 4'(BurstsMax));
      assert (u_axi.wr_out_q <= 4'(BurstsMax));
      assert (!u_axi.u_report.b_valid_q || u_axi.u_report.bready_q);

      // auxiliary invariants: write runs and queued bursts keep to their page
      for (int i = 0; i < 4; i++) begin
        if (u_axi.u_wr_slice.u_issue.queue_entry_valid[i]) begin
          assert (u_axi.u_wr_slice.u_issue.queue_entry[i].beats != '0);
          assert (u_axi.u_wr_slice.u_issue.queue_entry[i].beats <= 5'd16);
          assert (9'(u_axi.u_wr_slice.u_issue.queue_entry[i].start[7:0]) +
                  9'(u_axi.u_wr_slice.u_issue.queue_entry[i].beats) <= 9'd256);
        end
        if (u_axi.u_wr_rec.u_issue.queue_entry_valid[i]) begin
          assert (u_axi.u_wr_rec.u_issue.queue_entry[i].beats <= 5'd16);
          assert (9'(u_axi.u_wr_rec.u_issue.queue_entry[i].start[7:0]) +
                  9'(u_axi.u_wr_rec.u_issue.queue_entry[i].beats) <= 9'd256);
          assert (u_axi.u_wr_rec.u_issue.queue_entry[i].beats != '0 ||
                  u_axi.u_wr_rec.u_issue.queue_entry[i].hdr);
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (u_axi.u_wr_snap.u_issue.queue_entry_valid[i]) begin
          assert (u_axi.u_wr_snap.u_issue.queue_entry[i].beats == 5'd16);
          assert (u_axi.u_wr_snap.u_issue.queue_entry[i].start[3:0] == '0);
          assert (!u_axi.u_wr_snap.u_issue.queue_entry[i].hdr);
        end
      end
      if (u_axi.u_wr_snap.held_q) begin
        assert (u_axi.u_wr_snap.base_q[4:0] == '0);
      end
      if (u_axi.u_wr_slice.open_q != '0) begin
        assert (u_axi.u_wr_slice.open_q < 5'd16);
        assert (9'(u_axi.u_wr_slice.open_start_q[7:0]) + 9'(u_axi.u_wr_slice.open_q) <= 9'd255);
        assert (u_axi.u_wr_slice.open_start_q + 36'(u_axi.u_wr_slice.open_q) ==
                u_axi.u_wr_slice.beat_addr_q);
        assert (u_axi.u_wr_slice.active_q);
      end
      if (u_axi.u_wr_rec.open_q != '0) begin
        assert (u_axi.u_wr_rec.open_q < 5'd16);
        assert (9'(u_axi.u_wr_rec.open_start_q[7:0]) + 9'(u_axi.u_wr_rec.open_q) <= 9'd255);
        assert (u_axi.u_wr_rec.open_start_q + 36'(u_axi.u_wr_rec.open_q) == u_axi.u_wr_rec.pos_q);
        assert (u_axi.u_wr_rec.in_block_q);
      end
      if (u_axi.awvalid_q) begin
        assert (9'(u_axi.aw_addr_q[11:4]) + 9'(u_axi.aw_len_q) <= 9'd255);
      end
      if (u_axi.arvalid_q) begin
        assert (9'(u_axi.ar_addr_q[11:4]) + 9'(u_axi.ar_len_q) <= 9'd255);
      end


      // auxiliary invariants: the W order queue against the bursts seen at the ports
      assert (lead_q >= -5'sd1 && lead_q <= 5'sd8);
      assert (order_count <= 4'd8);
      for (int i = 0; i < 8; i++) begin
        if (4'(i) < order_count) begin
          assert (order_len(3'(i)) < 8'd16);
        end
      end
      assert (!u_axi.awvalid_q || u_axi.aw_len_q < 8'd16);
      assert (!u_axi.arvalid_q || u_axi.ar_len_q < 8'd16);
      assert ($signed({1'b0, wr_total_q}) >= 6'(lead_q));
      assert (u_axi.u_order.wr_ptr_q == 3'(u_axi.u_order.rd_ptr_q + order_count));
      assert (5'(order_count) + 5'(w_reg_last) == lead_q + 5'(u_axi.awvalid_q));
      if (lead_q < 0) begin
        assert (u_axi.awvalid_q && order_count == '0 && !u_axi.wvalid_q);
        assert (last_beats_q == 5'(u_axi.aw_len_q) + 5'd1);
      end
      if (u_axi.awvalid_q && order_count != '0) begin
        assert (order_len(order_count - 1'b1) == u_axi.aw_len_q);
      end
      if (u_axi.awvalid_q && order_count == '0 && w_reg_last) begin
        assert (w_beat_q == 5'(u_axi.aw_len_q));
      end
      if (order_count != '0) begin
        assert (u_axi.w_beat_q <= order_len(0));
      end else if (!w_reg_last) begin
        assert (u_axi.w_beat_q == '0 && w_beat_q == '0);
      end
      if (u_axi.wvalid_q && !u_axi.wlast_q) begin
        assert (order_count != '0);
        assert (u_axi.w_beat_q == 8'(w_beat_q) + 8'd1);
      end
      if (w_reg_last) begin
        assert (u_axi.w_beat_q == '0);
      end
      if (!u_axi.wvalid_q) begin
        assert (u_axi.w_beat_q == 8'(w_beat_q));
      end

      // auxiliary invariants: where the watched burst waits
      if (!watch_armed_q) begin
        assert (!watch_active_q && !watch_done_q && watch_beats_q == '0 && watch_wait_q == '0);
      end
      if (watch_done_q) begin
        assert (!watch_active_q);
      end
      if (watch_active_q) begin
        assert (watch_beats_q <= 5'(watch_len_q));
      end
      if (watch_armed_q && !watch_done_q) begin
        if (watch_active_q) begin
          assert (watch_wait_q == '0);
          assert (watch_beats_q == w_beat_q);
          if (w_reg_last) begin
            assert (watch_beats_q == 5'(watch_len_q));
          end else begin
            assert (order_count != '0 && order_len(0) == watch_len_q);
          end
        end else begin
          assert (watch_wait_q != '0);
          assert (watch_beats_q == '0);
          assert (5'(watch_wait_q) <= lead_q);
          assert (4'(watch_wait_q) - 4'(w_reg_last) < order_count);
          assert (order_len(3'(watch_wait_q) - 3'(w_reg_last)) == watch_len_q);
        end
      end
    end
  end

  // auxiliary invariants: the split of each read stream matches its head command
  for (genvar g = 0; g < RdStreams; g++) begin : g_rd_split
    always_ff @(posedge clk_i) begin
      if (rst_ni && !first_cycle_q) begin
        for (int k = 0; k < 2; k++) begin
          if (u_axi.g_rd[g].u_rd.cmd_valid_q[k] && !u_axi.g_rd[g].u_rd.cmd_q[k].empty) begin
            assert (u_axi.g_rd[g].u_rd.cmd_q[k].beats != '0);
          end
        end
        if (u_axi.g_rd[g].u_rd.split_valid_q && u_axi.g_rd[g].u_rd.cmd_valid_q[0]) begin
          assert (u_axi.g_rd[g].u_rd.burst_beats == u_axi.g_rd[g].u_rd.split_beats);
          assert (u_axi.g_rd[g].u_rd.burst_last == u_axi.g_rd[g].u_rd.split_last);
        end
      end
    end
  end

  // reachability of the cases above
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_cycle_q) begin
      cover (watch_done_q && watch_len_q != '0);
      cover (watch_pick && lead_q < 0);
      cover (arvalid && 9'(araddr[11:4]) + 9'(arlen) == 9'd255 && arlen != '0);
      cover (awvalid && 9'(awaddr[11:4]) + 9'(awlen) == 9'd255 && awlen != '0);
      cover (rd_total_q == 5'd8);
      cover (wr_total_q == 5'd8);
      cover (ar_wait_q && aw_wait_q && w_wait_q);
    end
  end

endmodule
