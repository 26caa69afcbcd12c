module slp_axi
  import slp_pkg::*;
#(
    parameter logic [RdStreams-1:0] RdUsed = '1,
    parameter logic [WrStreams-1:0] WrUsed = '1
) (
    input logic clk_i,
    input logic rst_ni,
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
    output logic axi_rready_o,
    input logic drain_i,
    output logic idle_o,
    input logic [31:0] bus_timeout_i,
    output logic timeout_o,
    output logic [SlotW-1:0] timeout_slot_o,
    input logic [RdStreams-1:0] rd_cmd_valid_i,
    output logic [RdStreams-1:0] rd_cmd_ready_o,
    input slp_stream_cmd_t [RdStreams-1:0] rd_cmd_i,
    input logic [RdStreams-1:0] rd_cancel_i,
    input logic [SlotW-1:0] rd_cancel_slot_i,
    output slp_rd_beat_t [RdStreams-1:0] rd_beat_o,
    output logic [RdStreams-1:0] rd_valid_o,
    input logic [RdStreams-1:0] rd_ready_i,
    input logic [WrStreams-1:0] wr_cmd_valid_i,
    output logic [WrStreams-1:0] wr_cmd_ready_o,
    input slp_stream_cmd_t [WrStreams-1:0] wr_cmd_i,
    input slp_rec_beat_t rec_beat_i,
    input logic rec_valid_i,
    output logic rec_ready_o,
    input logic rec_end_i,
    input slp_byte_beat_t byte_beat_i,
    input logic byte_valid_i,
    output logic byte_ready_o,
    input slp_cmpl_t cmpl_i,
    input logic cmpl_valid_i,
    output logic cmpl_ready_o,
    input slp_snap_beat_t snap_beat_i,
    input logic snap_valid_i,
    output logic snap_ready_o,
    output logic snap_room_o,
    output logic snap_pending_o,
    output logic cmpl_done_o,
    output logic cmpl_err_o,
    output logic [31:0] rec_bytes_o,
    output logic rec_overflow_o,
    output logic rec_hdr_done_o,
    output logic rec_hdr_fits_o,
    output logic [JobRing-1:0] wr_pending_o,
    output slp_bus_errs_t bus_err_o
);

  `include "slp_assert.svh"

  localparam logic [RdStreams-1:0][AxiIdW-1:0] RdId = {IdRecordRd, IdSliceRd, IdTable, IdDesc};
  localparam logic [WrStreams-1:0][AxiIdW-1:0] WrId = {IdSnapWr, IdCmplWr, IdSliceWr, IdRecordWr};
  localparam int unsigned TmoSources = RdStreams + WrStreams;
  localparam int unsigned OutW = $clog2(ReadBurstsMax + 1);

  logic live_q;
  logic drain_q;
  logic [31:0] now_q;
  logic [31:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      drain_q <= 1'b0;
      now_q   <= '0;
      limit_q <= '0;
    end else begin
      live_q  <= 1'b1;
      drain_q <= drain_i;
      now_q   <= now_q + 32'd1;
      limit_q <= bus_timeout_i;
    end
  end

  // fixed burst attributes: INCR, 16-byte beats, normal non-cacheable bufferable
  assign axi_arsize_o  = 3'd4;
  assign axi_arburst_o = 2'b01;
  assign axi_arcache_o = 4'b0011;
  assign axi_arprot_o  = 3'b000;
  assign axi_awsize_o  = 3'd4;
  assign axi_awburst_o = 2'b01;
  assign axi_awcache_o = 4'b0011;
  assign axi_awprot_o  = 3'b000;

  // only resp[1] matters: EXOKAY reads as OKAY, DECERR as SLVERR
  logic unused_resp;
  assign unused_resp = axi_rresp_i[0];

  // R channel, registered and never stalled
  logic rready_q;
  logic r_valid_q;
  logic [AxiIdW-1:0] r_id_q;
  logic [AxiDataW-1:0] r_data_q;
  logic r_err_q;
  logic r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_data_q <= '0;
      r_err_q <= 1'b0;
      r_last_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= axi_rvalid_i && rready_q;
      if (axi_rvalid_i && rready_q) begin
        r_id_q   <= axi_rid_i;
        r_data_q <= axi_rdata_i;
        r_err_q  <= axi_rresp_i[1];
        r_last_q <= axi_rlast_i;
      end
    end
  end

  assign axi_rready_o = rready_q;

  logic [RdStreams-1:0] r_hit;
  always_comb begin
    for (int unsigned s = 0; s < RdStreams; s++) begin
      r_hit[s] = r_valid_q && (r_id_q == RdId[s]);
    end
  end

  // read streams
  logic [RdStreams-1:0] ar_req;
  logic [RdStreams-1:0][AddrW-1:0] ar_addr;
  logic [RdStreams-1:0][AxiLenW-1:0] ar_len;
  logic [RdStreams-1:0] ar_grant;
  logic [RdStreams-1:0] rd_err;
  logic [RdStreams-1:0][SlotW-1:0] rd_err_slot;
  logic [TmoSources-1:0] tmo_req;
  logic [TmoSources-1:0][SlotW-1:0] tmo_slot;
  logic [TmoSources-1:0] tmo_ack;
  logic [RdStreams-1:0] rd_idle;

  // A stream that the variant leaves unused gets a small flop buffer, which synthesis removes
  // with the rest of the stream. Macros of such a stream would be left in the netlist
  // reference, where nothing matches them.
  localparam int unsigned UnusedDepth = 2;

  for (genvar s = 0; s < RdStreams; s++) begin : g_rd
    localparam int unsigned BufDepth = !RdUsed[s] ? UnusedDepth :
        (s == RdDesc) ? 8 : (s == RdTable) ? 32 : 128;
    localparam int unsigned InfoDepth = (s == RdDesc) ? 4 : 8;
    localparam int unsigned TrackDepth = (s == RdDesc || s == RdTable) ? 4 : 8;

    slp_axi_rd #(
        .BufDepth  (BufDepth),
        .InfoDepth (InfoDepth),
        .TrackDepth(TrackDepth)
    ) u_rd (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .drain_i      (drain_q),
        .cmd_valid_i  (rd_cmd_valid_i[s]),
        .cmd_ready_o  (rd_cmd_ready_o[s]),
        .cmd_i        (rd_cmd_i[s]),
        .cancel_i     (rd_cancel_i[s]),
        .cancel_slot_i(rd_cancel_slot_i),
        .ar_req_o     (ar_req[s]),
        .ar_addr_o    (ar_addr[s]),
        .ar_len_o     (ar_len[s]),
        .ar_grant_i   (ar_grant[s]),
        .r_valid_i    (r_hit[s]),
        .r_data_i     (r_data_q),
        .r_err_i      (r_err_q),
        .r_last_i     (r_last_q),
        .err_o        (rd_err[s]),
        .err_slot_o   (rd_err_slot[s]),
        .now_i        (now_q),
        .timeout_i    (limit_q),
        .tmo_req_o    (tmo_req[s]),
        .tmo_slot_o   (tmo_slot[s]),
        .tmo_ack_i    (tmo_ack[s]),
        .beat_o       (rd_beat_o[s]),
        .valid_o      (rd_valid_o[s]),
        .ready_i      (rd_ready_i[s]),
        .idle_o       (rd_idle[s])
    );
  end

  // AR: round robin over the read streams, at most eight bursts in flight
  logic arvalid_q;
  logic [AxiIdW-1:0] ar_id_q;
  logic [AddrW-1:0] ar_addr_q;
  logic [AxiLenW-1:0] ar_len_q;
  logic [RdStreams-1:0] ar_prio_q;
  logic [OutW-1:0] rd_out_q;
  logic ar_load;
  logic [$clog2(RdStreams)-1:0] ar_pick;
  logic ar_found;

  always_comb begin
    ar_found = 1'b0;
    ar_pick  = '0;
    for (int unsigned k = 0; k < 2 * RdStreams; k++) begin
      logic [$clog2(RdStreams)-1:0] s;
      s = $clog2(RdStreams)'(k % RdStreams);
      if (!ar_found && ar_req[s] && ((k >= RdStreams) || ar_prio_q[s])) begin
        ar_found = 1'b1;
        ar_pick  = s;
      end
    end
  end

  assign ar_load = ar_found && (!arvalid_q || axi_arready_i) && (rd_out_q < OutW'(ReadBurstsMax));

  always_comb begin
    ar_grant = '0;
    ar_grant[ar_pick] = ar_load;
  end

  logic rd_done;
  assign rd_done = r_valid_q && r_last_q && (|r_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
      ar_id_q   <= '0;
      ar_addr_q <= '0;
      ar_len_q  <= '0;
      ar_prio_q <= '1;
      rd_out_q  <= '0;
    end else begin
      if (ar_load) begin
        arvalid_q <= 1'b1;
        ar_id_q   <= RdId[ar_pick];
        ar_addr_q <= ar_addr[ar_pick];
        ar_len_q  <= ar_len[ar_pick];
        // streams after the winner go first next time
        for (int unsigned s = 0; s < RdStreams; s++) begin
          ar_prio_q[s] <= (s > 32'(ar_pick));
        end
      end else if (axi_arready_i) begin
        arvalid_q <= 1'b0;
      end
      rd_out_q <= rd_out_q + OutW'(ar_load) - OutW'(rd_done);
    end
  end

  assign axi_arvalid_o = arvalid_q;
  assign axi_arid_o = ar_id_q;
  assign axi_araddr_o = ar_addr_q;
  assign axi_arlen_o = ar_len_q;

  // write streams
  logic [WrStreams-1:0] aw_req;
  logic [WrStreams-1:0][AddrW-1:0] aw_addr;
  logic [WrStreams-1:0][AxiLenW-1:0] aw_len;
  logic [WrStreams-1:0] aw_grant;
  logic [WrStreams-1:0][AxiDataW-1:0] w_data;
  logic [WrStreams-1:0] w_valid;
  logic [AxiStrbW-1:0] slice_strb;
  logic [WrStreams-1:0] w_pop;
  logic [WrStreams-1:0] b_hit;
  logic [WrStreams-1:0][SlotW-1:0] b_slot;
  logic [WrStreams-1:0][JobRing-1:0] wr_pending;
  logic [WrStreams-1:0] wr_idle;

  slp_axi_wr_rec #(
      .BufDepth(WrUsed[WrRecord] ? 32 : UnusedDepth)
  ) u_wr_rec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .drain_i    (drain_q),
      .cmd_valid_i(wr_cmd_valid_i[WrRecord]),
      .cmd_ready_o(wr_cmd_ready_o[WrRecord]),
      .cmd_i      (wr_cmd_i[WrRecord]),
      .beat_i     (rec_beat_i),
      .valid_i    (rec_valid_i),
      .ready_o    (rec_ready_o),
      .end_i      (rec_end_i),
      .aw_req_o   (aw_req[WrRecord]),
      .aw_addr_o  (aw_addr[WrRecord]),
      .aw_len_o   (aw_len[WrRecord]),
      .aw_grant_i (aw_grant[WrRecord]),
      .w_data_o   (w_data[WrRecord]),
      .w_valid_o  (w_valid[WrRecord]),
      .w_pop_i    (w_pop[WrRecord]),
      .b_valid_i  (b_hit[WrRecord]),
      .b_slot_o   (b_slot[WrRecord]),
      .now_i      (now_q),
      .timeout_i  (limit_q),
      .tmo_req_o  (tmo_req[RdStreams+WrRecord]),
      .tmo_slot_o (tmo_slot[RdStreams+WrRecord]),
      .tmo_ack_i  (tmo_ack[RdStreams+WrRecord]),
      .bytes_o    (rec_bytes_o),
      .overflow_o (rec_overflow_o),
      .hdr_done_o (rec_hdr_done_o),
      .hdr_fits_o (rec_hdr_fits_o),
      .pending_o  (wr_pending[WrRecord]),
      .idle_o     (wr_idle[WrRecord])
  );

  slp_axi_wr_slice #(
      .BufDepth(WrUsed[WrSlice] ? 32 : UnusedDepth)
  ) u_wr_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .drain_i    (drain_q),
      .cmd_valid_i(wr_cmd_valid_i[WrSlice]),
      .cmd_ready_o(wr_cmd_ready_o[WrSlice]),
      .cmd_i      (wr_cmd_i[WrSlice]),
      .beat_i     (byte_beat_i),
      .valid_i    (byte_valid_i),
      .ready_o    (byte_ready_o),
      .aw_req_o   (aw_req[WrSlice]),
      .aw_addr_o  (aw_addr[WrSlice]),
      .aw_len_o   (aw_len[WrSlice]),
      .aw_grant_i (aw_grant[WrSlice]),
      .w_data_o   (w_data[WrSlice]),
      .w_strb_o   (slice_strb),
      .w_valid_o  (w_valid[WrSlice]),
      .w_pop_i    (w_pop[WrSlice]),
      .b_valid_i  (b_hit[WrSlice]),
      .b_slot_o   (b_slot[WrSlice]),
      .now_i      (now_q),
      .timeout_i  (limit_q),
      .tmo_req_o  (tmo_req[RdStreams+WrSlice]),
      .tmo_slot_o (tmo_slot[RdStreams+WrSlice]),
      .tmo_ack_i  (tmo_ack[RdStreams+WrSlice]),
      .pending_o  (wr_pending[WrSlice]),
      .idle_o     (wr_idle[WrSlice])
  );

  slp_axi_wr_cmpl u_wr_cmpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drain_i     (drain_q),
      .cmd_valid_i (wr_cmd_valid_i[WrCmpl]),
      .cmd_ready_o (wr_cmd_ready_o[WrCmpl]),
      .cmd_i       (wr_cmd_i[WrCmpl]),
      .cmpl_i      (cmpl_i),
      .cmpl_valid_i(cmpl_valid_i),
      .cmpl_ready_o(cmpl_ready_o),
      .aw_req_o    (aw_req[WrCmpl]),
      .aw_addr_o   (aw_addr[WrCmpl]),
      .aw_len_o    (aw_len[WrCmpl]),
      .aw_grant_i  (aw_grant[WrCmpl]),
      .w_data_o    (w_data[WrCmpl]),
      .w_valid_o   (w_valid[WrCmpl]),
      .w_pop_i     (w_pop[WrCmpl]),
      .b_valid_i   (b_hit[WrCmpl]),
      .b_slot_o    (b_slot[WrCmpl]),
      .now_i       (now_q),
      .timeout_i   (limit_q),
      .tmo_req_o   (tmo_req[RdStreams+WrCmpl]),
      .tmo_slot_o  (tmo_slot[RdStreams+WrCmpl]),
      .tmo_ack_i   (tmo_ack[RdStreams+WrCmpl]),
      .pending_o   (wr_pending[WrCmpl]),
      .idle_o      (wr_idle[WrCmpl])
  );

  slp_axi_wr_snap u_wr_snap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .drain_i       (drain_q),
      .cmd_valid_i   (wr_cmd_valid_i[WrSnap]),
      .cmd_ready_o   (wr_cmd_ready_o[WrSnap]),
      .cmd_i         (wr_cmd_i[WrSnap]),
      .beat_i        (snap_beat_i),
      .valid_i       (snap_valid_i),
      .ready_o       (snap_ready_o),
      .room_o        (snap_room_o),
      .snap_pending_o(snap_pending_o),
      .aw_req_o      (aw_req[WrSnap]),
      .aw_addr_o     (aw_addr[WrSnap]),
      .aw_len_o      (aw_len[WrSnap]),
      .aw_grant_i    (aw_grant[WrSnap]),
      .w_data_o      (w_data[WrSnap]),
      .w_valid_o     (w_valid[WrSnap]),
      .w_pop_i       (w_pop[WrSnap]),
      .b_valid_i     (b_hit[WrSnap]),
      .b_slot_o      (b_slot[WrSnap]),
      .now_i         (now_q),
      .timeout_i     (limit_q),
      .tmo_req_o     (tmo_req[RdStreams+WrSnap]),
      .tmo_slot_o    (tmo_slot[RdStreams+WrSnap]),
      .tmo_ack_i     (tmo_ack[RdStreams+WrSnap]),
      .pending_o     (wr_pending[WrSnap]),
      .idle_o        (wr_idle[WrSnap])
  );

  // AW: round robin over the write streams; W follows in AW order
  localparam int unsigned WrSelW = $clog2(WrStreams);

  typedef struct packed {
    logic [WrSelW-1:0]  stream;
    logic [AxiLenW-1:0] len;
  } w_order_t;

  logic awvalid_q;
  logic [AxiIdW-1:0] aw_id_q;
  logic [AddrW-1:0] aw_addr_q;
  logic [AxiLenW-1:0] aw_len_q;
  logic [WrStreams-1:0] aw_prio_q;
  logic [OutW-1:0] wr_out_q;
  logic aw_load;
  logic [WrSelW-1:0] aw_pick;
  logic aw_found;
  logic order_ready;
  logic order_valid;
  w_order_t order_push;
  w_order_t order_head;
  logic order_pop;
  logic [$clog2(WriteBurstsMax+1)-1:0] order_count;

  always_comb begin
    aw_found = 1'b0;
    aw_pick  = '0;
    for (int unsigned k = 0; k < 2 * WrStreams; k++) begin
      logic [WrSelW-1:0] s;
      s = WrSelW'(k % WrStreams);
      if (!aw_found && aw_req[s] && ((k >= WrStreams) || aw_prio_q[s])) begin
        aw_found = 1'b1;
        aw_pick  = s;
      end
    end
  end

  assign aw_load = aw_found && (!awvalid_q || axi_awready_i) && order_ready &&
      (wr_out_q < OutW'(WriteBurstsMax));

  // selections are written as and-or over the streams, so no index passes the last one
  logic [ AxiIdW-1:0] aw_id_sel;
  logic [  AddrW-1:0] aw_addr_sel;
  logic [AxiLenW-1:0] aw_len_sel;

  always_comb begin
    aw_grant = '0;
    aw_id_sel = '0;
    aw_addr_sel = '0;
    aw_len_sel = '0;
    for (int unsigned s = 0; s < WrStreams; s++) begin
      if (aw_pick == WrSelW'(s)) begin
        aw_grant[s] = aw_load;
        aw_id_sel   = WrId[s];
        aw_addr_sel = aw_addr[s];
        aw_len_sel  = aw_len[s];
      end
    end
  end

  logic b_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      aw_id_q   <= '0;
      aw_addr_q <= '0;
      aw_len_q  <= '0;
      aw_prio_q <= '1;
      wr_out_q  <= '0;
    end else begin
      if (aw_load) begin
        awvalid_q <= 1'b1;
        aw_id_q   <= aw_id_sel;
        aw_addr_q <= aw_addr_sel;
        aw_len_q  <= aw_len_sel;
        for (int unsigned s = 0; s < WrStreams; s++) begin
          aw_prio_q[s] <= (s > 32'(aw_pick));
        end
      end else if (axi_awready_i) begin
        awvalid_q <= 1'b0;
      end
      wr_out_q <= wr_out_q + OutW'(aw_load) - OutW'(b_done);
    end
  end

  assign axi_awvalid_o = awvalid_q;
  assign axi_awid_o = aw_id_q;
  assign axi_awaddr_o = aw_addr_q;
  assign axi_awlen_o = aw_len_q;

  assign order_push.stream = aw_pick;
  assign order_push.len = aw_len_sel;

  slp_fifo #(
      .Width($bits(w_order_t)),
      .Depth(WriteBurstsMax)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_load),
      .push_ready_o(order_ready),
      .push_data_i (order_push),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      .count_o     (order_count)
  );

  // W from the buffer of the stream at the head of the order queue
  logic wvalid_q;
  logic [AxiDataW-1:0] wdata_q;
  logic [AxiStrbW-1:0] wstrb_q;
  logic wlast_q;
  logic [AxiLenW-1:0] w_beat_q;
  logic w_load;
  logic w_end;
  logic w_head_valid;
  logic [AxiDataW-1:0] w_data_sel;

  // A beat is loaded only once the head stream presents one. A RAM buffer counts a beat while
  // it is still on its way to its output stage, so a burst can head the order a cycle before
  // its next beat is there.
  always_comb begin
    w_head_valid = 1'b0;
    w_data_sel   = '0;
    for (int unsigned s = 0; s < WrStreams; s++) begin
      if (order_head.stream == WrSelW'(s)) begin
        w_head_valid = w_valid[s];
        w_data_sel   = w_data[s];
      end
    end
  end

  assign w_load = order_valid && w_head_valid && (!wvalid_q || axi_wready_i);
  assign w_end = (w_beat_q == order_head.len);
  assign order_pop = w_load && w_end;

  always_comb begin
    w_pop = '0;
    for (int unsigned s = 0; s < WrStreams; s++) begin
      w_pop[s] = w_load && (order_head.stream == WrSelW'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      wdata_q  <= '0;
      wstrb_q  <= '0;
      wlast_q  <= 1'b0;
      w_beat_q <= '0;
    end else begin
      if (w_load) begin
        wvalid_q <= 1'b1;
        wdata_q  <= w_data_sel;
        wstrb_q  <= (order_head.stream == WrSelW'(WrSlice)) ? slice_strb : '1;
        wlast_q  <= w_end;
        w_beat_q <= w_end ? '0 : w_beat_q + 1'b1;
      end else if (axi_wready_i) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  assign axi_wvalid_o = wvalid_q;
  assign axi_wdata_o  = wdata_q;
  assign axi_wstrb_o  = wstrb_q;
  assign axi_wlast_o  = wlast_q;

  // B channel, error reports and bus timeouts
  logic b_valid;

  slp_axi_report #(
      .WrId(WrId)
  ) u_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_bid_i     (axi_bid_i),
      .axi_bresp_i   (axi_bresp_i),
      .axi_bvalid_i  (axi_bvalid_i),
      .axi_bready_o  (axi_bready_o),
      .b_slot_i      (b_slot),
      .b_hit_o       (b_hit),
      .b_done_o      (b_done),
      .b_valid_o     (b_valid),
      .rd_err_i      (rd_err),
      .rd_err_slot_i (rd_err_slot),
      .tmo_req_i     (tmo_req),
      .tmo_slot_i    (tmo_slot),
      .tmo_ack_o     (tmo_ack),
      .timeout_o     (timeout_o),
      .timeout_slot_o(timeout_slot_o),
      .bus_err_o     (bus_err_o),
      .cmpl_done_o   (cmpl_done_o),
      .cmpl_err_o    (cmpl_err_o)
  );

  // pending writes per slot, and idle
  logic [JobRing-1:0] wr_pending_q;
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pending_q <= '0;
      idle_q <= 1'b0;
    end else begin
      wr_pending_q <= wr_pending[WrRecord] | wr_pending[WrSlice] | wr_pending[WrCmpl] |
          wr_pending[WrSnap];
      // idle is withheld until a rising drain has reached the streams
      idle_q <= live_q && !(drain_i && !drain_q) && (&rd_idle) && (&wr_idle) && !arvalid_q && !awvalid_q && !wvalid_q &&
          !order_valid && (rd_out_q == '0) && (wr_out_q == '0) && !r_valid_q && !b_valid;
    end
  end

  assign wr_pending_o = wr_pending_q;
  assign idle_o = idle_q;

  // bus checks
  `SLP_ASSERT_HANDSHAKE(ar_hs, axi_arvalid_o, axi_arready_i, {axi_arid_o, axi_araddr_o, axi_arlen_o
                        })
  `SLP_ASSERT_HANDSHAKE(aw_hs, axi_awvalid_o, axi_awready_i, {axi_awid_o, axi_awaddr_o, axi_awlen_o
                        })
  `SLP_ASSERT_HANDSHAKE(w_hs, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wstrb_o, axi_wlast_o})
  `SLP_ASSERT(ar_no_page_cross, axi_arvalid_o |-> 32'(axi_araddr_o[11:4]) + 32'(axi_arlen_o) <= 255)
  `SLP_ASSERT(aw_no_page_cross, axi_awvalid_o |-> 32'(axi_awaddr_o[11:4]) + 32'(axi_awlen_o) <= 255)
  `SLP_ASSERT(ar_len_max, axi_arvalid_o |-> axi_arlen_o < AxiLenW'(MaxBurstBeats))
  `SLP_ASSERT(aw_len_max, axi_awvalid_o |-> axi_awlen_o < AxiLenW'(MaxBurstBeats))
  `SLP_ASSERT(rd_out_limit, rd_out_q <= OutW'(ReadBurstsMax))
  `SLP_ASSERT(wr_out_limit, wr_out_q <= OutW'(WriteBurstsMax))
  `SLP_ASSERT(order_within_out, 32'(order_count) <= 32'(wr_out_q))
  `SLP_ASSERT(r_id_known, r_valid_q |-> (|r_hit))
  `SLP_ASSERT(r_burst_outstanding, r_valid_q |-> rd_out_q != '0)
  `SLP_ASSERT(b_burst_outstanding, b_done |-> wr_out_q != '0)
  `SLP_ASSERT(drain_held, drain_i && !idle_o |=> drain_i)
  `SLP_ASSERT(no_issue_in_drain, drain_q |-> !ar_load && !aw_load)
  `SLP_ASSERT_KNOWN(arvalid_known, axi_arvalid_o)
  `SLP_ASSERT_KNOWN(awvalid_known, axi_awvalid_o)
  `SLP_ASSERT_KNOWN(wvalid_known, axi_wvalid_o)

`ifndef SYNTHESIS
  // W beats per burst against the lengths in AW order, kept apart from the W engine
  int unsigned aw_lens[$];
  int unsigned w_seen;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lens.delete();
      w_seen <= 0;
    end else begin
      if (aw_load) begin
        aw_lens.push_back(32'(aw_len_sel) + 1);
      end
      if (axi_wvalid_o && axi_wready_i) begin
        if (aw_lens.size() == 0) begin
          $error("slp_axi: W beat without a burst");
        end else if (axi_wlast_o != (w_seen + 1 == aw_lens[0])) begin
          $error("slp_axi: W count differs from AWLEN+1");
        end
        if (axi_wlast_o) begin
          w_seen <= 0;
          if (aw_lens.size() != 0) begin
            void'(aw_lens.pop_front());
          end
        end else begin
          w_seen <= w_seen + 1;
        end
      end
    end
  end
`endif

endmodule
