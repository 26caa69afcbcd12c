module slp_rdo_port
  import slp_pkg::*;
  import slp_avc_pkg::*;
  import slp_rdo_pkg::*;
#(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned WalkBlocks = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    output logic req_ready_o,
    input slp_rdo_req_t req_i,
    input logic tables_valid_i,
    input logic base_valid_i,
    output slp_rdo_cmd_t cmd_o,
    output logic cmd_valid_o,
    input logic cmd_ready_i,
    input logic mem_hold_i,
    input logic rsp_taken_i,
    input logic claim_ready_i,
    input logic [OverlayW-1:0] claim_overlay_i,
    output logic claim_o,
    output slp_rdo_group_t group_o,
    output logic group_valid_o,
    input logic group_ready_i,
    output slp_rdo_mark_t mark_o,
    output logic mark_valid_o,
    input logic mark_ready_i,
    input logic dec_done_i,
    output logic walk_start_o,
    output logic walk_abort_o,
    output slp_job_cfg_t walk_cfg_o,
    output slp_resid_t resid_o,
    output slp_rd_beat_t rec_o,
    output logic hevc_resid_valid_o,
    input logic hevc_resid_ready_i,
    output logic hevc_rec_valid_o,
    input logic hevc_rec_ready_i,
    input slp_enc_bin_t hevc_group_i,
    input logic hevc_group_valid_i,
    output logic hevc_group_ready_o,
    input logic hevc_done_i,
    input logic hevc_checked_i,
    input slp_err_ev_t hevc_err_i,
    output logic avc_resid_valid_o,
    input logic avc_resid_ready_i,
    output logic avc_rec_valid_o,
    input logic avc_rec_ready_i,
    output slp_unit_t unit_o,
    output slp_avc_nbr_t nbr_o,
    output logic avc_unit_valid_o,
    input logic avc_unit_ready_i,
    input slp_enc_bin_t avc_group_i,
    input logic avc_group_valid_i,
    output logic avc_group_ready_o,
    input logic avc_done_i,
    input slp_err_ev_t avc_err_i,
    output slp_rdo_err_ev_t err_o,
    output slp_rdo_stall_t stall_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned OwedW = 16;
  localparam int unsigned CandCountW = CandIdxW + 1;
  localparam int unsigned RecordsW = SbCountW + 1;
  localparam int unsigned WalkCountW = $clog2(WalkBlocks + 1);

  slp_rdo_op_e op;

  // each payload names only its own bits of the item
  /* verilator lint_off UNUSEDSIGNAL */
  slp_rdo_setup_t setup;
  slp_rdo_save_t save;
  slp_rdo_dec_t dec;
  slp_rdo_cand_t cand;
  slp_rdo_regular_t regular;
  slp_rdo_bypass_t bypass;
  slp_rdo_term_t term;
  slp_rdo_unit_t unit;
  slp_rdo_resid_t resid;
  slp_rec_hdr_t header;
  /* verilator lint_on UNUSEDSIGNAL */

  // setup
  slp_std_e standard_q;
  logic field_pic_q;
  logic sign_hiding_q;
  logic start_q;

  // framing
  logic dec_open_q;
  logic [DecTagW-1:0] dec_tag_q;
  logic [LambdaW-1:0] dec_lambda_q;
  logic dec_commit_q;
  slp_rdo_err_e dec_status_q;
  slp_rdo_err_e dec_entry_q;
  logic [CandCountW-1:0] cand_count_q;
  logic cand_open_q;
  logic [OverlayW-1:0] cand_overlay_q;
  logic unit_seen_q;
  logic header_due_q;
  logic [RecordsW-1:0] records_left_q;

  // candidates by overlay
  slp_rdo_err_e [OverlaySlots-1:0] cand_status_q;
  logic [OverlaySlots-1:0][DistW-1:0] cand_distortion_q;
  logic [OverlaySlots-1:0][CandIdxW-1:0] cand_index_q;

  // walk
  logic [WalkCountW-1:0] walk_blocks_q;
  logic [WalkCountW-1:0] walk_unchecked_q;
  logic [WalkCountW-1:0] walk_older_q;
  logic [OverlayW-1:0] walk_overlay_q;
  logic abort_due_q;
  logic [WalkCountW-1:0] pending_blocks_q;
  logic replace_q;
  logic flush_q;
  slp_rdo_err_e flush_code_q;
  logic [OwedW-1:0] owed_q;

  logic hevc;
  logic dropping;
  logic records_due;
  logic rearm;
  logic awake_q;
  logic take;
  logic stray;
  logic push;
  slp_rdo_entry_t push_entry;
  logic end_cand;
  slp_rdo_err_e end_status;
  logic close_dec;
  logic open_dec;
  logic open_cand;
  logic cand_err;
  slp_rdo_err_e cand_code;
  logic flush_now;
  logic issue;
  logic resid_valid;
  logic resid_ready;
  logic rec_valid;
  logic rec_ready;
  logic take_record;
  logic take_block;
  logic wait_command;
  logic wait_overlay;
  logic room;
  logic walk_err;
  slp_err_e walk_code;
  logic block_done;
  logic walk_settled;
  logic walk_free;
  logic walk_newer;
  logic abort_request;
  logic older_clear;
  logic port_fail;
  logic own_blocks;
  logic walk_checked;
  logic walk_header;
  logic walk_wins;
  logic [WalkCountW-1:0] open_blocks;
  logic [WalkCountW-1:0] pending_blocks;
  logic [WalkCountW-1:0] pending_d;
  logic pending_clear;
  logic queue_empty;
  logic wait_walk;
  logic wait_merge;
  logic wait_out;
  slp_rdo_err_e setup_err;
  logic setup_field_bad;
  logic resid_bad;
  logic walk_group_ready;
  slp_rdo_dec_info_t dec_info;
  slp_rdo_err_e dec_begin_status;

  assign op = req_i.op;
  assign setup = slp_rdo_setup_t'(req_i.data);
  assign save = slp_rdo_save_t'(req_i.data);
  assign dec = slp_rdo_dec_t'(req_i.data);
  assign cand = slp_rdo_cand_t'(req_i.data);
  assign regular = slp_rdo_regular_t'(req_i.data);
  assign bypass = slp_rdo_bypass_t'(req_i.data);
  assign term = slp_rdo_term_t'(req_i.data);
  assign unit = slp_rdo_unit_t'(req_i.data);
  assign resid = slp_rdo_resid_t'(req_i.data);
  assign header = slp_rec_hdr_t'(req_i.data);

  assign hevc = (standard_q == StdHevc);
  assign dropping = (cand_status_q[cand_overlay_q] != RdoOk);
  assign records_due = header_due_q || (records_left_q != '0);
  assign rearm = flush_q || start_q;
  assign dec_begin_status = !tables_valid_i ? RdoErrTables : !base_valid_i ? RdoErrBase : RdoOk;

  // A block of the next candidate waits until every block in the H.265 walk has passed its
  // record checks, or until the H.264 walk has ended them, so a walk error is always the newest
  // candidate's.
  assign walk_settled = hevc ? (walk_unchecked_q == '0) : (walk_blocks_q == '0);
  assign walk_free = (walk_blocks_q != WalkCountW'(WalkBlocks)) &&
      (walk_settled || (walk_overlay_q == cand_overlay_q));
  assign walk_newer = (walk_blocks_q != '0) && (walk_overlay_q != cand_overlay_q);

  // setup checks: field ranges, then alignment, then tables
  always_comb begin
    logic [1:0] init_max;
    init_max = (setup.standard == StdHevc) ? 2'd2 : 2'd3;
    setup_field_bad = (setup.standard > StdHevc) || (setup.slice_qp > QpW'(QpMax)) ||
        (setup.init_type > init_max) || (setup.source > SrcKeep) ||
        ((setup.standard == StdHevc) && setup.field_pic) ||
        ((setup.standard == StdAvc) && setup.sign_hiding);
    if (setup_field_bad) begin
      setup_err = RdoErrField;
    end else if (setup.source == SrcSaved && setup.addr[SavedAlignBits-1:0] != '0) begin
      setup_err = RdoErrAddress;
    end else if (!tables_valid_i) begin
      setup_err = RdoErrTables;
    end else begin
      setup_err = RdoOk;
    end
  end

  // residual fields as the syntax port checks them
  assign resid_bad = resid_out_of_range(resid.resid, hevc, unit_seen_q);

  // decision fields of the begin and end marks
  always_comb begin
    dec_info = '{
        tag: dec_tag_q,
        lambda: dec_lambda_q,
        commit: dec_commit_q,
        status: dec_status_q
    };
    if (!dec_open_q) begin
      dec_info = '{
          tag: dec.tag,
          lambda: dec.lambda,
          commit: dec.commit,
          status: dec_begin_status
      };
    end else if (op != ItemDecEnd && dec_status_q == RdoOk) begin
      dec_info.status = RdoErrClosed;
    end
  end

  // The decode is combinational and sees an empty queue in reset, so taking items waits for
  // the first cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // item decode
  always_comb begin
    take = 1'b0;
    stray = 1'b0;
    push = 1'b0;
    push_entry = '0;
    push_entry.overlay = cand_overlay_q;
    end_cand = 1'b0;
    end_status = RdoErrClosed;
    close_dec = 1'b0;
    open_dec = 1'b0;
    open_cand = 1'b0;
    cand_err = 1'b0;
    cand_code = RdoOk;
    flush_now = 1'b0;
    issue = 1'b0;
    resid_valid = 1'b0;
    rec_valid = 1'b0;
    avc_unit_valid_o = 1'b0;
    claim_o = 1'b0;
    take_block = 1'b0;
    wait_command = 1'b0;
    wait_overlay = 1'b0;
    if (req_valid_i && awake_q && !rearm && !abort_due_q && !mem_hold_i) begin
      unique case (op)
        ItemSetup, ItemSave, ItemDecBegin: begin
          if (cand_open_q) begin
            end_cand  = room;
            flush_now = room && records_due && !dropping;
          end else if (dec_open_q) begin
            close_dec = room;
            push = room;
            push_entry.kind = EntryDecEnd;
            push_entry.data = EntryDataW'(dec_info);
          end else if (op == ItemDecBegin) begin
            open_dec = room;
            take = room;
            push = room;
            push_entry.kind = EntryDecBegin;
            push_entry.data = EntryDataW'(dec_info);
          end else begin
            wait_command = 1'b1;
            issue = (owed_q == '0);
            take = issue && cmd_ready_i;
          end
        end
        ItemCandBegin: begin
          if (cand_open_q) begin
            end_cand  = room;
            flush_now = room && records_due && !dropping;
          end else if (!dec_open_q || cand_count_q == CandCountW'(MaxCandidates)) begin
            stray = 1'b1;
            take  = 1'b1;
          end else begin
            wait_overlay = !claim_ready_i;
            open_cand = claim_ready_i;
            claim_o = claim_ready_i;
            take = claim_ready_i;
          end
        end
        ItemDecEnd: begin
          if (cand_open_q) begin
            end_cand  = room;
            flush_now = room && records_due && !dropping;
          end else if (dec_open_q) begin
            close_dec = room;
            take = room;
            push = room;
            push_entry.kind = EntryDecEnd;
            push_entry.data = EntryDataW'(dec_info);
          end else begin
            stray = 1'b1;
            take  = 1'b1;
          end
        end
        ItemCandEnd: begin
          if (!cand_open_q) begin
            stray = 1'b1;
            take  = 1'b1;
          end else begin
            end_cand = room;
            take = room;
            end_status = RdoOk;
            if (records_due && !dropping) begin
              end_status = RdoErrRecordOrder;
              flush_now  = room;
            end
          end
        end
        ItemRegular, ItemBypass, ItemTerminate, ItemUnit, ItemResidual, ItemRecord: begin
          if (!cand_open_q) begin
            stray = 1'b1;
            take  = 1'b1;
          end else if (dropping) begin
            take = 1'b1;
          end else if (records_due) begin
            if (op == ItemRecord) begin
              rec_valid = 1'b1;
              take = rec_ready;
            end else begin
              // the block in the walk will never get its records
              cand_err = 1'b1;
              cand_code = RdoErrRecordOrder;
              flush_now = 1'b1;
              take = 1'b1;
            end
          end else begin
            unique case (op)
              ItemRegular: begin
                if (regular.ctx >= (hevc ? CtxW'(HevcNumCtx) : CtxW'(AvcNumCtx))) begin
                  cand_err = 1'b1;
                  cand_code = RdoErrCtxRange;
                  take = 1'b1;
                end else begin
                  push = room;
                  take = room;
                  push_entry.kind = EntrySyntax;
                  push_entry.data = EntryDataW'(regular_group(regular.ctx, regular.value));
                end
              end
              ItemBypass: begin
                if (bypass.count == '0 || bypass.count > 5'(MaxBypassItem)) begin
                  cand_err = 1'b1;
                  cand_code = RdoErrField;
                  take = 1'b1;
                end else begin
                  push = room;
                  take = room;
                  push_entry.kind = EntrySyntax;
                  push_entry.data = EntryDataW'(bypass_group(bypass.count, bypass.value));
                end
              end
              ItemTerminate: begin
                push = room;
                take = room;
                push_entry.kind = EntrySyntax;
                push_entry.data = EntryDataW'(term_group(term.value));
              end
              ItemUnit: begin
                avc_unit_valid_o = !hevc;
                take = hevc || avc_unit_ready_i;
              end
              ItemResidual: begin
                if (resid_bad) begin
                  cand_err = 1'b1;
                  cand_code = RdoErrField;
                  take = 1'b1;
                end else begin
                  resid_valid = room && walk_free;
                  take_block = resid_valid && resid_ready;
                  take = take_block;
                  push = take_block;
                  push_entry.kind = EntryBlock;
                end
              end
              default: begin
                cand_err = 1'b1;
                cand_code = RdoErrRecordOrder;
                take = 1'b1;
              end
            endcase
          end
        end
        default: begin
          stray = 1'b1;
          take  = 1'b1;
        end
      endcase
    end
  end

  assign take_record = rec_valid && rec_ready;

  // candidate groups of the syntax items
  function automatic slp_enc_bin_t regular_group(input logic [CtxW-1:0] ctx, input logic value);
    slp_enc_bin_t group;
    group = '0;
    group.kind = BinRegular;
    group.count = 5'd1;
    group.ctx[0] = ctx;
    group.ctx[1] = ctx;
    group.value[0] = value;
    return group;
  endfunction

  function automatic slp_enc_bin_t bypass_group(input logic [4:0] count, input logic [15:0] value);
    slp_enc_bin_t group;
    group = '0;
    group.kind = BinBypass;
    group.count = count;
    group.value = value;
    return group;
  endfunction

  function automatic slp_enc_bin_t term_group(input logic value);
    slp_enc_bin_t group;
    group = '0;
    group.kind = BinTerminate;
    group.count = 5'd1;
    group.value[0] = value;
    group.term = TermEndOfSlice;
    return group;
  endfunction

  // walk hand-off
  assign resid_o = resid.resid;
  assign rec_o = '{data: req_i.data, lo: '0, count: 5'd16, last: 1'b0, err: 1'b0};
  assign unit_o = unit.unit;
  assign nbr_o = '{own: slp_avc_own_t'(unit.own), left: unit.left, above: unit.above};
  assign hevc_resid_valid_o = resid_valid && hevc;
  assign avc_resid_valid_o = resid_valid && !hevc;
  assign resid_ready = hevc ? hevc_resid_ready_i : avc_resid_ready_i;
  assign hevc_rec_valid_o = rec_valid && hevc;
  assign avc_rec_valid_o = rec_valid && !hevc;
  assign rec_ready = hevc ? hevc_rec_ready_i : avc_rec_ready_i;

  always_comb begin
    walk_cfg_o = '0;
    walk_cfg_o.standard = standard_q;
    walk_cfg_o.field_pic = field_pic_q;
    walk_cfg_o.sign_hiding = sign_hiding_q;
  end

  // walk errors abort the walk and end the candidate that owns its blocks
  always_comb begin
    walk_err  = 1'b0;
    walk_code = ErrNone;
    if (hevc && hevc_err_i.valid) begin
      walk_err  = 1'b1;
      walk_code = hevc_err_i.code;
    end else if (!hevc && avc_err_i.valid) begin
      walk_err  = 1'b1;
      walk_code = avc_err_i.code;
    end
    if (flush_q || (abort_due_q && pending_blocks_q == '0)) begin
      walk_err = 1'b0;
    end
  end

  // A port error of a candidate waits for the checks of that candidate's blocks in the walk,
  // because their records came first. The block still waiting for records is left out, as it
  // never completes, and of its checks only the header's can precede the port's error.
  assign port_fail = (cand_err || (end_cand && end_status != RdoOk)) && !dropping;
  assign own_blocks = (walk_blocks_q != '0) && (walk_overlay_q == cand_overlay_q);
  assign walk_checked = hevc ? hevc_checked_i : block_done;
  assign walk_header = !hevc || (walk_code == ErrRecordField);
  assign open_blocks = hevc ? walk_unchecked_q : walk_blocks_q;
  assign pending_blocks = open_blocks - WalkCountW'(records_due) - WalkCountW'(walk_checked);

  assign walk_wins = walk_err && ((pending_blocks_q != '0) ||
      (port_fail && own_blocks && (pending_blocks != '0 || walk_header)));

  always_comb begin
    pending_d = pending_blocks_q;
    if (pending_blocks_q != '0 && walk_checked) begin
      pending_d = pending_blocks_q - 1'b1;
    end
    if (port_fail && own_blocks) begin
      pending_d = pending_blocks;
    end
    if (walk_err || flush_q) begin
      pending_d = '0;
    end
  end

  assign pending_clear = (pending_d == '0);

  // The abort flushes the whole walk, so it waits until the blocks of earlier candidates have
  // issued their last groups, and until the pending blocks of its own candidate have passed their
  // checks. No item is taken meanwhile.
  assign abort_request = walk_err || flush_now || abort_due_q;
  assign older_clear   = (walk_older_q == '0) || ((walk_older_q == WalkCountW'(1)) && block_done);

  function automatic slp_rdo_err_e walk_status(input slp_err_e code);
    unique case (code)
      ErrRecordEmpty: return RdoErrRecordEmpty;
      ErrSignParity: return RdoErrSignParity;
      ErrRecordUnderrun: return RdoErrRecordOrder;
      default: return RdoErrRecordField;
    endcase
  endfunction

  assign walk_start_o = rearm;
  assign walk_abort_o = flush_q;

  // setup and save commands
  always_comb begin
    cmd_o = '0;
    cmd_o.kind = (op == ItemSave) ? CmdSave : CmdSetup;
    if (op == ItemSave) begin
      cmd_o.addr = save.addr;
      cmd_o.err  = (save.addr[SavedAlignBits-1:0] != '0) ? RdoErrAddress : RdoOk;
    end else begin
      cmd_o.source = setup.source;
      cmd_o.standard = setup.standard;
      cmd_o.init_type = setup.init_type;
      cmd_o.slice_qp = setup.slice_qp;
      cmd_o.addr = setup.addr;
      cmd_o.err = setup_err;
    end
  end

  assign cmd_valid_o = issue;

  // framing state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      standard_q <= StdAvc;
      field_pic_q <= 1'b0;
      sign_hiding_q <= 1'b0;
      start_q <= 1'b0;
      dec_open_q <= 1'b0;
      dec_tag_q <= '0;
      dec_lambda_q <= '0;
      dec_commit_q <= 1'b0;
      dec_status_q <= RdoOk;
      dec_entry_q <= RdoOk;
      cand_count_q <= '0;
      cand_open_q <= 1'b0;
      cand_overlay_q <= '0;
      unit_seen_q <= 1'b0;
      header_due_q <= 1'b0;
      records_left_q <= '0;
      cand_status_q <= '{default: RdoOk};
      cand_distortion_q <= '0;
      cand_index_q <= '0;
      walk_blocks_q <= '0;
      walk_unchecked_q <= '0;
      walk_older_q <= '0;
      walk_overlay_q <= '0;
      abort_due_q <= 1'b0;
      pending_blocks_q <= '0;
      replace_q <= 1'b0;
      flush_q <= 1'b0;
      flush_code_q <= RdoOk;
      owed_q <= '0;
    end else begin
      start_q <= 1'b0;
      flush_q <= 1'b0;

      if (issue && cmd_ready_i && op == ItemSetup && setup_err == RdoOk) begin
        standard_q <= slp_std_e'(setup.standard);
        field_pic_q <= setup.field_pic;
        sign_hiding_q <= setup.sign_hiding;
        start_q <= 1'b1;
      end

      // decisions
      if (open_dec) begin
        dec_open_q <= 1'b1;
        dec_tag_q <= dec.tag;
        dec_lambda_q <= dec.lambda;
        dec_commit_q <= dec.commit;
        dec_status_q <= dec_begin_status;
        dec_entry_q <= dec_begin_status;
        cand_count_q <= '0;
      end
      if (close_dec) begin
        dec_open_q <= 1'b0;
      end
      if (stray && dec_open_q && dec_status_q == RdoOk) begin
        dec_status_q <= RdoErrStray;
      end
      if (end_cand && op == ItemDecEnd && dec_status_q == RdoOk) begin
        dec_status_q <= RdoErrClosed;
      end

      // candidates
      if (open_cand) begin
        cand_open_q <= 1'b1;
        cand_overlay_q <= claim_overlay_i;
        cand_status_q[claim_overlay_i] <= dec_entry_q;
        cand_distortion_q[claim_overlay_i] <= cand.distortion;
        cand_index_q[claim_overlay_i] <= cand_count_q[CandIdxW-1:0];
        cand_count_q <= cand_count_q + 1'b1;
        unit_seen_q <= 1'b0;
        header_due_q <= 1'b0;
        records_left_q <= '0;
      end
      if (end_cand) begin
        cand_open_q <= 1'b0;
        if (!dropping) begin
          cand_status_q[cand_overlay_q] <= end_status;
        end
      end
      if (cand_err && !dropping) begin
        cand_status_q[cand_overlay_q] <= cand_code;
      end
      if (take && op == ItemUnit) begin
        unit_seen_q <= 1'b1;
      end

      // records of the block in the walk
      if (take_block) begin
        header_due_q   <= 1'b1;
        records_left_q <= '0;
      end
      if (take_record) begin
        if (header_due_q) begin
          header_due_q   <= 1'b0;
          records_left_q <= {header.sb_count, 1'b0};
        end else begin
          records_left_q <= records_left_q - 1'b1;
        end
      end

      // blocks in the walk, and those of candidates before the newest one
      if (take_block) begin
        walk_overlay_q <= cand_overlay_q;
      end
      walk_blocks_q <= walk_blocks_q + WalkCountW'(take_block) - WalkCountW'(block_done);
      walk_unchecked_q <= walk_unchecked_q + WalkCountW'(take_block && hevc) -
          WalkCountW'(hevc_checked_i);
      if (take_block && walk_newer) begin
        walk_older_q <= walk_blocks_q - WalkCountW'(block_done);
      end else if (block_done && walk_older_q != '0) begin
        walk_older_q <= walk_older_q - 1'b1;
      end

      // abort and re-arm the walk once the earlier candidates' blocks have left it
      if (walk_err || flush_now) begin
        abort_due_q  <= 1'b1;
        flush_code_q <= walk_err ? walk_status(walk_code) : RdoErrRecordOrder;
      end
      if (abort_request && older_clear && pending_clear) begin
        abort_due_q <= 1'b0;
        flush_q <= 1'b1;
      end

      // a walk error on a pending block replaces the port's error at the abort
      pending_blocks_q <= pending_d;
      if (walk_wins) begin
        replace_q <= 1'b1;
      end

      if (flush_q) begin
        if (walk_blocks_q != '0 && (cand_status_q[walk_overlay_q] == RdoOk || replace_q)) begin
          cand_status_q[walk_overlay_q] <= flush_code_q;
        end
        replace_q <= 1'b0;
        walk_blocks_q <= '0;
        walk_unchecked_q <= '0;
        walk_older_q <= '0;
        header_due_q <= 1'b0;
        records_left_q <= '0;
      end

      // results owed downstream
      owed_q <= owed_q + OwedW'(end_cand || close_dec || (issue && cmd_ready_i)) -
          OwedW'(rsp_taken_i);
    end
  end

  slp_rdo_port_queue #(
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (push),
      .push_entry_i      (push_entry),
      .end_i             (end_cand),
      .end_overlay_i     (cand_overlay_q),
      .room_o            (room),
      .kill_i            (flush_q),
      .cand_status_i     (cand_status_q),
      .cand_distortion_i (cand_distortion_q),
      .cand_index_i      (cand_index_q),
      .walk_group_i      (hevc ? hevc_group_i : avc_group_i),
      .walk_group_valid_i(hevc ? hevc_group_valid_i : avc_group_valid_i),
      .walk_group_ready_o(walk_group_ready),
      .walk_done_i       (hevc ? hevc_done_i : avc_done_i),
      .block_done_o      (block_done),
      .group_o           (group_o),
      .group_valid_o     (group_valid_o),
      .group_ready_i     (group_ready_i),
      .mark_o            (mark_o),
      .mark_valid_o      (mark_valid_o),
      .mark_ready_i      (mark_ready_i),
      .dec_done_i        (dec_done_i),
      .wait_walk_o       (wait_walk),
      .wait_merge_o      (wait_merge),
      .wait_out_o        (wait_out),
      .empty_o           (queue_empty)
  );

  assign hevc_group_ready_o = walk_group_ready && hevc;
  assign avc_group_ready_o = walk_group_ready && !hevc;

  assign req_ready_o = take;

  // stray items
  always_comb begin
    err_o = '0;
    err_o.valid = stray;
    err_o.code = RdoErrStray;
    err_o.tag = dec_open_q ? dec_tag_q : '0;
  end

  // one stall cause in every cycle without a group, the pick side first
  always_comb begin
    stall_o = '0;
    if (!(group_valid_o && group_ready_i)) begin
      if (wait_out) begin
        stall_o.pick = 1'b1;
      end else if (wait_command || mem_hold_i || start_q) begin
        stall_o.command = 1'b1;
      end else if (wait_merge) begin
        stall_o.merge = 1'b1;
      end else if (wait_overlay) begin
        stall_o.overlay = 1'b1;
      end else if (wait_walk || flush_q || abort_due_q) begin
        stall_o.walk = 1'b1;
      end else begin
        stall_o.request = 1'b1;
      end
    end
  end

  assign idle_o = !dec_open_q && (owed_q == '0) && queue_empty && (walk_blocks_q == '0) &&
      !rearm && !(req_valid_i && req_ready_o);

  `SLP_ASSERT_HANDSHAKE(cmd_out, cmd_valid_o, cmd_ready_i, cmd_o)
  `SLP_ASSERT(owed_taken, rsp_taken_i |-> owed_q != '0 || end_cand || close_dec || issue)
  `SLP_ASSERT(command_when_settled, cmd_valid_o |-> owed_q == '0 && !dec_open_q)
  `SLP_ASSERT(claim_with_begin, claim_o |-> claim_ready_i && !cand_open_q && dec_open_q)
  `SLP_ASSERT(walk_next_checked, take_block && walk_newer |-> hevc && walk_unchecked_q == '0)
  `SLP_ASSERT(walk_err_unchecked, hevc && hevc_err_i.valid && !flush_q |-> walk_unchecked_q != '0)
  `SLP_ASSERT(checked_counted, hevc_checked_i |-> walk_unchecked_q != '0)
  `SLP_ASSERT(unchecked_in_walk, walk_unchecked_q <= walk_blocks_q)
  `SLP_ASSERT(older_in_walk, walk_older_q <= walk_blocks_q)
  `SLP_ASSERT(abort_own_blocks, flush_q |-> walk_older_q == '0)
  `SLP_ASSERT(walk_quiet_on_abort, flush_q |-> !take_block && !take_record && !block_done)
  `SLP_ASSERT(block_done_counted, block_done |-> walk_blocks_q != '0)
  `SLP_ASSERT(pending_in_walk, pending_blocks_q <= open_blocks)
  `SLP_ASSERT(pending_once, port_fail && own_blocks |-> pending_blocks_q == '0)
  `SLP_ASSERT(pending_failed, pending_blocks_q != '0 |-> cand_status_q[walk_overlay_q] != RdoOk)
  `SLP_ASSERT(pending_before_next, take_block && walk_newer |-> pending_blocks_q == '0)
  `SLP_ASSERT(pending_before_abort, flush_q |-> pending_blocks_q == '0)
  `SLP_ASSERT(pending_walk_wins, walk_err && pending_blocks_q != '0 |=> replace_q)
  `SLP_ASSERT(replace_until_abort, replace_q |-> abort_due_q || flush_q)
  `SLP_ASSERT(one_close, !(end_cand && close_dec))
  `SLP_ASSERT_KNOWN(ready_known, req_ready_o)

endmodule
