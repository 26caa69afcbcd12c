module slp_hevc_enc
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the walk reads the standard and the sign hiding flag of the job
    input slp_job_cfg_t job_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic abort_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    input slp_rd_beat_t rin_i,
    input logic rin_valid_i,
    output logic rin_ready_o,
    output slp_enc_bin_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    output logic done_valid_o,
    output logic done_cbf_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  typedef enum logic [2:0] {
    RdIdle   = 3'd0,
    RdHeader = 3'd1,
    RdScan   = 3'd2,
    RdWalk   = 3'd3
  } rd_e;

  rd_e st_q;
  slp_resid_t pend_q;
  logic pend_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the H.264 fields of the request and the reserved fields of the header are not read
  slp_resid_t blk_q;
  slp_rec_hdr_t hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hiding_q;
  logic packet_done_q;
  logic halt_q;
  logic [63:0] bitmap_q;
  logic [63:0] scan_map_q;
  logic [SbIdxW-1:0] last_q;
  logic [SbIdxW-1:0] sb_q;
  logic half_q;
  logic [7:0][15:0] low_q;

  slp_hevc_item_t item_q;
  logic item_valid_q;
  logic item_ready;
  logic item_load;
  slp_hevc_item_t item_d;

  logic [1:0] wl;
  logic [63:0] scan_map;
  logic [SbIdxW-1:0] last_sb;
  logic hdr_bad;
  logic beat_missing;
  logic beat_bad;
  logic take_beat;
  logic listed;
  logic listed_next;
  logic needs_beats;
  logic [SbCountW-1:0] map_count;

  logic rd_err;
  slp_err_e rd_code;
  slp_err_ev_t prep_err;
  slp_hevc_prep_t prep;
  logic prep_valid;
  logic prep_ready;
  logic emit_idle;
  logic prep_idle;
  logic cnt_push;
  logic cnt_valid;
  logic [2:0] cnt_count;
  logic cnt_room;

  assign wl  = 2'(blk_q.log2_size - 3'd2);
  assign hdr = slp_rec_hdr_t'(rin_i.data);

  // header fields against the residual request
  always_comb begin
    logic [63:0] outside;
    map_count = '0;
    for (int b = 0; b < 64; b++) begin
      map_count = map_count + SbCountW'(hdr.bitmap[b]);
    end
    outside = ~((64'd1 << (7'd1 << {wl, 1'b0})) - 64'd1);
    if (wl == 2'd3) begin
      outside = '0;
    end
    hdr_bad = (hdr.magic != RecordMagic) || !hdr.standard || !hdr.cbf ||
        (hdr.tq_bypass != blk_q.tq_bypass) || (hdr.size_or_cat != blk_q.log2_size) ||
        (hdr.c_idx != blk_q.c_idx) || (hdr.scan_idx != blk_q.scan_idx) ||
        (hdr.blk_tag != blk_q.blk_tag) || (hdr.sb_count != map_count) ||
        (hdr.sb_count == '0) || ((hdr.bitmap & outside) != '0);
  end

  // listed sub-blocks in scan order, and the last one
  always_comb begin
    logic [5:0] pos;
    scan_map = '0;
    last_sb  = '0;
    for (int i = 0; i < 64; i++) begin
      pos = scan_pos(wl, blk_q.scan_idx, 6'(i));
      if (i < (1 << {wl, 1'b0})) begin
        scan_map[i] = bitmap_q[map_bit(wl, pos[2:0], pos[5:3])];
      end
      if (scan_map[i]) begin
        last_sb = 6'(i);
      end
    end
  end

  assign listed = scan_map_q[sb_q];
  assign listed_next = scan_map_q[sb_q-1'b1];
  assign needs_beats = (sb_q == last_q) || listed;

  // the job's packet ended, or ends here without data
  assign beat_missing = packet_done_q || (rin_i.count == '0);
  assign beat_bad = (rin_i.count != 5'd16) || (rin_i.lo != '0);

  always_comb begin
    rin_ready_o = 1'b0;
    case (st_q)
      RdHeader: rin_ready_o = !packet_done_q && !rin_i.err && !halt_q && !abort_i && cnt_room;
      RdWalk: begin
        rin_ready_o = needs_beats && !packet_done_q && !rin_i.err && !halt_q && !abort_i &&
            (!half_q || !item_valid_q || item_ready);
      end
      default:  ;
    endcase
  end

  assign take_beat = rin_valid_i && rin_ready_o;

  // reader errors: the header, a missing beat, a beat that is not whole
  always_comb begin
    rd_err  = 1'b0;
    rd_code = ErrNone;
    if (!halt_q && (st_q == RdHeader || (st_q == RdWalk && needs_beats))) begin
      if (packet_done_q) begin
        rd_err  = 1'b1;
        rd_code = ErrRecordUnderrun;
      end else if (take_beat && !rin_i.err) begin
        if (beat_missing) begin
          rd_err  = 1'b1;
          rd_code = ErrRecordUnderrun;
        end else if (beat_bad || (st_q == RdHeader && hdr_bad)) begin
          rd_err  = 1'b1;
          rd_code = ErrRecordField;
        end
      end
    end
  end

  // the next item: a listed sub-block once both beats are in, or empty sub-blocks
  always_comb begin
    item_d = '0;
    item_d.sb = sb_q;
    item_d.has_last = (sb_q == last_q);
    item_d.has_csbf = (sb_q != last_q) && (sb_q != '0);
    item_d.blk_end = (sb_q == '0);
    item_d.log2_size = blk_q.log2_size;
    item_d.c_idx = blk_q.c_idx;
    item_d.scan_idx = blk_q.scan_idx;
    item_d.hiding = hiding_q;
    item_d.csbf = bitmap_q;
    item_d.coef = {rin_i.data, low_q};
    // significance in scan order, so that the ranks of the preparation stage need no scan
    for (int n = 0; n < 16; n++) begin
      item_d.sig[n] = (item_d.coef[raster4(blk_q.scan_idx, 4'(n))] != '0);
    end
    item_load = 1'b0;
    if (st_q == RdWalk && !halt_q && !rd_err && (!item_valid_q || item_ready)) begin
      if (needs_beats) begin
        item_d.kind = ItemSb;
        item_load   = take_beat && half_q;
      end else if (sb_q != '0) begin
        item_d.kind = ItemEmpty;
        item_d.two  = (sb_q != SbIdxW'(1)) && !listed_next;
        item_load   = 1'b1;
      end else begin
        item_d.kind = ItemZero;
        item_load   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q <= RdIdle;
      pend_valid_q <= 1'b0;
      pend_q <= '0;
      blk_q <= '0;
      hiding_q <= 1'b0;
      packet_done_q <= 1'b0;
      halt_q <= 1'b0;
      bitmap_q <= '0;
      scan_map_q <= '0;
      last_q <= '0;
      sb_q <= '0;
      half_q <= 1'b0;
      item_valid_q <= 1'b0;
    end else if (job_start_i) begin
      st_q <= RdIdle;
      pend_valid_q <= 1'b0;
      packet_done_q <= 1'b0;
      halt_q <= 1'b0;
      half_q <= 1'b0;
      item_valid_q <= 1'b0;
    end else begin
      if (resid_valid_i && resid_ready_o) begin
        pend_valid_q <= 1'b1;
        pend_q <= resid_i;
      end
      if (take_beat && rin_i.last) begin
        packet_done_q <= 1'b1;
      end
      if (item_valid_q && item_ready) begin
        item_valid_q <= 1'b0;
      end
      if (item_load) begin
        item_valid_q <= 1'b1;
      end

      case (st_q)
        RdIdle: begin
          if (pend_valid_q && !halt_q) begin
            blk_q <= pend_q;
            hiding_q <= job_cfg_i.sign_hiding && !pend_q.tq_bypass;
            pend_valid_q <= 1'b0;
            st_q <= RdHeader;
          end
        end
        RdHeader: begin
          if (take_beat && !rin_i.err && !rd_err) begin
            bitmap_q <= hdr.bitmap;
            st_q <= RdScan;
          end
        end
        RdScan: begin
          scan_map_q <= scan_map;
          last_q <= last_sb;
          sb_q <= last_sb;
          half_q <= 1'b0;
          st_q <= RdWalk;
        end
        RdWalk: begin
          if (take_beat && !half_q) begin
            half_q <= 1'b1;
          end
          if (item_load) begin
            half_q <= 1'b0;
            if (sb_q == '0) begin
              st_q <= RdIdle;
            end else begin
              sb_q <= sb_q - ((item_d.kind == ItemEmpty && item_d.two) ? 6'd2 : 6'd1);
            end
          end
        end
        default: st_q <= RdIdle;
      endcase

      // an abort or an error stops the walk, and the job unit drops the rest of the packet
      if (rd_err || prep_err.valid || (take_beat && rin_i.err)) begin
        halt_q <= 1'b1;
      end
      if (abort_i) begin
        halt_q <= 1'b1;
        pend_valid_q <= 1'b0;
        item_valid_q <= 1'b0;
        st_q <= RdIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat && !half_q) begin
      low_q <= rin_i.data;
    end
    if (item_load) begin
      item_q <= item_d;
    end
  end

  assign resid_ready_o = !pend_valid_q && !halt_q && !abort_i;

  slp_hevc_enc_prep u_prep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort_i || job_start_i),
      .halt_i      (halt_q),
      .item_i      (item_q),
      .item_valid_i(item_valid_q),
      .item_ready_o(item_ready),
      .prep_o      (prep),
      .prep_valid_o(prep_valid),
      .prep_ready_i(prep_ready),
      .err_o       (prep_err),
      .idle_o      (prep_idle)
  );

  slp_hevc_enc_emit u_emit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (abort_i || job_start_i),
      .halt_i         (halt_q),
      .prep_i         (prep),
      .prep_valid_i   (prep_valid),
      .prep_ready_o   (prep_ready),
      .bin_req_o      (bin_req_o),
      .bin_req_valid_o(bin_req_valid_o),
      .bin_req_ready_i(bin_req_ready_i),
      .done_valid_o   (done_valid_o),
      .idle_o         (emit_idle)
  );

  // sub-block counts of the blocks in flight, answered in order at each block's end
  slp_fifo #(
      .PushUnchecked(1'b1),
      .PopUnchecked(1'b1),
      .Width(SbCountW),
      .Depth(4)
  ) u_count (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (abort_i || job_start_i),
      .push_valid_i(cnt_push),
      .push_ready_o(cnt_room),
      .push_data_i (hdr.sb_count),
      .pop_valid_o (cnt_valid),
      .pop_ready_i (done_valid_o),
      .pop_data_o  (done_sb_count_o),
      .count_o     (cnt_count)
  );

  assign cnt_push   = (st_q == RdHeader) && take_beat && !rin_i.err && !rd_err;
  assign done_cbf_o = 1'b1;

  always_comb begin
    err_o = '0;
    if (rd_err) begin
      err_o.valid = 1'b1;
      err_o.code  = rd_code;
    end else if (prep_err.valid && !halt_q) begin
      err_o = prep_err;
    end
  end

  assign idle_o = (st_q == RdIdle || halt_q) && !pend_valid_q &&
      !item_valid_q && prep_idle && emit_idle;

  `SLP_ASSERT(count_room, cnt_push |-> cnt_room)
  `SLP_ASSERT(count_for_done, done_valid_o |-> cnt_valid && cnt_count != '0)
  `SLP_ASSERT(item_hold,
              item_valid_q && !item_ready && !abort_i && !job_start_i |=> item_valid_q && $stable
              (item_q))

endmodule
