module slp_rdo_port_queue
  import slp_pkg::*;
  import slp_rdo_pkg::*;
#(
    parameter  int unsigned Depth  = 8,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input slp_rdo_entry_t push_entry_i,
    input logic end_i,
    input logic [OverlayW-1:0] end_overlay_i,
    output logic room_o,
    input logic kill_i,
    input slp_rdo_err_e [OverlaySlots-1:0] cand_status_i,
    input logic [OverlaySlots-1:0][DistW-1:0] cand_distortion_i,
    input logic [OverlaySlots-1:0][CandIdxW-1:0] cand_index_i,
    input slp_enc_bin_t walk_group_i,
    input logic walk_group_valid_i,
    output logic walk_group_ready_o,
    input logic walk_done_i,
    output logic block_done_o,
    output slp_rdo_group_t group_o,
    output logic group_valid_o,
    input logic group_ready_i,
    output slp_rdo_mark_t mark_o,
    output logic mark_valid_o,
    input logic mark_ready_i,
    input logic dec_done_i,
    output logic wait_walk_o,
    output logic wait_merge_o,
    output logic wait_out_o,
    output logic empty_o
);

  `include "slp_assert.svh"

  localparam int unsigned DecCountW = 8;

  // entries
  slp_rdo_entry_t entry_q[Depth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] live_q;
  logic [CountW-1:0] dead_q;

  // walk group staged for the head block
  slp_enc_bin_t hold_q;
  logic hold_valid_q;
  logic hold_end_q;

  // outputs
  slp_rdo_group_t out_q;
  logic out_valid_q;
  logic out_mark_pending_q;
  slp_rdo_mark_t mark_q;
  logic mark_valid_q;
  logic [DecCountW-1:0] dec_owed_q;
  logic [DecCountW-1:0] commit_left_q;

  slp_rdo_entry_t head;
  slp_rdo_entry_e tail_kind;
  logic tail_last;
  logic [OverlayW-1:0] tail_overlay;
  slp_rdo_dec_info_t head_dec;
  logic head_valid;
  logic head_sealed;
  logic head_dead;
  logic held_end;
  logic commit_wait;
  logic out_take;
  logic out_free;
  logic mark_take;
  logic mark_free;
  logic walk_take;
  logic hold_move;
  logic pop;
  logic merge_end;
  logic push_any;
  slp_rdo_entry_t push_entry;
  logic load_group;
  slp_rdo_group_t load_value;
  logic load_end_mark;
  logic load_dec_mark;
  slp_rdo_mark_t end_mark;
  slp_rdo_mark_t dec_mark;
  logic commit_push;
  logic live_pop;
  logic dead_pop;

  assign head = entry_q[rd_ptr_q];
  assign tail_kind = entry_q[wr_ptr_q-1'b1].kind;
  assign tail_last = entry_q[wr_ptr_q-1'b1].last;
  assign tail_overlay = entry_q[wr_ptr_q-1'b1].overlay;
  assign head_dec = slp_rdo_dec_info_t'(head.data[DecInfoW-1:0]);
  assign head_valid = (count_q != '0);
  assign held_end = hold_valid_q && hold_end_q;

  // the most recent group of a candidate waits until its successor or its end is known
  assign head_sealed = head.last || (count_q > CountW'(1));
  assign head_dead = (head.kind == EntryBlock) && (dead_q != '0) && !held_end;
  assign commit_wait = (commit_left_q != '0);

  assign out_take = group_valid_o && group_ready_i;
  assign out_free = !out_valid_q || out_take;
  assign mark_take = mark_valid_q && mark_ready_i;
  assign mark_free = !mark_valid_q || mark_take;

  // candidate end marks
  always_comb begin
    end_mark = '0;
    end_mark.kind = MarkCandEnd;
    end_mark.overlay = head.overlay;
    end_mark.distortion = cand_distortion_i[head.overlay];
    end_mark.index = cand_index_i[head.overlay];
    end_mark.status = cand_status_i[head.overlay];
    dec_mark = '0;
    dec_mark.kind = (head.kind == EntryDecBegin) ? MarkDecBegin : MarkDecEnd;
    dec_mark.tag = head_dec.tag;
    dec_mark.lambda = head_dec.lambda;
    dec_mark.commit = head_dec.commit;
    dec_mark.status = head_dec.status;
  end

  // head of the queue
  always_comb begin
    logic group_room;
    group_room = out_free && !commit_wait && !kill_i;
    pop = 1'b0;
    hold_move = 1'b0;
    load_group = 1'b0;
    load_value = '0;
    load_value.overlay = head.overlay;
    load_end_mark = 1'b0;
    load_dec_mark = 1'b0;
    live_pop = 1'b0;
    dead_pop = 1'b0;
    if (head_valid && !kill_i) begin
      unique case (head.kind)
        EntrySyntax: begin
          if (head_sealed && group_room && (!head.last || mark_free)) begin
            pop = 1'b1;
            load_group = 1'b1;
            load_value.bin = slp_enc_bin_t'(head.data[BinGroupW-1:0]);
            load_value.has_bins = 1'b1;
            load_value.last = head.last;
            load_end_mark = head.last;
          end
        end
        EntryBlock: begin
          if (head_dead) begin
            // a block lost to a walk abort still ends its candidate
            if (!head.last || (group_room && mark_free)) begin
              pop = 1'b1;
              dead_pop = 1'b1;
              load_group = head.last;
              load_value.last = 1'b1;
              load_end_mark = head.last;
            end
          end else if (hold_valid_q && (!hold_end_q || head_sealed) && group_room &&
                       (!(hold_end_q && head.last) || mark_free)) begin
            hold_move = 1'b1;
            pop = hold_end_q;
            live_pop = hold_end_q;
            load_group = 1'b1;
            load_value.bin = hold_q;
            load_value.has_bins = 1'b1;
            load_value.last = hold_end_q && head.last;
            load_end_mark = hold_end_q && head.last;
          end
        end
        EntryCandEnd: begin
          if (group_room && mark_free) begin
            pop = 1'b1;
            load_group = 1'b1;
            load_value.last = 1'b1;
            load_end_mark = 1'b1;
          end
        end
        default: begin
          if (mark_free) begin
            pop = 1'b1;
            load_dec_mark = 1'b1;
          end
        end
      endcase
    end
  end

  assign commit_push = load_dec_mark && (head.kind == EntryDecEnd) && head_dec.commit;

  // walk groups are staged one ahead, so the block end is known before the group leaves
  assign walk_group_ready_o = (!hold_valid_q || hold_move) && !kill_i;
  assign walk_take = walk_group_valid_i && walk_group_ready_o;
  assign block_done_o = walk_take && walk_done_i;

  // a candidate end closes the tail group of its candidate, or queues an empty group
  assign merge_end = end_i && head_valid && (tail_kind inside {EntrySyntax, EntryBlock}) &&
      (tail_overlay == end_overlay_i) && !tail_last && !(pop && count_q == CountW'(1));

  always_comb begin
    push_any   = push_i || (end_i && !merge_end);
    push_entry = push_entry_i;
    if (!push_i) begin
      push_entry = '0;
      push_entry.kind = EntryCandEnd;
      push_entry.overlay = end_overlay_i;
      push_entry.last = 1'b1;
    end
  end

  assign room_o = (count_q != CountW'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      live_q   <= '0;
      dead_q   <= '0;
    end else begin
      if (push_any) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_any) - CountW'(pop);

      // blocks not yet ended by the walk are dead after an abort
      if (kill_i) begin
        dead_q <= dead_q + live_q - CountW'(held_end);
        live_q <= CountW'(held_end);
      end else begin
        live_q <= live_q + CountW'(push_i && push_entry_i.kind == EntryBlock) - CountW'(live_pop);
        dead_q <= dead_q - CountW'(dead_pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_any) begin
      entry_q[wr_ptr_q] <= push_entry;
    end
    if (merge_end) begin
      entry_q[wr_ptr_q-1'b1].last <= 1'b1;
    end
  end

  // staged walk group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_end_q <= 1'b0;
      hold_q <= '0;
    end else if (kill_i) begin
      hold_valid_q <= held_end;
    end else begin
      if (walk_take) begin
        hold_valid_q <= 1'b1;
        hold_end_q <= walk_done_i;
        hold_q <= walk_group_i;
      end else if (hold_move) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // group and mark registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_mark_pending_q <= 1'b0;
      out_q <= '0;
      mark_valid_q <= 1'b0;
      mark_q <= '0;
      dec_owed_q <= '0;
      commit_left_q <= '0;
    end else begin
      if (load_group) begin
        out_valid_q <= 1'b1;
        out_q <= load_value;
      end else if (out_take) begin
        out_valid_q <= 1'b0;
      end

      if (load_end_mark) begin
        out_mark_pending_q <= 1'b1;
      end else if (mark_take) begin
        out_mark_pending_q <= 1'b0;
      end

      if (load_end_mark || load_dec_mark) begin
        mark_valid_q <= 1'b1;
        mark_q <= load_end_mark ? end_mark : dec_mark;
      end else if (mark_take) begin
        mark_valid_q <= 1'b0;
      end

      // decisions whose merge is not yet applied
      dec_owed_q <= dec_owed_q + DecCountW'(load_dec_mark && head.kind == EntryDecEnd) -
          DecCountW'(dec_done_i);
      if (commit_push) begin
        commit_left_q <= dec_owed_q + 1'b1 - DecCountW'(dec_done_i);
      end else if (dec_done_i && commit_wait) begin
        commit_left_q <= commit_left_q - 1'b1;
      end
    end
  end

  // the end mark of a candidate leaves no later than its last group
  assign group_o = out_q;
  assign group_valid_o = out_valid_q && (!out_mark_pending_q || mark_ready_i);
  assign mark_o = mark_q;
  assign mark_valid_o = mark_valid_q;

  assign wait_walk_o = head_valid && (head.kind == EntryBlock) && !head_dead && !hold_valid_q;
  assign wait_merge_o = head_valid && commit_wait && (head.kind != EntryDecBegin) &&
      (head.kind != EntryDecEnd);
  assign wait_out_o = out_valid_q;
  assign empty_o = !head_valid && !out_valid_q && !mark_valid_q && !hold_valid_q &&
      (dec_owed_q == '0);

  `SLP_ASSERT_HANDSHAKE(group_out, group_valid_o, group_ready_i, group_o)
  `SLP_ASSERT_HANDSHAKE(mark_out, mark_valid_o, mark_ready_i, mark_o)
  `SLP_ASSERT(no_overflow, push_any |-> room_o || pop)
  `SLP_ASSERT(one_push, !(push_i && end_i))
  `SLP_ASSERT(no_push_on_kill, kill_i |-> !push_i && !walk_take)
  `SLP_ASSERT(done_known, walk_take |-> !$isunknown(walk_done_i))
  `SLP_ASSERT(end_mark_with_group, out_take && out_q.last |-> !out_mark_pending_q || mark_take)
  `SLP_ASSERT(dec_done_owed, dec_done_i |-> dec_owed_q != '0)
  `SLP_ASSERT(blocks_counted, live_q + dead_q <= count_q)

endmodule
