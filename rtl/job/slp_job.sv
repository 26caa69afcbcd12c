module slp_job
  import slp_pkg::*;
#(
    parameter bit Encoder = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic eng_rst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pslverr_o,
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
    output logic irq_o,
    output logic eng_rst_req_o,
    output logic drain_o,
    input logic port_idle_i,
    output logic head_valid_o,
    output logic [JobTagW-1:0] head_tag_o,
    input logic begin_i,
    output logic job_start_o,
    output slp_job_cfg_t job_cfg_o,
    output logic job_active_o,
    input logic job_end_i,
    input logic eng_idle_i,
    output logic tbl_load_o,
    output slp_rd_beat_t tbl_beat_o,
    output logic tbl_valid_o,
    input logic tbl_ready_i,
    input logic tables_valid_i,
    input logic tbl_busy_i,
    output logic init_start_o,
    output slp_rd_beat_t init_beat_o,
    output logic init_valid_o,
    input logic init_ready_i,
    input slp_idle_e idle_state_i,
    input logic snap_take_i,
    input slp_snap_e snap_kind_i,
    input slp_snap_beat_t snap_beat_i,
    input logic snap_beat_valid_i,
    output logic snap_beat_ready_o,
    output logic snap_room_o,
    output slp_rd_beat_t in_beat_o,
    output logic in_valid_o,
    input logic in_ready_i,
    input slp_rec_beat_t rec_beat_i,
    input logic rec_valid_i,
    output logic rec_ready_o,
    output logic rec_hdr_done_o,
    output logic rec_hdr_fits_o,
    input slp_byte_beat_t sout_beat_i,
    input logic sout_valid_i,
    output logic sout_ready_o,
    input logic overflow_i,
    output slp_err_ev_t err_o,
    input logic err_valid_i,
    input slp_err_e err_code_i,
    input logic [31:0] err_pos_i,
    input slp_job_stats_t stats_i,
    output logic [31:0] wdog_base_o,
    output logic [31:0] wdog_per_byte_o,
    output logic [31:0] wdog_per_block_o,
    output logic wait_mem_o
);

  `include "slp_assert.svh"

  // registers
  logic enable;
  logic [AddrW-1:0] desc_base;
  logic [AddrW-1:0] cmpl_base;
  logic [AddrW-1:0] table_base;
  logic [RingPtrW-1:0] desc_tail;
  logic [RingPtrW-1:0] desc_head;
  logic [RingPtrW-1:0] cmpl_tail;
  logic [RingPtrW-1:0] cmpl_head;
  logic [31:0] bus_timeout;
  logic [31:0] job_count;
  logic soft_reset_cmd;
  logic abort_cmd;
  logic table_load_cmd;
  logic cmpl_err_clear_cmd;
  logic [ApbDataW-1:0] status;
  logic [IrqW-1:0] irq_set;
  logic busy;

  // soft reset
  logic drain;
  logic srst_active;
  logic bus_hang;
  logic hang_irq;
  logic srst_done;

  // bus side
  logic axi_idle;
  logic timeout;
  logic [SlotW-1:0] timeout_slot;
  logic [RdStreams-1:0] rd_cmd_valid;
  logic [RdStreams-1:0] rd_cmd_ready;
  slp_stream_cmd_t [RdStreams-1:0] rd_cmd;
  logic [RdStreams-1:0] rd_cancel;
  slp_rd_beat_t [RdStreams-1:0] rd_beat;
  logic [RdStreams-1:0] rd_valid;
  logic [RdStreams-1:0] rd_ready;
  logic [WrStreams-1:0] wr_cmd_valid;
  logic [WrStreams-1:0] wr_cmd_ready;
  slp_stream_cmd_t [WrStreams-1:0] wr_cmd;
  slp_rec_beat_t axi_rec_beat;
  logic axi_rec_valid;
  logic axi_rec_ready;
  logic axi_rec_end;
  slp_byte_beat_t axi_byte_beat;
  logic axi_byte_valid;
  logic axi_byte_ready;
  slp_cmpl_t cmpl;
  logic cmpl_valid;
  logic cmpl_ready;
  logic cmpl_done;
  logic cmpl_err;
  logic [31:0] rec_bytes;
  logic rec_overflow;
  logic [JobRing-1:0] wr_pending;
  slp_bus_errs_t bus_err;
  logic snap_pending;
  logic save_err_valid;
  slp_snap_e save_err_kind;
  logic [SlotW-1:0] save_err_slot;
  logic saved_read_ok;
  logic [SnapKinds-1:0] save_hit;

  // next job
  logic fetch_busy;
  logic table_loading;
  logic table_done;
  logic table_error;
  logic desc_cmd_valid;
  slp_stream_cmd_t desc_cmd;
  logic tab_cmd_valid;
  slp_stream_cmd_t tab_cmd;
  logic tab_ready;
  logic in_cmd_valid;
  logic in_cmd_ready;
  slp_stream_cmd_t in_cmd;
  logic nx_valid;
  slp_job_cfg_t nx_cfg;
  logic [SlotW-1:0] nx_slot;
  slp_err_e nx_err;
  logic nx_input;
  logic nx_take;

  // running and completing jobs
  logic in_cancel;
  logic [SlotW-1:0] cancel_slot;
  logic in_drop;
  logic run_end;
  logic [SlotW-1:0] run_slot;
  slp_rd_beat_t in_beat;
  logic in_valid;
  logic in_ready;
  logic out_cmd_valid;
  logic out_cmd_ready;
  slp_stream_cmd_t out_cmd;
  logic out_last;
  logic close_valid;
  logic close_ready;
  logic cmpl_cmd_valid;
  slp_stream_cmd_t cmpl_cmd;
  logic seq_busy;
  logic cmpl_err_status;
  logic [3:0] cmpl_err_slot;
  logic irq_job_done;
  logic irq_job_error;
  logic irq_cmpl_err;
  logic rin_done_q;
  logic [31:0] rin_bytes_q;
  logic unused_apb;

  // writes are always full words
  assign unused_apb = ^{pprot_i, pstrb_i};

  slp_job_regs #(
      .Encoder(Encoder)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (eng_rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .enable_o         (enable),
      .desc_base_o      (desc_base),
      .cmpl_base_o      (cmpl_base),
      .table_base_o     (table_base),
      .desc_tail_o      (desc_tail),
      .cmpl_tail_o      (cmpl_tail),
      .wdog_base_o      (wdog_base_o),
      .wdog_per_byte_o  (wdog_per_byte_o),
      .wdog_per_block_o (wdog_per_block_o),
      .bus_timeout_o    (bus_timeout),
      .soft_reset_o     (soft_reset_cmd),
      .abort_o          (abort_cmd),
      .table_load_o     (table_load_cmd),
      .cmpl_err_clear_o (cmpl_err_clear_cmd),
      .soft_reset_busy_i(srst_active),
      .desc_head_i      (desc_head),
      .cmpl_head_i      (cmpl_head),
      .job_count_i      (job_count),
      .status_i         (status),
      .irq_set_i        (irq_set),
      .irq_o            (irq_o)
  );

  slp_job_srst u_srst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .eng_ready_i  (pready_o),
      .soft_reset_i (soft_reset_cmd),
      .axi_idle_i   (axi_idle),
      .port_idle_i  (port_idle_i),
      .bus_timeout_i(bus_timeout),
      .timeout_i    (timeout),
      .drain_o      (drain),
      .eng_rst_req_o(eng_rst_req_o),
      .active_o     (srst_active),
      .bus_hang_o   (bus_hang),
      .hang_irq_o   (hang_irq),
      .done_o       (srst_done)
  );

  assign drain_o = drain;

  // status and interrupts
  assign busy = (enable && (desc_tail != desc_head)) || fetch_busy || seq_busy || table_loading ||
      srst_active;

  always_comb begin
    status = '0;
    status[StatusBusy] = busy;
    status[StatusTablesValid] = tables_valid_i;
    status[StatusTableLoading] = table_loading;
    status[StatusSoftReset] = srst_active;
    status[StatusBusHang] = bus_hang;
    status[StatusCmplErr] = cmpl_err_status;
    status[StatusRunning] = job_active_o;
    status[StatusCmplErrSlotLsb+:4] = cmpl_err_slot;
  end

  always_comb begin
    irq_set = '0;
    irq_set[IrqJobDone] = irq_job_done;
    irq_set[IrqJobError] = irq_job_error;
    irq_set[IrqCmplErr] = irq_cmpl_err;
    irq_set[IrqBusHang] = hang_irq;
    irq_set[IrqTableDone] = table_done;
    irq_set[IrqTableError] = table_error;
    irq_set[IrqSoftResetDone] = srst_done;
  end

  slp_job_fetch #(
      .Encoder(Encoder)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (eng_rst_ni),
      .enable_i        (enable),
      .drain_i         (drain),
      .busy_i          (busy),
      .desc_base_i     (desc_base),
      .table_base_i    (table_base),
      .desc_tail_i     (desc_tail),
      .desc_head_o     (desc_head),
      .fetch_busy_o    (fetch_busy),
      .table_load_i    (table_load_cmd),
      .tbl_load_o      (tbl_load_o),
      .tbl_beat_o      (tbl_beat_o),
      .tbl_valid_o     (tbl_valid_o),
      .tbl_ready_i     (tbl_ready_i),
      .tables_valid_i  (tables_valid_i),
      .tbl_busy_i      (tbl_busy_i),
      .table_loading_o (table_loading),
      .table_done_o    (table_done),
      .table_error_o   (table_error),
      .desc_cmd_valid_o(desc_cmd_valid),
      .desc_cmd_ready_i(rd_cmd_ready[RdDesc]),
      .desc_cmd_o      (desc_cmd),
      .desc_beat_i     (rd_beat[RdDesc]),
      .desc_valid_i    (rd_valid[RdDesc] && !drain),
      .tab_cmd_valid_o (tab_cmd_valid),
      .tab_cmd_ready_i (rd_cmd_ready[RdTable]),
      .tab_cmd_o       (tab_cmd),
      .tab_beat_i      (rd_beat[RdTable]),
      .tab_valid_i     (rd_valid[RdTable] && !drain),
      .tab_ready_o     (tab_ready),
      .in_cmd_valid_o  (in_cmd_valid),
      .in_cmd_ready_i  (in_cmd_ready),
      .in_cmd_o        (in_cmd),
      .init_start_o    (init_start_o),
      .init_beat_o     (init_beat_o),
      .init_valid_o    (init_valid_o),
      .init_ready_i    (init_ready_i),
      .saved_read_ok_i (saved_read_ok),
      .bus_err_i       (bus_err),
      .timeout_i       (timeout),
      .timeout_slot_i  (timeout_slot),
      .nx_valid_o      (nx_valid),
      .nx_cfg_o        (nx_cfg),
      .nx_slot_o       (nx_slot),
      .nx_err_o        (nx_err),
      .nx_input_o      (nx_input),
      .nx_take_i       (nx_take)
  );

  slp_job_seq #(
      .Encoder(Encoder)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (eng_rst_ni),
      .drain_i         (drain),
      .cmpl_base_i     (cmpl_base),
      .cmpl_tail_i     (cmpl_tail),
      .cmpl_head_o     (cmpl_head),
      .job_count_o     (job_count),
      .abort_req_i     (abort_cmd),
      .cmpl_err_clear_i(cmpl_err_clear_cmd),
      .nx_valid_i      (nx_valid),
      .nx_cfg_i        (nx_cfg),
      .nx_slot_i       (nx_slot),
      .nx_err_i        (nx_err),
      .nx_input_i      (nx_input),
      .nx_take_o       (nx_take),
      .idle_state_i    (idle_state_i),
      .tables_valid_i  (tables_valid_i),
      .eng_idle_i      (eng_idle_i),
      .head_valid_o    (head_valid_o),
      .head_tag_o      (head_tag_o),
      .begin_i         (begin_i),
      .job_start_o     (job_start_o),
      .job_cfg_o       (job_cfg_o),
      .job_active_o    (job_active_o),
      .job_end_i       (job_end_i),
      .run_end_o       (run_end),
      .run_slot_o      (run_slot),
      .snap_take_i     (snap_take_i),
      .snap_kind_i     (snap_kind_i),
      .save_err_valid_i(save_err_valid),
      .save_err_kind_i (save_err_kind),
      .save_err_slot_i (save_err_slot),
      .err_o           (err_o),
      .err_valid_i     (err_valid_i),
      .err_code_i      (err_code_i),
      .err_pos_i       (err_pos_i),
      .stats_i         (stats_i),
      .overflow_i      (overflow_i),
      .bus_err_i       (bus_err),
      .timeout_i       (timeout),
      .timeout_slot_i  (timeout_slot),
      .bus_hang_i      (bus_hang),
      .rec_overflow_i  (rec_overflow),
      .rec_hdr_done_i  (rec_hdr_done_o),
      .rec_hdr_fits_i  (rec_hdr_fits_o),
      .in_cancel_o     (in_cancel),
      .cancel_slot_o   (cancel_slot),
      .in_drop_o       (in_drop),
      .out_cmd_valid_o (out_cmd_valid),
      .out_cmd_ready_i (out_cmd_ready),
      .out_cmd_o       (out_cmd),
      .out_last_i      (out_last),
      .close_valid_o   (close_valid),
      .close_ready_i   (close_ready),
      .rec_bytes_i     (Encoder ? rin_bytes_q : rec_bytes),
      .wr_pending_i    (wr_pending),
      .cmpl_cmd_valid_o(cmpl_cmd_valid),
      .cmpl_cmd_ready_i(wr_cmd_ready[WrCmpl]),
      .cmpl_cmd_o      (cmpl_cmd),
      .cmpl_o          (cmpl),
      .cmpl_valid_o    (cmpl_valid),
      .cmpl_ready_i    (cmpl_ready),
      .cmpl_done_i     (cmpl_done),
      .cmpl_err_i      (cmpl_err),
      .busy_o          (seq_busy),
      .cmpl_err_o      (cmpl_err_status),
      .cmpl_err_slot_o (cmpl_err_slot),
      .irq_job_done_o  (irq_job_done),
      .irq_job_error_o (irq_job_error),
      .irq_cmpl_err_o  (irq_cmpl_err)
  );

  // read streams
  always_comb begin
    rd_cmd_valid = '0;
    rd_cmd = '0;
    rd_cmd_valid[RdDesc] = desc_cmd_valid;
    rd_cmd[RdDesc] = desc_cmd;
    rd_cmd_valid[RdTable] = tab_cmd_valid;
    rd_cmd[RdTable] = tab_cmd;
    rd_cmd_valid[RdSlice] = !Encoder && in_cmd_valid;
    rd_cmd[RdSlice] = in_cmd;
    rd_cmd_valid[RdRecord] = Encoder && in_cmd_valid;
    rd_cmd[RdRecord] = in_cmd;
  end

  assign in_cmd_ready = Encoder ? rd_cmd_ready[RdRecord] : rd_cmd_ready[RdSlice];

  // job input packets
  assign in_beat = Encoder ? rd_beat[RdRecord] : rd_beat[RdSlice];
  assign in_valid = Encoder ? rd_valid[RdRecord] : rd_valid[RdSlice];

  slp_job_gate u_gate (
      .clk_i      (clk_i),
      .rst_ni     (eng_rst_ni),
      .job_start_i(job_start_o),
      .run_end_i  (run_end),
      .abort_i    (err_valid_i),
      .drop_i     (in_drop),
      .drain_i    (drain),
      .beat_i     (in_beat),
      .valid_i    (in_valid),
      .ready_o    (in_ready),
      .beat_o     (in_beat_o),
      .valid_o    (in_valid_o),
      .ready_i    (in_ready_i)
  );

  // every stream drains freely while the bus is being emptied
  always_comb begin
    rd_ready = '1;
    if (!drain) begin
      rd_ready[RdTable]  = tab_ready;
      rd_ready[RdSlice]  = Encoder || in_ready;
      rd_ready[RdRecord] = !Encoder || in_ready;
    end
  end

  always_comb begin
    rd_cancel = '0;
    if (Encoder) begin
      rd_cancel[RdRecord] = in_cancel;
    end else begin
      rd_cancel[RdSlice] = in_cancel;
    end
  end

  // write streams
  always_comb begin
    wr_cmd_valid = '0;
    wr_cmd = '0;
    wr_cmd_valid[WrRecord] = !Encoder && out_cmd_valid;
    wr_cmd[WrRecord] = out_cmd;
    wr_cmd_valid[WrSlice] = Encoder && out_cmd_valid;
    wr_cmd[WrSlice] = out_cmd;
    wr_cmd_valid[WrCmpl] = cmpl_cmd_valid;
    wr_cmd[WrCmpl] = cmpl_cmd;
    wr_cmd_valid[WrSnap] = snap_take_i;
    wr_cmd[WrSnap] = '{
        addr: job_cfg_o.save_addr[snap_kind_i],
        len: LenW'(SnapBytes),
        slot: run_slot
    };
  end

  slp_job_sets u_sets (
      .clk_i      (clk_i),
      .rst_ni     (eng_rst_ni),
      .cmd_i      (snap_take_i),
      .kind_i     (snap_kind_i),
      .slot_i     (run_slot),
      .b_valid_i  (axi_bvalid_i),
      .b_ready_i  (axi_bready_o),
      .b_id_i     (axi_bid_i),
      .b_resp_i   (axi_bresp_i),
      .err_valid_o(save_err_valid),
      .err_kind_o (save_err_kind),
      .err_slot_o (save_err_slot)
  );

  // A saved set is read once no snapshot write is buffered or unanswered and the running job
  // can't write the set any more. Sets are 512-byte aligned, so equal addresses are the only
  // overlap.
  for (genvar k = 0; k < SnapKinds; k++) begin : g_save_hit
    assign save_hit[k] = job_cfg_o.save_en[k] && (job_cfg_o.save_addr[k] == nx_cfg.init_addr);
  end

  assign saved_read_ok = !snap_pending && !(job_active_o && (save_hit != '0));

  assign out_cmd_ready = Encoder ? wr_cmd_ready[WrSlice] : wr_cmd_ready[WrRecord];

  // The port ends a decoder job only once the writer has taken the record beats of its blocks,
  // and the close still waits for the engine to go idle, so that no beat is left uncounted when
  // the closing job takes the record byte count, which is one cycle after the end pulse at the
  // earliest and is when the count settles. A job ended by a bus time-out closes at once, because
  // its engine may wait for the lost data.
  logic rec_wait_q;

  always_ff @(posedge clk_i or negedge eng_rst_ni) begin
    if (!eng_rst_ni) begin
      rec_wait_q <= 1'b0;
    end else if (run_end) begin
      rec_wait_q <= !Encoder && job_end_i;
    end else if (close_valid && close_ready) begin
      rec_wait_q <= 1'b0;
    end
  end

  // A closing decoder job flushes its record packet with a one-cycle end pulse. An encoder job
  // whose packer sent no last beat gets an empty one.
  assign axi_rec_beat  = rec_beat_i;
  assign axi_rec_end   = !Encoder && close_valid && close_ready;
  assign axi_rec_valid = !Encoder && rec_valid_i && !drain;
  assign rec_ready_o   = !Encoder && axi_rec_ready && !drain;

  always_comb begin
    axi_byte_beat = sout_beat_i;
    if (close_valid) begin
      axi_byte_beat = '{data: '0, count: '0, last: 1'b1};
    end
  end

  assign axi_byte_valid = Encoder && ((sout_valid_i && !drain) || close_valid);
  assign sout_ready_o = Encoder && axi_byte_ready && !close_valid && !drain;
  assign close_ready = Encoder ? axi_byte_ready : (eng_idle_i || !rec_wait_q);
  assign out_last = Encoder && sout_valid_i && sout_ready_o && sout_beat_i.last;

  // encoder input of the running job, for its record byte count and memory waits
  always_ff @(posedge clk_i or negedge eng_rst_ni) begin
    if (!eng_rst_ni) begin
      rin_done_q  <= 1'b0;
      rin_bytes_q <= '0;
    end else if (job_start_o) begin
      rin_done_q  <= 1'b0;
      rin_bytes_q <= '0;
    end else if (Encoder && in_valid_o && in_ready_i) begin
      if (in_beat_o.last) begin
        rin_done_q <= 1'b1;
      end
      if (job_active_o && !(err_valid_i && !job_start_o)) begin
        rin_bytes_q <= rin_bytes_q + 32'(in_beat_o.count);
      end
    end
  end

  assign wait_mem_o = job_active_o && (Encoder ?
      ((sout_valid_i && !sout_ready_o) || (in_ready_i && !in_valid_o && !rin_done_q)) :
      (rec_valid_i && !rec_ready_o));

  // The bus side keeps the pin reset, so a soft reset never abandons a transaction.
  slp_axi #(
      .RdUsed(~(RdStreams'(1) << (Encoder ? RdSlice : RdRecord))),
      .WrUsed(~(WrStreams'(1) << (Encoder ? WrRecord : WrSlice)))
  ) u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_awid_o      (axi_awid_o),
      .axi_awaddr_o    (axi_awaddr_o),
      .axi_awlen_o     (axi_awlen_o),
      .axi_awsize_o    (axi_awsize_o),
      .axi_awburst_o   (axi_awburst_o),
      .axi_awcache_o   (axi_awcache_o),
      .axi_awprot_o    (axi_awprot_o),
      .axi_awvalid_o   (axi_awvalid_o),
      .axi_awready_i   (axi_awready_i),
      .axi_wdata_o     (axi_wdata_o),
      .axi_wstrb_o     (axi_wstrb_o),
      .axi_wlast_o     (axi_wlast_o),
      .axi_wvalid_o    (axi_wvalid_o),
      .axi_wready_i    (axi_wready_i),
      .axi_bid_i       (axi_bid_i),
      .axi_bresp_i     (axi_bresp_i),
      .axi_bvalid_i    (axi_bvalid_i),
      .axi_bready_o    (axi_bready_o),
      .axi_arid_o      (axi_arid_o),
      .axi_araddr_o    (axi_araddr_o),
      .axi_arlen_o     (axi_arlen_o),
      .axi_arsize_o    (axi_arsize_o),
      .axi_arburst_o   (axi_arburst_o),
      .axi_arcache_o   (axi_arcache_o),
      .axi_arprot_o    (axi_arprot_o),
      .axi_arvalid_o   (axi_arvalid_o),
      .axi_arready_i   (axi_arready_i),
      .axi_rid_i       (axi_rid_i),
      .axi_rdata_i     (axi_rdata_i),
      .axi_rresp_i     (axi_rresp_i),
      .axi_rlast_i     (axi_rlast_i),
      .axi_rvalid_i    (axi_rvalid_i),
      .axi_rready_o    (axi_rready_o),
      .drain_i         (drain),
      .idle_o          (axi_idle),
      .bus_timeout_i   (bus_timeout),
      .timeout_o       (timeout),
      .timeout_slot_o  (timeout_slot),
      .rd_cmd_valid_i  (rd_cmd_valid),
      .rd_cmd_ready_o  (rd_cmd_ready),
      .rd_cmd_i        (rd_cmd),
      .rd_cancel_i     (rd_cancel),
      .rd_cancel_slot_i(cancel_slot),
      .rd_beat_o       (rd_beat),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .wr_cmd_valid_i  (wr_cmd_valid),
      .wr_cmd_ready_o  (wr_cmd_ready),
      .wr_cmd_i        (wr_cmd),
      .rec_beat_i      (axi_rec_beat),
      .rec_valid_i     (axi_rec_valid),
      .rec_ready_o     (axi_rec_ready),
      .rec_end_i       (axi_rec_end),
      .byte_beat_i     (axi_byte_beat),
      .byte_valid_i    (axi_byte_valid),
      .byte_ready_o    (axi_byte_ready),
      .cmpl_i          (cmpl),
      .cmpl_valid_i    (cmpl_valid),
      .cmpl_ready_o    (cmpl_ready),
      .snap_beat_i     (snap_beat_i),
      .snap_valid_i    (snap_beat_valid_i),
      .snap_ready_o    (snap_beat_ready_o),
      .snap_room_o     (snap_room_o),
      .snap_pending_o  (snap_pending),
      .cmpl_done_o     (cmpl_done),
      .cmpl_err_o      (cmpl_err),
      .rec_bytes_o     (rec_bytes),
      .rec_overflow_o  (rec_overflow),
      .rec_hdr_done_o  (rec_hdr_done_o),
      .rec_hdr_fits_o  (rec_hdr_fits_o),
      .wr_pending_o    (wr_pending),
      .bus_err_o       (bus_err)
  );

  `SLP_ASSERT(init_not_at_swap, init_start_o |-> !job_start_o)
  `SLP_ASSERT(start_needs_bank, job_start_o |-> $past(idle_state_i == IdleTable))
  `SLP_ASSERT(snap_cmd_taken, snap_take_i |-> wr_cmd_ready[WrSnap])
  `SLP_ASSERT(snap_while_running, snap_take_i |-> job_active_o && job_cfg_o.save_en[snap_kind_i])
  // a drain, an abort or the job's end may withdraw a beat
  `SLP_ASSERT(in_hold, in_valid_o && !in_ready_i |=> in_valid_o || drain || err_valid_i || run_end)
  `SLP_ASSERT(in_stable, in_valid_o && !in_ready_i |=> $stable(in_beat_o)
                         || drain || err_valid_i || run_end)
  `SLP_ASSERT(rec_end_after_job, axi_rec_end |-> !job_active_o)
  `SLP_ASSERT(rec_end_after_beats, axi_rec_end && rec_wait_q |-> !rec_valid_i)
  `SLP_ASSERT_KNOWN(head_valid_known, head_valid_o)
  `SLP_ASSERT_KNOWN(eng_rst_req_known, eng_rst_req_o)

endmodule
