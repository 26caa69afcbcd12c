module slp_hevc_enc_read
  import slp_pkg::*;
  import slp_hevc_pkg::*;
#(
    parameter bit InOrder = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic sign_hiding_i,
    input logic abort_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    input slp_rd_beat_t rin_i,
    input logic rin_valid_i,
    output logic rin_ready_o,
    output slp_hevc_item_t item_o,
    output logic item_valid_o,
    input logic item_ready_i,
    input slp_err_ev_t stage_err_i,
    input logic stage_err_last_i,
    input logic stages_idle_i,
    input logic block_done_i,
    output logic [SbCountW-1:0] done_sb_count_o,
    output logic halt_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned MapBytes = 8;
  localparam int unsigned ByteW = 8;
  localparam int unsigned ByteCountW = 4;

  typedef enum logic [1:0] {
    ReadIdle   = 2'd0,
    ReadHeader = 2'd1,
    ReadCheck  = 2'd2,
    ReadWalk   = 2'd3
  } read_state_e;

  read_state_e state_q;
  slp_resid_t pending_q;
  logic pending_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the H.264 fields of the request and the reserved fields of the header are not read
  slp_resid_t block_q;
  slp_rec_hdr_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hiding_q;
  logic packet_done_q;
  logic halt_q;

  // header check, one cycle after the header beat
  logic fields_bad_q;
  logic [SbCountW-1:0] sb_count_q;
  logic [MapBytes-1:0][ByteCountW-1:0] byte_count_q;
  logic fields_bad;
  logic [MapBytes-1:0][ByteCountW-1:0] byte_count;
  logic [SbCountW-1:0] map_count;
  logic header_bad;

  // sub-block walk
  logic [63:0] bitmap_q;
  logic [63:0] listed_q;
  logic [SbIdxW-1:0] last_sb_q;
  logic [SbIdxW-1:0] current_sb_q;
  logic second_beat_q;
  logic [7:0][15:0] first_beat_q;
  logic [1:0] log2_side;
  logic [63:0] listed;
  logic [SbIdxW-1:0] last_sb;
  logic current_listed;
  logic next_listed;
  logic needs_beats;
  logic beat_missing;
  logic beat_bad;
  logic take_beat;

  slp_hevc_item_t item_q;
  logic item_valid_q;
  logic item_load;
  slp_hevc_item_t item_d;

  logic read_err;
  slp_err_e read_code;
  logic stage_first;
  logic held_valid_q;
  slp_err_e held_code_q;
  logic done_count_push;
  logic done_count_valid;
  logic [2:0] done_count_level;
  logic done_count_room;

  assign log2_side = 2'(block_q.log2_size - 3'd2);
  assign header = slp_rec_hdr_t'(rin_i.data);

  // header fields against the residual request, and the set bits of each bitmap byte
  always_comb begin
    logic [63:0] outside;
    outside = ~((64'd1 << (7'd1 << {log2_side, 1'b0})) - 64'd1);
    if (log2_side == 2'd3) begin
      outside = '0;
    end
    fields_bad = (header.magic != RecordMagic) || !header.standard || !header.cbf ||
        (header.tq_bypass != block_q.tq_bypass) || (header.size_or_cat != block_q.log2_size) ||
        (header.c_idx != block_q.c_idx) || (header.scan_idx != block_q.scan_idx) ||
        (header.blk_tag != block_q.blk_tag) || (header.sb_count == '0) ||
        ((header.bitmap & outside) != '0);
    for (int s = 0; s < MapBytes; s++) begin
      byte_count[s] = '0;
      for (int b = 0; b < ByteW; b++) begin
        byte_count[s] = byte_count[s] + ByteCountW'(header.bitmap[s*ByteW+b]);
      end
    end
  end

  // The bitmap is counted by bytes, registered before the sum, because the
  // equivalence proof of a 64-bit count against its synthesized form does not end.
  always_comb begin
    map_count = '0;
    for (int s = 0; s < MapBytes; s++) begin
      map_count = map_count + SbCountW'(byte_count_q[s]);
    end
    header_bad = fields_bad_q || (map_count != sb_count_q);
  end

  // listed sub-blocks in scan order, and the last one
  always_comb begin
    logic [5:0] sb_pos;
    listed  = '0;
    last_sb = '0;
    for (int i = 0; i < 64; i++) begin
      sb_pos = scan_pos(log2_side, block_q.scan_idx, 6'(i));
      if (i < (1 << {log2_side, 1'b0})) begin
        listed[i] = bitmap_q[map_bit(log2_side, sb_pos[2:0], sb_pos[5:3])];
      end
      if (listed[i]) begin
        last_sb = 6'(i);
      end
    end
  end

  assign current_listed = listed_q[current_sb_q];
  assign next_listed = listed_q[current_sb_q-1'b1];
  assign needs_beats = (current_sb_q == last_sb_q) || current_listed;

  // the job's packet ended, or ends here without data
  assign beat_missing = packet_done_q || (rin_i.count == '0);
  assign beat_bad = (rin_i.count != 5'd16) || (rin_i.lo != '0);

  always_comb begin
    rin_ready_o = 1'b0;
    case (state_q)
      ReadHeader: begin
        rin_ready_o = !packet_done_q && !rin_i.err && !halt_q && !abort_i && done_count_room;
      end
      ReadWalk: begin
        rin_ready_o = needs_beats && !packet_done_q && !rin_i.err && !halt_q && !abort_i &&
            (!second_beat_q || !item_valid_q || item_ready_i);
      end
      default: ;
    endcase
  end

  assign take_beat = rin_valid_i && rin_ready_o;

  // reader errors: a missing beat, a beat that is not whole, the header
  always_comb begin
    read_err  = 1'b0;
    read_code = ErrNone;
    if (!halt_q) begin
      if (state_q == ReadCheck) begin
        if (header_bad && !abort_i) begin
          read_err  = 1'b1;
          read_code = ErrRecordField;
        end
      end else if (state_q == ReadHeader || (state_q == ReadWalk && needs_beats)) begin
        if (packet_done_q) begin
          read_err  = 1'b1;
          read_code = ErrRecordUnderrun;
        end else if (take_beat && !rin_i.err) begin
          if (beat_missing) begin
            read_err  = 1'b1;
            read_code = ErrRecordUnderrun;
          end else if (beat_bad) begin
            read_err  = 1'b1;
            read_code = ErrRecordField;
          end
        end
      end
    end
  end

  // the next item: a listed sub-block once both beats are in, or empty sub-blocks
  always_comb begin
    item_d = '0;
    item_d.sb = current_sb_q;
    item_d.has_last = (current_sb_q == last_sb_q);
    item_d.has_csbf = (current_sb_q != last_sb_q) && (current_sb_q != '0);
    item_d.blk_end = (current_sb_q == '0);
    item_d.log2_size = block_q.log2_size;
    item_d.c_idx = block_q.c_idx;
    item_d.scan_idx = block_q.scan_idx;
    item_d.hiding = hiding_q;
    item_d.csbf = bitmap_q;
    item_d.coef = {rin_i.data, first_beat_q};
    // significance in scan order, so that the ranks of the preparation stage need no scan
    for (int n = 0; n < 16; n++) begin
      item_d.sig[n] = (item_d.coef[raster4(block_q.scan_idx, 4'(n))] != '0);
    end
    item_load = 1'b0;
    if (state_q == ReadWalk && !halt_q && !read_err && (!item_valid_q || item_ready_i)) begin
      if (needs_beats) begin
        item_d.kind = ItemSb;
        item_load   = take_beat && second_beat_q;
      end else if (current_sb_q != '0) begin
        item_d.kind = ItemEmpty;
        item_d.two  = (current_sb_q != SbIdxW'(1)) && !next_listed;
        item_load   = 1'b1;
      end else begin
        item_d.kind = ItemZero;
        item_load   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ReadIdle;
      pending_valid_q <= 1'b0;
      pending_q <= '0;
      block_q <= '0;
      hiding_q <= 1'b0;
      packet_done_q <= 1'b0;
      halt_q <= 1'b0;
      fields_bad_q <= 1'b0;
      sb_count_q <= '0;
      byte_count_q <= '0;
      bitmap_q <= '0;
      listed_q <= '0;
      last_sb_q <= '0;
      current_sb_q <= '0;
      second_beat_q <= 1'b0;
      item_valid_q <= 1'b0;
    end else if (job_start_i) begin
      state_q <= ReadIdle;
      pending_valid_q <= 1'b0;
      packet_done_q <= 1'b0;
      halt_q <= 1'b0;
      second_beat_q <= 1'b0;
      item_valid_q <= 1'b0;
    end else begin
      if (resid_valid_i && resid_ready_o) begin
        pending_valid_q <= 1'b1;
        pending_q <= resid_i;
      end
      if (take_beat && rin_i.last) begin
        packet_done_q <= 1'b1;
      end
      if (item_valid_q && item_ready_i) begin
        item_valid_q <= 1'b0;
      end
      if (item_load) begin
        item_valid_q <= 1'b1;
      end

      case (state_q)
        ReadIdle: begin
          if (pending_valid_q && !halt_q) begin
            block_q <= pending_q;
            hiding_q <= sign_hiding_i && !pending_q.tq_bypass;
            pending_valid_q <= 1'b0;
            state_q <= ReadHeader;
          end
        end
        ReadHeader: begin
          if (take_beat && !rin_i.err && !read_err) begin
            fields_bad_q <= fields_bad;
            sb_count_q <= header.sb_count;
            byte_count_q <= byte_count;
            bitmap_q <= header.bitmap;
            state_q <= ReadCheck;
          end
        end
        ReadCheck: begin
          listed_q <= listed;
          last_sb_q <= last_sb;
          current_sb_q <= last_sb;
          second_beat_q <= 1'b0;
          state_q <= ReadWalk;
        end
        ReadWalk: begin
          if (take_beat && !second_beat_q) begin
            second_beat_q <= 1'b1;
          end
          if (item_load) begin
            second_beat_q <= 1'b0;
            if (current_sb_q == '0) begin
              state_q <= ReadIdle;
            end else begin
              current_sb_q <= current_sb_q -
                  ((item_d.kind == ItemEmpty && item_d.two) ? 6'd2 : 6'd1);
            end
          end
        end
        default: state_q <= ReadIdle;
      endcase

      // an abort or an error stops the reader, and the job unit drops the rest of the packet
      if (read_err || stage_err_i.valid || (take_beat && rin_i.err)) begin
        halt_q <= 1'b1;
      end
      if (abort_i) begin
        halt_q <= 1'b1;
        pending_valid_q <= 1'b0;
        item_valid_q <= 1'b0;
        state_q <= ReadIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat && !second_beat_q) begin
      first_beat_q <= rin_i.data;
    end
    if (item_load) begin
      item_q <= item_d;
    end
  end

  assign resid_ready_o = !pending_valid_q && !halt_q && !abort_i;
  assign item_o = item_q;
  assign item_valid_o = item_valid_q;
  assign halt_o = halt_q;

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
      .push_valid_i(done_count_push),
      .push_ready_o(done_count_room),
      .push_data_i (sb_count_q),
      .pop_valid_o (done_count_valid),
      .pop_ready_i (block_done_i),
      .pop_data_o  (done_sb_count_o),
      .count_o     (done_count_level)
  );

  // the room was reserved when the header beat was taken
  assign done_count_push = (state_q == ReadCheck) && !halt_q && !abort_i && !header_bad;

  // In order, an error waits until every item formed before it has been issued, so the
  // blocks ahead of the failing one are done before the abort. A check of the preparation
  // stage fails an item formed before the reader's own error. It comes first when that item
  // ends a block or one follows it, and otherwise, in the same block, only if the sub-block
  // is empty, because the sign parity is judged after the whole record has been read.
  assign stage_first = stage_err_i.valid &&
      (!(held_valid_q || read_err) || stage_err_last_i || (item_valid_q && item_q.blk_end) ||
       stage_err_i.code == ErrRecordEmpty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_code_q  <= ErrNone;
    end else if (abort_i || job_start_i || err_o.valid) begin
      held_valid_q <= 1'b0;
    end else if (InOrder && stage_first) begin
      held_valid_q <= 1'b1;
      held_code_q  <= stage_err_i.code;
    end else if (InOrder && read_err && !held_valid_q) begin
      held_valid_q <= 1'b1;
      held_code_q  <= read_code;
    end
  end

  always_comb begin
    err_o = '0;
    if (InOrder) begin
      err_o.valid = held_valid_q && !item_valid_q && stages_idle_i;
      err_o.code  = held_code_q;
    end else if (read_err) begin
      err_o.valid = 1'b1;
      err_o.code  = read_code;
    end else if (stage_err_i.valid && !halt_q) begin
      err_o = stage_err_i;
    end
  end

  assign idle_o = (state_q == ReadIdle || halt_q) && !pending_valid_q && !item_valid_q;

  `SLP_ASSERT(count_push_room, done_count_push |-> done_count_room)
  `SLP_ASSERT(error_held_halts, held_valid_q |-> halt_q)
  `SLP_ASSERT(count_for_done, block_done_i |-> done_count_valid && done_count_level != '0)
  `SLP_ASSERT(item_hold,
              item_valid_q && !item_ready_i && !abort_i && !job_start_i |=> item_valid_q && $stable
              (item_q))

endmodule
