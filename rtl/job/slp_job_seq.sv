module slp_job_seq
  import slp_pkg::*;
#(
    parameter bit Encoder = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic [AddrW-1:0] cmpl_base_i,
    input logic [RingPtrW-1:0] cmpl_tail_i,
    output logic [RingPtrW-1:0] cmpl_head_o,
    output logic [31:0] job_count_o,
    input logic abort_req_i,
    input logic cmpl_err_clear_i,
    input logic nx_valid_i,
    input slp_job_cfg_t nx_cfg_i,
    input logic [SlotW-1:0] nx_slot_i,
    input slp_err_e nx_err_i,
    input logic nx_input_i,
    output logic nx_take_o,
    input slp_idle_e idle_state_i,
    input logic tables_valid_i,
    input logic eng_idle_i,
    output logic head_valid_o,
    output logic [JobTagW-1:0] head_tag_o,
    input logic begin_i,
    output logic job_start_o,
    output slp_job_cfg_t job_cfg_o,
    output logic job_active_o,
    input logic job_end_i,
    output logic run_end_o,
    output logic [SlotW-1:0] run_slot_o,
    input logic snap_take_i,
    input slp_snap_e snap_kind_i,
    input logic save_err_valid_i,
    input slp_snap_e save_err_kind_i,
    input logic [SlotW-1:0] save_err_slot_i,
    output slp_err_ev_t err_o,
    input logic err_valid_i,
    input slp_err_e err_code_i,
    input logic [31:0] err_pos_i,
    input slp_job_stats_t stats_i,
    input logic overflow_i,
    input slp_bus_errs_t bus_err_i,
    input logic timeout_i,
    input logic [SlotW-1:0] timeout_slot_i,
    input logic bus_hang_i,
    input logic rec_overflow_i,
    input logic rec_hdr_done_i,
    input logic rec_hdr_fits_i,
    output logic in_cancel_o,
    output logic [SlotW-1:0] cancel_slot_o,
    output logic in_drop_o,
    output logic out_cmd_valid_o,
    input logic out_cmd_ready_i,
    output slp_stream_cmd_t out_cmd_o,
    input logic out_last_i,
    output logic close_valid_o,
    input logic close_ready_i,
    input logic [31:0] rec_bytes_i,
    input logic [JobRing-1:0] wr_pending_i,
    output logic cmpl_cmd_valid_o,
    input logic cmpl_cmd_ready_i,
    output slp_stream_cmd_t cmpl_cmd_o,
    output slp_cmpl_t cmpl_o,
    output logic cmpl_valid_o,
    input logic cmpl_ready_i,
    input logic cmpl_done_i,
    input logic cmpl_err_i,
    output logic busy_o,
    output logic cmpl_err_o,
    output logic [3:0] cmpl_err_slot_o,
    output logic irq_job_done_o,
    output logic irq_job_error_o,
    output logic irq_cmpl_err_o
);

  `include "slp_assert.svh"

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [JobTagW-1:0] tag;
    slp_err_e code;
    logic [31:0] err_pos;
    logic not_run;
    logic overflow;
    logic [SnapKinds-1:0] saved;
    logic [SnapKinds-1:0] save_bad;
    slp_job_stats_t stats;
    logic [31:0] cycles;
  } entry_t;

  typedef enum logic [1:0] {
    CwIdle,
    CwIssue,
    CwWait
  } cw_state_e;

  localparam int unsigned QueueDepth = 2;

  // running job
  logic run_valid_q;
  logic start_q;
  logic [SlotW-1:0] run_slot_q;
  slp_job_cfg_t run_cfg_q;
  logic [31:0] run_cycles_q;
  logic overflow_seen_q;
  logic out_last_seen_q;
  logic cancel_done_q;
  logic out_cmd_pend_q;
  logic [SnapKinds-1:0] run_saved_q;
  logic [SnapKinds-1:0] run_save_bad_q;
  slp_err_e start_err_q;
  logic offer_q;
  logic kill_q;
  logic head_ready;
  logic offer_failed;
  logic kill;
  slp_err_e retire_code;
  slp_err_e start_event;

  // closing job and completion queue
  logic cls_valid_q;
  logic cls_closed_q;
  entry_t cls_q;
  entry_t [QueueDepth-1:0] cq_q;
  logic [1:0] cq_count_q;
  cw_state_e cw_state_q;
  logic cw_cmd_pend_q;
  logic cw_data_pend_q;
  slp_cmpl_t cmpl_q;
  logic [AddrW-1:0] cmpl_addr_q;
  logic [RingPtrW-1:0] cmpl_head_q;
  logic [31:0] job_count_q;
  logic hold_q;
  logic [3:0] hold_slot_q;
  logic cancel_q;
  logic [SlotW-1:0] cancel_slot_q;
  logic drop_q;

  logic ring_full;
  logic gate;
  logic bank_ok;
  slp_err_e fail_code;
  logic retire;
  logic start;
  logic run_end;
  logic close_take;
  logic push;
  logic pop;
  logic push_slot;
  logic cw_go;
  logic cw_result;
  entry_t cls_merged;
  entry_t push_entry;
  entry_t [QueueDepth-1:0] cq_merged;

  // bus events by slot
  logic unused_stream;

  assign unused_stream = ^{bus_err_i.rd.stream, bus_err_i.wr.stream};

  // a read error ahead of a write error of the same cycle
  function automatic slp_err_e slot_event(input logic [SlotW-1:0] slot,
                                          input slp_bus_errs_t bus_err, input logic timeout,
                                          input logic [SlotW-1:0] timeout_slot);
    if (bus_err.rd.valid && (bus_err.rd.slot == slot)) begin
      return ErrAxiRead;
    end
    if (bus_err.wr.valid && (bus_err.wr.slot == slot)) begin
      return ErrAxiWrite;
    end
    if (timeout && (timeout_slot == slot)) begin
      return ErrBusTimeout;
    end
    return ErrNone;
  endfunction

  function automatic entry_t charge(input entry_t entry, input slp_err_e code);
    entry_t result;
    result = entry;
    if ((entry.code == ErrNone) && (code != ErrNone)) begin
      result.code = code;
    end
    return result;
  endfunction

  // A failed set clears the written flag of its kind. A timeout names no stream, so it clears
  // both flags of its slot.
  function automatic logic [SnapKinds-1:0] save_event(
      input logic [SlotW-1:0] slot, input logic err_valid, input slp_snap_e err_kind,
      input logic [SlotW-1:0] err_slot, input logic timeout, input logic [SlotW-1:0] timeout_slot);
    logic [SnapKinds-1:0] bad;
    bad = '0;
    if (err_valid && (err_slot == slot)) begin
      bad[err_kind] = 1'b1;
    end
    if (timeout && (timeout_slot == slot)) begin
      bad = '1;
    end
    return bad;
  endfunction

  logic [SnapKinds-1:0] run_save_event;
  logic [SnapKinds-1:0] run_saved_d;

  assign run_save_event = save_event(
      run_slot_q, save_err_valid_i, save_err_kind_i, save_err_slot_i, timeout_i, timeout_slot_i
  );

  always_comb begin
    run_saved_d = run_saved_q;
    if (snap_take_i) begin
      run_saved_d[snap_kind_i] = 1'b1;
    end
  end

  logic hang_end_q;

  // head of the ring
  assign ring_full = ((cmpl_head_q - cmpl_tail_i) == RingPtrW'(JobRing));
  assign gate = !drain_i && !hold_q && !run_valid_q && !cls_valid_q &&
      (cq_count_q < 2'(QueueDepth)) && !ring_full && !out_cmd_pend_q && nx_valid_i && eng_idle_i;
  assign bank_ok = (idle_state_i == IdleTable);

  always_comb begin
    if (nx_err_i != ErrNone) begin
      fail_code = nx_err_i;
    end else if (!tables_valid_i) begin
      fail_code = ErrTablesInvalid;
    end else begin
      fail_code = ErrNone;
    end
  end

  // Once offered, the head stays offered until its begin arrives, because the port answers a
  // begin one cycle after it sees head_valid_o. A host abort with no job running withdraws the
  // offer for a cycle and retires the head then, unless the begin that the port had already
  // decided on arrives in that cycle, which starts the job with the abort as its first error.
  // An error charged to an offered head withdraws the offer at once and retires the head in the
  // same cycle, again unless the begin decided on a cycle earlier arrives.
  assign head_ready = gate && (fail_code == ErrNone) && bank_ok;
  assign offer_failed = offer_q && (fail_code != ErrNone);
  assign kill = abort_req_i && !run_valid_q && head_valid_o && !begin_i;
  assign retire = (gate && (fail_code != ErrNone) && !offer_q && !kill_q) ||
      ((kill_q || offer_failed) && !begin_i && !drain_i);
  assign retire_code = kill_q ? ErrHostAbort : fail_code;
  assign start_event = slot_event(nx_slot_i, bus_err_i, timeout_i, timeout_slot_i);
  assign head_valid_o = (offer_q || head_ready) && !offer_failed && !drain_i && !kill_q;
  assign head_tag_o = nx_cfg_i.tag;
  assign start = begin_i && (head_valid_o || kill_q || offer_failed);
  assign nx_take_o = start || retire;
  // A bus time-out of the running job ends it without the engine, whose lost data never
  // arrives; the port's own end, if it ever comes, is then ignored.
  assign run_end = run_valid_q && (job_end_i || hang_end_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hang_end_q <= 1'b0;
    end else begin
      hang_end_q <= run_valid_q && !run_end && err_o.valid && (err_o.code == ErrBusTimeout);
    end
  end

  // running job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      start_q <= 1'b0;
      run_slot_q <= SlotNone;
      run_cfg_q <= '0;
      run_cycles_q <= '0;
      overflow_seen_q <= 1'b0;
      out_last_seen_q <= 1'b0;
      cancel_done_q <= 1'b0;
      out_cmd_pend_q <= 1'b0;
      run_saved_q <= '0;
      run_save_bad_q <= '0;
      start_err_q <= ErrNone;
      offer_q <= 1'b0;
      kill_q <= 1'b0;
      cancel_q <= 1'b0;
      cancel_slot_q <= SlotNone;
      drop_q <= 1'b0;
    end else begin
      start_q  <= start;
      offer_q  <= head_valid_o && !start;
      kill_q   <= kill && !drain_i;
      cancel_q <= 1'b0;
      drop_q   <= 1'b0;
      if (out_cmd_valid_o && out_cmd_ready_i) begin
        out_cmd_pend_q <= 1'b0;
      end
      if (start) begin
        run_valid_q <= 1'b1;
        run_slot_q <= nx_slot_i;
        run_cfg_q <= nx_cfg_i;
        run_cycles_q <= '0;
        overflow_seen_q <= 1'b0;
        out_last_seen_q <= 1'b0;
        cancel_done_q <= 1'b0;
        out_cmd_pend_q <= 1'b1;
        run_saved_q <= '0;
        run_save_bad_q <= '0;
        if (nx_err_i != ErrNone) begin
          start_err_q <= nx_err_i;
        end else if (start_event != ErrNone) begin
          start_err_q <= start_event;
        end else begin
          start_err_q <= (kill_q || abort_req_i) ? ErrHostAbort : ErrNone;
        end
      end else if (run_valid_q) begin
        start_err_q <= ErrNone;
        if (run_cycles_q != '1) begin
          run_cycles_q <= run_cycles_q + 1'b1;
        end
        overflow_seen_q <= overflow_seen_q || (overflow_i && !start_q);
        out_last_seen_q <= out_last_seen_q || out_last_i;
        run_saved_q <= run_saved_d;
        run_save_bad_q <= run_save_bad_q | run_save_event;
        // slp_err still shows the previous job's error in the start cycle
        if (err_valid_i && !start_q && !cancel_done_q) begin
          cancel_done_q <= 1'b1;
          cancel_q <= 1'b1;
          cancel_slot_q <= run_slot_q;
        end
        if (run_end) begin
          run_valid_q <= 1'b0;
        end
      end
      if (retire) begin
        if (nx_input_i) begin
          cancel_q <= 1'b1;
          cancel_slot_q <= nx_slot_i;
          drop_q <= 1'b1;
        end
      end
    end
  end

  assign job_start_o = start_q;
  assign job_active_o = run_valid_q;
  assign run_end_o = run_end;
  assign run_slot_o = run_slot_q;
  assign job_cfg_o = run_cfg_q;
  assign in_cancel_o = cancel_q;
  assign cancel_slot_o = cancel_slot_q;
  assign in_drop_o = drop_q;

  assign out_cmd_valid_o = out_cmd_pend_q && !drain_i;
  assign out_cmd_o = Encoder ?
      '{addr: run_cfg_q.slice_addr, len: run_cfg_q.slice_len, slot: run_slot_q} :
      '{addr: run_cfg_q.record_addr, len: run_cfg_q.record_len, slot: run_slot_q};

  // errors charged to the running job
  always_comb begin
    err_o = '0;
    if (start_q && (start_err_q != ErrNone)) begin
      err_o = '{valid: 1'b1, code: start_err_q};
    end else if (run_valid_q) begin
      err_o.code = slot_event(run_slot_q, bus_err_i, timeout_i, timeout_slot_i);
      // the overflow flag of the record stream belongs to this job once its command is taken
      if ((err_o.code == ErrNone) && rec_overflow_i && !Encoder && !out_cmd_pend_q) begin
        err_o.code = ErrRecordOverflow;
      end
      if ((err_o.code == ErrNone) && abort_req_i) begin
        err_o.code = ErrHostAbort;
      end
      err_o.valid = (err_o.code != ErrNone);
    end
  end

  // Headers placed by the running decoder job. Blocks are written in order, so an overflow
  // fails the block after the last header placed, while the walk may have taken later blocks.
  logic [15:0] rec_blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_blocks_q <= '0;
    end else if (start) begin
      rec_blocks_q <= '0;
    end else if (rec_hdr_done_i && rec_hdr_fits_i && (rec_blocks_q != '1)) begin
      rec_blocks_q <= rec_blocks_q + 16'd1;
    end
  end

  // closing job
  always_comb begin
    cls_merged = cls_q;
    if (!cls_q.not_run && err_valid_i) begin
      if (cls_q.code == ErrNone) begin
        cls_merged.code = err_code_i;
        cls_merged.err_pos = err_pos_i;
      end
    end
    cls_merged = charge(cls_merged, slot_event(cls_q.slot, bus_err_i, timeout_i, timeout_slot_i));
    cls_merged.save_bad = cls_q.save_bad | save_event(cls_q.slot, save_err_valid_i, save_err_kind_i,
                                                      save_err_slot_i, timeout_i, timeout_slot_i);
    push_entry = cls_merged;
    if ((push_entry.code == ErrNone) && push_entry.overflow) begin
      push_entry.code = ErrStreamOverflow;
    end
    push_entry.stats.record_bytes = cls_q.not_run ? '0 : rec_bytes_i;
    if (!Encoder && (push_entry.code == ErrRecordOverflow)) begin
      push_entry.stats.blocks = (rec_blocks_q == '1) ? rec_blocks_q : rec_blocks_q + 16'd1;
    end
  end

  assign close_valid_o = cls_valid_q && !cls_closed_q && !out_cmd_pend_q && !drain_i;
  assign close_take = close_valid_o && close_ready_i;
  assign pop = (cw_state_q == CwWait) && cmpl_done_i && !cmpl_err_i;
  assign push = cls_valid_q && cls_closed_q && ((cq_count_q < 2'(QueueDepth)) || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_valid_q <= 1'b0;
      cls_closed_q <= 1'b0;
      cls_q <= '0;
    end else begin
      if (run_end) begin
        cls_valid_q <= 1'b1;
        cls_closed_q <= Encoder && (out_last_seen_q || out_last_i);
        cls_q <= '{
            slot: run_slot_q,
            tag: run_cfg_q.tag,
            code: ErrNone,
            err_pos: '0,
            not_run: 1'b0,
            overflow: overflow_seen_q || overflow_i,
            saved: run_saved_d,
            save_bad: run_save_bad_q | run_save_event,
            stats: stats_i,
            cycles: (run_cycles_q == '1) ? run_cycles_q : run_cycles_q + 1'b1
        };
      end else if (retire) begin
        cls_valid_q <= 1'b1;
        cls_closed_q <= 1'b1;
        cls_q <= '{
            slot: nx_slot_i,
            tag: nx_cfg_i.tag,
            code: retire_code,
            err_pos: '0,
            not_run: 1'b1,
            overflow: 1'b0,
            saved: '0,
            save_bad: '0,
            stats: '0,
            cycles: '0
        };
      end else if (cls_valid_q) begin
        cls_q <= cls_merged;
        if (close_take) begin
          cls_closed_q <= 1'b1;
        end
        if (push) begin
          cls_valid_q <= 1'b0;
        end
      end
    end
  end

  // completion queue
  assign push_slot = (cq_count_q == 2'd2) || ((cq_count_q == 2'd1) && !pop);

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      cq_merged[i] =
          charge(cq_q[i], slot_event(cq_q[i].slot, bus_err_i, timeout_i, timeout_slot_i));
      cq_merged[i].save_bad = cq_q[i].save_bad |
          save_event(cq_q[i].slot, save_err_valid_i, save_err_kind_i, save_err_slot_i, timeout_i,
                     timeout_slot_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_q <= '0;
      cq_count_q <= '0;
    end else begin
      // the head entry is frozen once its record is out
      if (cw_state_q == CwIdle) begin
        cq_q[0] <= cq_merged[0];
      end
      cq_q[1] <= cq_merged[1];
      if (pop) begin
        cq_q[0] <= cq_merged[1];
      end
      if (push) begin
        cq_q[push_slot] <= push_entry;
      end
      cq_count_q <= cq_count_q + 2'(push) - 2'(pop);
    end
  end

  // completion record write
  assign cw_go = (cw_state_q == CwIdle) && (cq_count_q != '0) &&
      !wr_pending_i[cq_q[0].slot[RingPtrW-2:0]] && !ring_full && !hold_q && !drain_i;
  assign cw_result = cmpl_done_i || cmpl_err_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_state_q <= CwIdle;
      cw_cmd_pend_q <= 1'b0;
      cw_data_pend_q <= 1'b0;
      cmpl_q <= '0;
      cmpl_addr_q <= '0;
      cmpl_head_q <= '0;
      job_count_q <= '0;
      hold_q <= 1'b0;
      hold_slot_q <= '0;
    end else begin
      if (cmpl_err_clear_i) begin
        hold_q <= 1'b0;
        hold_slot_q <= '0;
      end
      case (cw_state_q)
        CwIdle: begin
          if (cw_go) begin
            cw_state_q <= CwIssue;
            cw_cmd_pend_q <= 1'b1;
            cw_data_pend_q <= 1'b1;
            cmpl_addr_q <= cmpl_base_i + AddrW'({cmpl_head_q[RingPtrW-2:0], 5'b0});
            cmpl_q <= '{
                cycles: cq_merged[0].cycles,
                blocks: cq_merged[0].stats.blocks,
                term_bins: cq_merged[0].stats.term_bins,
                bypass_bins: cq_merged[0].stats.bypass_bins,
                regular_bins: cq_merged[0].stats.regular_bins,
                record_bytes: cq_merged[0].stats.record_bytes,
                stream_bytes: cq_merged[0].stats.stream_bytes,
                err_pos: cq_merged[0].err_pos,
                flags:
                8'(
                {
                  cq_merged[0].saved & ~cq_merged[0].save_bad,
                  cq_merged[0].not_run,
                  cq_merged[0].overflow,
                  cq_merged[0].code != ErrNone
                }
                ),
                code: cq_merged[0].code,
                tag: cq_merged[0].tag
            };
          end
        end
        CwIssue: begin
          if (cmpl_cmd_valid_o && cmpl_cmd_ready_i) begin
            cw_cmd_pend_q <= 1'b0;
          end
          if (cmpl_valid_o && cmpl_ready_i) begin
            cw_data_pend_q <= 1'b0;
          end
          if (!(cw_cmd_pend_q && !(cmpl_cmd_valid_o && cmpl_cmd_ready_i)) &&
              !(cw_data_pend_q && !(cmpl_valid_o && cmpl_ready_i))) begin
            cw_state_q <= CwWait;
          end
        end
        // a failed record stays at the head and is written again after the clear
        CwWait: begin
          if (cw_result) begin
            cw_state_q <= CwIdle;
            if (cmpl_err_i) begin
              hold_q <= 1'b1;
              hold_slot_q <= cq_q[0].slot[RingPtrW-2:0];
            end else begin
              cmpl_head_q <= cmpl_head_q + 1'b1;
              job_count_q <= job_count_q + 1'b1;
            end
          end
        end
        default: cw_state_q <= CwIdle;
      endcase
    end
  end

  assign cmpl_cmd_valid_o = cw_cmd_pend_q && !drain_i;
  assign cmpl_cmd_o = '{addr: cmpl_addr_q, len: LenW'(CmplBytes), slot: cq_q[0].slot};
  assign cmpl_valid_o = cw_data_pend_q && !drain_i;
  assign cmpl_o = cmpl_q;
  assign cmpl_head_o = cmpl_head_q;
  assign job_count_o = job_count_q;

  assign irq_job_done_o = pop;
  assign irq_job_error_o = pop && (cmpl_q.code != ErrNone);
  assign irq_cmpl_err_o = (cw_state_q == CwWait) && cmpl_err_i;

  assign busy_o = run_valid_q || cls_valid_q || (cq_count_q != '0) || out_cmd_pend_q;
  assign cmpl_err_o = hold_q;
  assign cmpl_err_slot_o = hold_slot_q;

  `SLP_COVER(cmpl_ring_full_waiting, ring_full && cls_valid_q)
  `SLP_ASSERT(begin_on_head, begin_i |-> head_valid_o || kill_q || offer_failed)
  `SLP_ASSERT(offer_holds_job, offer_q |-> nx_valid_i && !run_valid_q)
  `SLP_ASSERT(end_while_running, job_end_i && !bus_hang_i |-> run_valid_q)
  `SLP_ASSERT(one_entry_source, !(run_end && retire))
  `SLP_ASSERT(closing_fits, cls_valid_q |-> !run_end && !retire)
  `SLP_ASSERT(queue_bound, cq_count_q <= 2'(QueueDepth))
  `SLP_ASSERT(result_expected, cw_result |-> (cw_state_q == CwWait))
  `SLP_ASSERT(ring_not_overrun, (cmpl_head_q - cmpl_tail_i) <= RingPtrW'(JobRing))
  `SLP_ASSERT(out_cmd_hold,
              out_cmd_valid_o && !out_cmd_ready_i && !drain_i |=> out_cmd_valid_o || drain_i)
  `SLP_ASSERT(cmpl_cmd_hold,
              cmpl_cmd_valid_o && !cmpl_cmd_ready_i && !drain_i |=> cmpl_cmd_valid_o || drain_i)
  `SLP_ASSERT_HANDSHAKE(cmpl_data, cmpl_valid_o && !drain_i, cmpl_ready_i || drain_i, cmpl_o)
  `SLP_ASSERT(close_hold, close_valid_o && !close_ready_i && !drain_i |=> close_valid_o || drain_i)

endmodule
