`timescale 1ns / 1ps

module tb_rdo_port;

  import slp_pkg::*;
  import slp_avc_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;

  localparam int unsigned TimeoutCycles = 400000;

  logic clk;
  logic rst_n;

  // port
  logic req_valid;
  logic req_ready;
  slp_rdo_req_t req;
  logic tables_valid;
  logic base_valid;
  slp_rdo_cmd_t cmd;
  logic cmd_valid;
  logic cmd_ready;
  logic mem_hold;
  logic rsp_taken;
  logic claim_ready;
  logic [OverlayW-1:0] claim_overlay;
  logic claim;
  slp_rdo_group_t group;
  logic group_valid;
  logic group_ready;
  slp_rdo_mark_t mark;
  logic mark_valid;
  logic mark_ready;
  logic dec_done;
  slp_rdo_err_ev_t err;
  slp_rdo_stall_t stall;
  logic idle;

  // walks
  logic walk_start;
  logic walk_abort;
  slp_job_cfg_t walk_cfg;
  slp_resid_t resid;
  slp_rd_beat_t record;
  logic hevc_resid_valid;
  logic hevc_resid_ready;
  logic hevc_rec_valid;
  logic hevc_rec_ready;
  slp_enc_bin_t hevc_group;
  logic hevc_group_valid;
  logic hevc_group_ready;
  logic hevc_done;
  logic hevc_checked;
  logic hevc_done_cbf;
  logic [SbCountW-1:0] hevc_done_sb_count;
  slp_err_ev_t hevc_err;
  logic hevc_idle;
  logic avc_resid_valid;
  logic avc_resid_ready;
  logic avc_rec_valid;
  logic avc_rec_ready;
  slp_unit_t unit;
  slp_avc_nbr_t nbr;
  logic avc_unit_valid;
  logic avc_unit_ready;
  slp_enc_bin_t avc_group;
  logic avc_group_valid;
  logic avc_group_ready;
  logic avc_done;
  logic avc_done_cbf;
  logic [SbCountW-1:0] avc_done_sb_count;
  slp_nbr_req_t avc_nbr_req;
  slp_err_ev_t avc_err;
  logic avc_idle;

  slp_rdo_port dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .tables_valid_i    (tables_valid),
      .base_valid_i      (base_valid),
      .cmd_o             (cmd),
      .cmd_valid_o       (cmd_valid),
      .cmd_ready_i       (cmd_ready),
      .mem_hold_i        (mem_hold),
      .rsp_taken_i       (rsp_taken),
      .claim_ready_i     (claim_ready),
      .claim_overlay_i   (claim_overlay),
      .claim_o           (claim),
      .group_o           (group),
      .group_valid_o     (group_valid),
      .group_ready_i     (group_ready),
      .mark_o            (mark),
      .mark_valid_o      (mark_valid),
      .mark_ready_i      (mark_ready),
      .dec_done_i        (dec_done),
      .walk_start_o      (walk_start),
      .walk_abort_o      (walk_abort),
      .walk_cfg_o        (walk_cfg),
      .resid_o           (resid),
      .rec_o             (record),
      .hevc_resid_valid_o(hevc_resid_valid),
      .hevc_resid_ready_i(hevc_resid_ready),
      .hevc_rec_valid_o  (hevc_rec_valid),
      .hevc_rec_ready_i  (hevc_rec_ready),
      .hevc_group_i      (hevc_group),
      .hevc_group_valid_i(hevc_group_valid),
      .hevc_group_ready_o(hevc_group_ready),
      .hevc_done_i       (hevc_done),
      .hevc_checked_i    (hevc_checked),
      .hevc_err_i        (hevc_err),
      .avc_resid_valid_o (avc_resid_valid),
      .avc_resid_ready_i (avc_resid_ready),
      .avc_rec_valid_o   (avc_rec_valid),
      .avc_rec_ready_i   (avc_rec_ready),
      .unit_o            (unit),
      .nbr_o             (nbr),
      .avc_unit_valid_o  (avc_unit_valid),
      .avc_unit_ready_i  (avc_unit_ready),
      .avc_group_i       (avc_group),
      .avc_group_valid_i (avc_group_valid),
      .avc_group_ready_o (avc_group_ready),
      .avc_done_i        (avc_done),
      .avc_err_i         (avc_err),
      .err_o             (err),
      .stall_o           (stall),
      .idle_o            (idle)
  );

  slp_hevc_enc #(
      .DrainOnHalt(1'b1),
      .BlockGroups(1'b1)
  ) u_hevc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_start_i    (walk_start),
      .job_cfg_i      (walk_cfg),
      .abort_i        (walk_abort),
      .resid_i        (resid),
      .resid_valid_i  (hevc_resid_valid),
      .resid_ready_o  (hevc_resid_ready),
      .rin_i          (record),
      .rin_valid_i    (hevc_rec_valid),
      .rin_ready_o    (hevc_rec_ready),
      .bin_req_o      (hevc_group),
      .bin_req_valid_o(hevc_group_valid),
      .bin_req_ready_i(hevc_group_ready),
      .done_valid_o   (hevc_done),
      .done_cbf_o     (hevc_done_cbf),
      .done_sb_count_o(hevc_done_sb_count),
      .err_o          (hevc_err),
      .checked_o      (hevc_checked),
      .idle_o         (hevc_idle)
  );

  slp_avc_enc #(
      .NbrFromUnit(1'b1)
  ) u_avc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_start_i    (walk_start),
      .job_cfg_i      (walk_cfg),
      .abort_i        (walk_abort),
      .resid_i        (resid),
      .resid_valid_i  (avc_resid_valid),
      .resid_ready_o  (avc_resid_ready),
      .rin_i          (record),
      .rin_valid_i    (avc_rec_valid),
      .rin_ready_o    (avc_rec_ready),
      .bin_req_o      (avc_group),
      .bin_req_valid_o(avc_group_valid),
      .bin_req_ready_i(avc_group_ready),
      .done_valid_o   (avc_done),
      .done_cbf_o     (avc_done_cbf),
      .done_sb_count_o(avc_done_sb_count),
      .unit_i         (unit),
      .unit_valid_i   (avc_unit_valid),
      .unit_ready_o   (avc_unit_ready),
      .nbr_i          (nbr),
      .nbr_req_o      (avc_nbr_req),
      .nbr_ready_i    (1'b1),
      .nbr_rsp_valid_i(1'b0),
      .nbr_rsp_i      ('0),
      .err_o          (avc_err),
      .idle_o         (avc_idle)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // random sources: the item stream and the stand-ins' backpressure
  slp_gen gen;
  slp_gen bp;
  slp_gen gap;
  int unsigned errors;
  string phase;

  // backpressure in percent of cycles
  int unsigned group_stall;
  int unsigned mark_stall;
  int unsigned cmd_stall;
  int unsigned claim_stall;
  int unsigned rsp_stall;
  int unsigned req_gap;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR %0t [%s] %s", $time, phase, text);
  endfunction

  // expected outcomes, written from the item stream
  typedef struct {
    slp_rdo_mark_e kind;
    int unsigned tag;
    int unsigned lambda;
    bit commit;
    int unsigned distortion;
    int unsigned index;
    slp_rdo_err_e status;
    int unsigned cand;
  } exp_mark_t;

  exp_mark_t exp_marks[$];
  int unsigned exp_marks_total;
  slp_rdo_cmd_t exp_cmds[$];
  int unsigned exp_strays[$];
  slp_bin_t exp_bins[int][$];
  slp_rdo_err_e exp_status[int];
  int unsigned cand_decision[int];
  bit dec_commit[int];

  slp_rdo_req_t items[$];

  // stand-ins of the memory unit, the store claims and the pick unit
  int unsigned results_owed;
  int unsigned hold_left;
  bit [NumOverlays-1:0] claimed;
  int unsigned claim_of[int];
  int unsigned claims;
  int unsigned out_cand;
  int unsigned ends_taken;
  slp_bin_t act_bins[int][$];
  bit cand_mark_seen[int];
  bit cand_last_seen[int];
  int unsigned release_at[NumOverlays];
  bit [NumOverlays-1:0] release_pending;
  bit claim_block;
  int unsigned cmd_marks[$];
  int unsigned marks_taken;
  int unsigned dec_ends;
  int unsigned dec_dones;
  int unsigned dec_done_at[$];
  int unsigned cycle;
  int unsigned groups_taken;
  int unsigned stall_cycles[6];

  // framing as the stream defines it
  bit m_dec_open;
  bit m_cand_open;
  int unsigned m_tag;
  int unsigned m_lambda;
  bit m_commit;
  slp_rdo_err_e m_dec_status;
  slp_rdo_err_e m_dec_entry;
  int unsigned m_cand_count;
  int unsigned m_cands;
  int unsigned m_decs;
  int unsigned m_distortion;
  slp_rdo_err_e m_cand_status;
  bit m_unit_seen;
  int unsigned m_records_due;
  slp_std_e m_std;
  bit m_field;
  bit m_hiding;
  slp_avc_walk avc_model;
  slp_hevc_walk hevc_model;
  slp_coder coder;

  function automatic slp_rdo_req_t make_item(slp_rdo_op_e op, logic [ItemDataW-1:0] data);
    slp_rdo_req_t item;
    item.op   = op;
    item.data = data;
    return item;
  endfunction

  function automatic void m_stray();
    exp_strays.push_back(m_dec_open ? m_tag : 0);
    if (m_dec_open && m_dec_status == RdoOk) m_dec_status = RdoErrStray;
  endfunction

  function automatic void m_close_cand(slp_rdo_err_e status);
    exp_mark_t entry;
    if (m_cand_status == RdoOk) m_cand_status = status;
    entry = '{MarkCandEnd, 0, 0, 0, m_distortion, m_cand_count - 1, m_cand_status, m_cands - 1};
    exp_marks.push_back(entry);
    exp_marks_total++;
    exp_status[m_cands-1] = m_cand_status;
    m_cand_open = 0;
  endfunction

  function automatic void m_close_dec(bit closed);
    exp_mark_t entry;
    if (closed && m_dec_status == RdoOk) m_dec_status = RdoErrClosed;
    entry = '{MarkDecEnd, m_tag, m_lambda, m_commit, 0, 0, m_dec_status, 0};
    exp_marks.push_back(entry);
    exp_marks_total++;
    dec_commit[m_decs-1] = m_commit;
    m_dec_open = 0;
  endfunction

  // a setup, save or decision begin first closes what is open
  function automatic void m_close_all();
    if (m_cand_open) m_close_cand(RdoErrClosed);
    if (m_dec_open) m_close_dec(1);
  endfunction

  function automatic void add_setup(slp_std_e standard, int unsigned qp, int unsigned init_type,
                                    slp_rdo_src_e source, logic [AddrW-1:0] addr = '0,
                                    bit field = 0, bit hiding = 0, int unsigned raw_std = 4);
    slp_rdo_setup_t setup;
    slp_rdo_cmd_t expected;
    bit bad;
    setup = '0;
    setup.standard = (raw_std < 4) ? 2'(raw_std) : standard;
    setup.slice_qp = QpW'(qp);
    setup.init_type = 2'(init_type);
    setup.source = source;
    setup.addr = addr;
    setup.field_pic = field;
    setup.sign_hiding = hiding;
    items.push_back(make_item(ItemSetup, ItemDataW'(setup)));
    m_close_all();
    expected = '0;
    expected.kind = CmdSetup;
    expected.source = source;
    expected.standard = setup.standard;
    expected.init_type = setup.init_type;
    expected.slice_qp = setup.slice_qp;
    expected.addr = addr;
    bad = (setup.standard > 1) || (qp > 51) || (init_type > ((setup.standard == 1) ? 2 : 3)) ||
        (int'(source) == 3) || (setup.standard == 1 && field) || (setup.standard == 0 && hiding);
    if (bad) expected.err = RdoErrField;
    else if (source == SrcSaved && addr[8:0] != 0) expected.err = RdoErrAddress;
    else if (!tables_valid) expected.err = RdoErrTables;
    else expected.err = RdoOk;
    exp_cmds.push_back(expected);
    cmd_marks.push_back(exp_marks_total);
    if (expected.err == RdoOk) begin
      m_std = slp_std_e'(setup.standard);
      m_field = field;
      m_hiding = hiding;
    end
  endfunction

  function automatic void add_save(logic [AddrW-1:0] addr);
    slp_rdo_save_t save;
    slp_rdo_cmd_t  expected;
    save = '0;
    save.addr = addr;
    items.push_back(make_item(ItemSave, ItemDataW'(save)));
    m_close_all();
    expected = '0;
    expected.kind = CmdSave;
    expected.addr = addr;
    expected.err = (addr[8:0] != 0) ? RdoErrAddress : RdoOk;
    exp_cmds.push_back(expected);
    cmd_marks.push_back(exp_marks_total);
  endfunction

  function automatic void add_dec_begin(int unsigned tag, int unsigned lambda, bit commit);
    slp_rdo_dec_t dec;
    exp_mark_t entry;
    dec = '0;
    dec.tag = DecTagW'(tag);
    dec.lambda = LambdaW'(lambda);
    dec.commit = commit;
    items.push_back(make_item(ItemDecBegin, ItemDataW'(dec)));
    m_close_all();
    m_dec_open = 1;
    m_tag = tag;
    m_lambda = lambda;
    m_commit = commit;
    m_dec_status = !tables_valid ? RdoErrTables : !base_valid ? RdoErrBase : RdoOk;
    m_dec_entry = m_dec_status;
    m_cand_count = 0;
    m_decs++;
    entry = '{MarkDecBegin, tag, lambda, commit, 0, 0, m_dec_status, 0};
    exp_marks.push_back(entry);
    exp_marks_total++;
  endfunction

  function automatic void add_cand_begin(int unsigned distortion);
    slp_rdo_cand_t cand;
    cand = '0;
    cand.distortion = distortion;
    items.push_back(make_item(ItemCandBegin, ItemDataW'(cand)));
    if (m_cand_open) m_close_cand(RdoErrClosed);
    if (!m_dec_open || m_cand_count == MaxCandidates) begin
      m_stray();
      return;
    end
    m_cand_open = 1;
    m_cand_count++;
    m_cands++;
    m_distortion = distortion;
    m_cand_status = m_dec_entry;
    m_unit_seen = 0;
    m_records_due = 0;
    exp_bins[m_cands-1] = {};
    cand_decision[m_cands-1] = m_decs - 1;
  endfunction

  function automatic void add_cand_end();
    items.push_back(make_item(ItemCandEnd, '0));
    if (!m_cand_open) begin
      m_stray();
      return;
    end
    m_close_cand((m_records_due != 0) ? RdoErrRecordOrder : RdoOk);
  endfunction

  function automatic void add_dec_end();
    items.push_back(make_item(ItemDecEnd, '0));
    if (m_cand_open) begin
      m_close_cand(RdoErrClosed);
      if (m_dec_status == RdoOk) m_dec_status = RdoErrClosed;
    end
    if (!m_dec_open) begin
      m_stray();
      return;
    end
    m_close_dec(0);
  endfunction

  function automatic void add_raw(int unsigned op);
    items.push_back(make_item(slp_rdo_op_e'(op), 128'h5A5A));
    m_stray();
  endfunction

  // an item of a candidate; returns 1 where the candidate is running and takes it
  function automatic bit cand_item(slp_rdo_op_e op);
    if (!m_cand_open) begin
      m_stray();
      return 0;
    end
    if (m_cand_status != RdoOk) return 0;
    if (m_records_due != 0) begin
      if (op == ItemRecord) begin
        m_records_due--;
        return 0;
      end
      m_cand_status = RdoErrRecordOrder;
      return 0;
    end
    if (op == ItemRecord) begin
      m_cand_status = RdoErrRecordOrder;
      return 0;
    end
    return 1;
  endfunction

  function automatic void add_regular(int unsigned ctx, bit value);
    slp_rdo_regular_t item;
    slp_bin_t bin;
    item = '0;
    item.ctx = CtxW'(ctx);
    item.value = value;
    items.push_back(make_item(ItemRegular, ItemDataW'(item)));
    if (!cand_item(ItemRegular)) return;
    if (ctx >= ((m_std == StdHevc) ? HevcNumCtx : slp_rdo_pkg::AvcNumCtx)) begin
      m_cand_status = RdoErrCtxRange;
      return;
    end
    bin.kind  = BinRegular;
    bin.ctx   = CtxW'(ctx);
    bin.value = value;
    exp_bins[m_cands-1].push_back(bin);
  endfunction

  function automatic void add_bypass(int unsigned count, logic [15:0] value);
    slp_rdo_bypass_t item;
    slp_bin_t bin;
    item = '0;
    item.count = 5'(count);
    item.value = value;
    items.push_back(make_item(ItemBypass, ItemDataW'(item)));
    if (!cand_item(ItemBypass)) return;
    if (count == 0 || count > 16) begin
      m_cand_status = RdoErrField;
      return;
    end
    for (int unsigned j = 0; j < count; j++) begin
      bin.kind  = BinBypass;
      bin.ctx   = '0;
      bin.value = value[j];
      exp_bins[m_cands-1].push_back(bin);
    end
  endfunction

  function automatic void add_terminate(bit value);
    slp_rdo_term_t item;
    slp_bin_t bin;
    item = '0;
    item.value = value;
    items.push_back(make_item(ItemTerminate, ItemDataW'(item)));
    if (!cand_item(ItemTerminate)) return;
    bin.kind  = BinTerminate;
    bin.ctx   = '0;
    bin.value = value;
    exp_bins[m_cands-1].push_back(bin);
  endfunction

  // neighbor macroblocks of the model built from the unit's flags
  function automatic void add_unit(slp_unit_t value, logic [NbrFlagsW-1:0] above,
                                   logic [NbrFlagsW-1:0] left, slp_avc_own_t own);
    slp_rdo_unit_t item;
    slp_avc_mb_t   mb;
    item = '0;
    item.unit = value;
    item.above = above;
    item.left = left;
    item.own = own;
    items.push_back(make_item(ItemUnit, ItemDataW'(item)));
    if (!cand_item(ItemUnit) || m_std == StdHevc) return;
    m_unit_seen = 1;
    mb = '{default: 0};
    mb.valid = 1;
    mb.unit.cbp = 6'b101111;
    mb.unit.intra16x16 = 1;
    avc_model.left = mb;
    avc_model.left.luma[5] = left[0];
    avc_model.left.luma[7] = left[1];
    avc_model.left.luma[13] = left[2];
    avc_model.left.luma[15] = left[3];
    avc_model.left.chroma_ac[0][1] = left[4];
    avc_model.left.chroma_ac[0][3] = left[5];
    avc_model.left.chroma_ac[1][1] = left[6];
    avc_model.left.chroma_ac[1][3] = left[7];
    avc_model.left.luma_dc = left[8];
    avc_model.left.chroma_dc[0] = left[9];
    avc_model.left.chroma_dc[1] = left[10];
    avc_model.line[value.mb_x] = mb;
    avc_model.line[value.mb_x].luma[10] = above[0];
    avc_model.line[value.mb_x].luma[11] = above[1];
    avc_model.line[value.mb_x].luma[14] = above[2];
    avc_model.line[value.mb_x].luma[15] = above[3];
    avc_model.line[value.mb_x].chroma_ac[0][2] = above[4];
    avc_model.line[value.mb_x].chroma_ac[0][3] = above[5];
    avc_model.line[value.mb_x].chroma_ac[1][2] = above[6];
    avc_model.line[value.mb_x].chroma_ac[1][3] = above[7];
    avc_model.line[value.mb_x].luma_dc = above[8];
    avc_model.line[value.mb_x].chroma_dc[0] = above[9];
    avc_model.line[value.mb_x].chroma_dc[1] = above[10];
    avc_model.cur = '{default: 0};
    avc_model.cur.valid = 1;
    avc_model.cur.unit = value;
    avc_model.cur.luma = own.luma;
    avc_model.cur.luma_dc = own.dc;
    avc_model.cur.chroma_dc[0] = own.cb_dc;
    avc_model.cur.chroma_dc[1] = own.cr_dc;
    avc_model.cur.chroma_ac[0] = own.cb_ac;
    avc_model.cur.chroma_ac[1] = own.cr_ac;
  endfunction

  // a residual item and its records; walk_err names the error the walk must find in them
  function automatic void add_block(slp_block blk, slp_rdo_err_e walk_err = RdoOk,
                                    int unsigned drop_records = 0, slp_rec_hdr_t hdr_override = '0,
                                    bit use_override = 0, int unsigned zero_first = 0);
    slp_rdo_resid_t item;
    slp_beat_t beats[$];
    slp_rec_hdr_t header;
    bit bad;
    item = '0;
    item.resid = blk.resid();
    items.push_back(make_item(ItemResidual, ItemDataW'(item)));
    blk.records(beats);
    if (use_override) beats[0] = slp_beat_t'(hdr_override);
    repeat (drop_records) void'(beats.pop_back());
    if (zero_first != 0) begin
      beats[zero_first]   = '0;
      beats[zero_first+1] = '0;
    end
    if (cand_item(ItemResidual)) begin
      if (m_std == StdHevc) begin
        bad = (blk.log2_size < 2) || (blk.log2_size > 5) || (blk.c_idx == 3) || (blk.scan_idx == 3);
      end else begin
        bad = (blk.cat > 4) || !m_unit_seen;
        if (blk.cat >= 3) bad = bad || (blk.c_idx == 0) || (blk.c_idx == 3);
        if (blk.cat == 4) bad = bad || (blk.blk_idx > 3);
      end
      if (bad) begin
        m_cand_status = RdoErrField;
      end else if (walk_err != RdoOk) begin
        m_cand_status = walk_err;
      end else begin
        coder.bin_trace.delete();
        if (m_std == StdHevc) begin
          hevc_model.residual(coder, blk, m_hiding);
        end else begin
          void'(avc_model.residual(coder, blk, m_field));
        end
        foreach (coder.bin_trace[i]) begin
          slp_bin_t bin;
          bin = coder.bin_trace[i];
          if (bin.kind != BinRegular) bin.ctx = '0;
          exp_bins[m_cands-1].push_back(bin);
        end
        header = slp_rec_hdr_t'(beats[0]);
        m_records_due = header.sb_count * 2 + 1;
      end
    end
    // the records follow; a running candidate counts them against its block
    foreach (beats[i]) add_record(beats[i]);
  endfunction

  function automatic void add_record(slp_beat_t beat);
    items.push_back(make_item(ItemRecord, beat));
    void'(cand_item(ItemRecord));
  endfunction

  always_comb begin
    claim_ready   = 1'b0;
    claim_overlay = '0;
    for (int o = NumOverlays - 1; o >= 0; o--) begin
      if (!claimed[o] && !claim_block) begin
        claim_ready   = 1'b1;
        claim_overlay = OverlayW'(o);
      end
    end
  end

  assign mem_hold = (hold_left != 0);

  function automatic void check_candidate(int unsigned cand);
    int unsigned count;
    if (!exp_status.exists(cand)) begin
      fail($sformatf("group of candidate %0d, which has not ended", cand));
      return;
    end
    count = act_bins.exists(cand) ? act_bins[cand].size() : 0;
    if (exp_status[cand] == RdoOk) begin
      if (count != exp_bins[cand].size()) begin
        fail($sformatf("candidate %0d: %0d bins, expected %0d", cand, count, exp_bins[cand].size()
             ));
      end
    end else if (count > exp_bins[cand].size()) begin
      count = exp_bins[cand].size();
    end
    for (int unsigned i = 0; i < count && i < exp_bins[cand].size(); i++) begin
      if (act_bins[cand][i] != exp_bins[cand][i]) begin
        fail($sformatf(
             "candidate %0d bin %0d: kind %0d ctx %0d value %0d, expected %0d %0d %0d",
             cand,
             i,
             act_bins[cand][i].kind,
             act_bins[cand][i].ctx,
             act_bins[cand][i].value,
             exp_bins[cand][i].kind,
             exp_bins[cand][i].ctx,
             exp_bins[cand][i].value
             ));
        break;
      end
    end
  endfunction

  function automatic void try_release(int unsigned cand);
    int unsigned overlay;
    if (!(cand_mark_seen.exists(cand) && cand_last_seen.exists(cand))) return;
    overlay = claim_of[cand];
    release_pending[overlay] = 1;
    release_at[overlay] = cycle + bp.below(6);
  endfunction

  // monitors and stand-ins, one clock edge at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // claims
      if (claim) begin
        if (!claim_ready || claimed[claim_overlay]) fail("claim without a free overlay");
        claimed[claim_overlay] <= 1'b1;
        claim_of[claims] = claim_overlay;
        claims++;
      end
      for (int o = 0; o < NumOverlays; o++) begin
        if (release_pending[o] && cycle >= release_at[o]) begin
          release_pending[o] = 0;
          claimed[o] <= 1'b0;
        end
      end

      // marks before groups, so a mark and its last group may go together
      if (mark_valid && mark_ready) begin
        exp_mark_t expected;
        if (exp_marks.size() == 0) begin
          fail($sformatf("unexpected mark kind %0d", mark.kind));
        end else begin
          expected = exp_marks.pop_front();
          marks_taken++;
          if (mark.kind != expected.kind) begin
            fail($sformatf("mark kind %0d, expected %0d", mark.kind, expected.kind));
          end else if (mark.kind == MarkCandEnd) begin
            if (mark.distortion != expected.distortion || mark.index != expected.index ||
                mark.status != expected.status || mark.overlay != claim_of[expected.cand]) begin
              fail($sformatf(
                   "candidate %0d end: index %0d status %0h overlay %0d distortion %0d, expected %0d %0h %0d %0d",
                   expected.cand,
                   mark.index,
                   mark.status,
                   mark.overlay,
                   mark.distortion,
                   expected.index,
                   expected.status,
                   claim_of[expected.cand],
                   expected.distortion
                   ));
            end
            cand_mark_seen[expected.cand] = 1;
            ends_taken++;
            results_owed++;
            try_release(expected.cand);
          end else if (mark.kind == MarkDecBegin) begin
            if (mark.tag != expected.tag || mark.lambda != expected.lambda ||
                mark.commit != expected.commit || mark.status != expected.status) begin
              fail($sformatf(
                   "decision begin tag %0d status %0h, expected %0d %0h",
                   mark.tag,
                   mark.status,
                   expected.tag,
                   expected.status
                   ));
            end
          end else begin
            if (mark.tag != expected.tag || mark.commit != expected.commit ||
                mark.status != expected.status) begin
              fail($sformatf(
                   "decision end tag %0d status %0h, expected %0d %0h",
                   mark.tag,
                   mark.status,
                   expected.tag,
                   expected.status
                   ));
            end
            results_owed++;
            dec_ends++;
            dec_done_at.push_back(cycle + 2 + bp.below(8));
          end
        end
      end

      // groups
      if (group_valid && group_ready) begin
        slp_bin_t bin;
        groups_taken++;
        if (group.overlay != claim_of[out_cand]) begin
          fail($sformatf(
               "candidate %0d group on overlay %0d, claimed %0d",
               out_cand,
               group.overlay,
               claim_of[out_cand]
               ));
        end
        if (cand_decision.exists(out_cand)) begin
          for (int d = 0; d < int'(cand_decision[out_cand]); d++) begin
            if (dec_commit.exists(d) && dec_commit[d] && d >= int'(dec_dones)) begin
              fail($sformatf(
                   "candidate %0d costed before committing decision %0d merged", out_cand, d));
              break;
            end
          end
        end
        if (!group.has_bins && !group.last) fail("group without bins and without last");
        if (!group.has_bins && exp_status.exists(
                out_cand
            ) && exp_status[out_cand] == RdoOk && exp_bins[out_cand].size() != 0) begin
          fail($sformatf("candidate %0d with bins ends on an empty group", out_cand));
        end
        if (group.has_bins) begin
          unique case (group.bin.kind)
            BinRegular: begin
              for (int i = 0; i < int'(group.bin.count); i++) begin
                bin.kind  = BinRegular;
                bin.ctx   = group.bin.ctx[i];
                bin.value = group.bin.value[i];
                act_bins[out_cand].push_back(bin);
              end
            end
            BinBypass: begin
              for (int i = 0; i < int'(group.bin.count); i++) begin
                bin.kind  = BinBypass;
                bin.ctx   = '0;
                bin.value = group.bin.value[i];
                act_bins[out_cand].push_back(bin);
              end
            end
            default: begin
              bin.kind  = BinTerminate;
              bin.ctx   = '0;
              bin.value = group.bin.value[0];
              act_bins[out_cand].push_back(bin);
            end
          endcase
        end
        if (group.last) begin
          if (!cand_mark_seen.exists(out_cand)) begin
            fail($sformatf("last group of candidate %0d before its end mark", out_cand));
          end
          check_candidate(out_cand);
          cand_last_seen[out_cand] = 1;
          try_release(out_cand);
          out_cand++;
        end
      end

      // commands
      if (cmd_valid && cmd_ready) begin
        if (results_owed != 0) fail($sformatf("command with %0d results owed", results_owed));
        if (cmd_marks.size() != 0) begin
          if (marks_taken != cmd_marks[0]) begin
            fail($sformatf("command after %0d marks, expected %0d", marks_taken, cmd_marks[0]));
          end
          void'(cmd_marks.pop_front());
        end
        if (exp_cmds.size() == 0) begin
          fail("unexpected command");
        end else if (cmd != exp_cmds[0]) begin
          fail($sformatf("command %0h, expected %0h", cmd, exp_cmds[0]));
          void'(exp_cmds.pop_front());
        end else begin
          void'(exp_cmds.pop_front());
        end
        results_owed++;
        hold_left <= bp.below(4) + ((bp.chance(50)) ? 1 : 0);
      end else if (hold_left != 0) begin
        hold_left <= hold_left - 1;
      end

      // stray items
      if (err.valid) begin
        if (err.code != RdoErrStray) fail($sformatf("error event code %0h", err.code));
        if (exp_strays.size() == 0) begin
          fail("unexpected stray event");
        end else begin
          if (err.tag != DecTagW'(exp_strays[0])) begin
            fail($sformatf("stray tag %0d, expected %0d", err.tag, exp_strays[0]));
          end
          void'(exp_strays.pop_front());
        end
      end

      // results taken at the block's output
      if (rsp_taken) results_owed--;

      if (dec_done) dec_dones++;

      for (int s = 0; s < 6; s++) begin
        if (stall[s]) stall_cycles[s]++;
      end
      if ($countones(stall) > 1) fail("more than one stall cause");
      if ((group_valid && group_ready) && stall != '0) fail("stall cause with a group");
      if (!(group_valid && group_ready) && stall == '0) fail("no stall cause without a group");
    end
  end

  // stand-in outputs, driven away from the sampling edge
  always @(negedge clk) begin
    group_ready <= !bp.chance(group_stall);
    mark_ready  <= !bp.chance(mark_stall);
    cmd_ready   <= !bp.chance(cmd_stall);
    rsp_taken   <= (results_owed != 0) && !bp.chance(rsp_stall);
    claim_block <= bp.chance(claim_stall);
    dec_done    <= (dec_done_at.size() != 0) && (cycle >= dec_done_at[0]);
    if ((dec_done_at.size() != 0) && (cycle >= dec_done_at[0])) void'(dec_done_at.pop_front());
  end

  // request driver
  task automatic drive();
    int unsigned waited;
    waited = 0;
    while (items.size() != 0) begin
      @(negedge clk);
      if (!req_valid && !gap.chance(req_gap)) begin
        req_valid <= 1'b1;
        req <= items[0];
      end
      @(posedge clk);
      if (req_valid && req_ready) begin
        void'(items.pop_front());
        req_valid <= 1'b0;
      end
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("request stream stuck with %0d items left", items.size()));
        items.delete();
      end
    end
  endtask

  // every expectation met and the port idle
  task automatic settle();
    int unsigned waited;
    drive();
    waited = 0;
    while (!(idle && exp_marks.size() == 0 && exp_cmds.size() == 0 && results_owed == 0 &&
             dec_done_at.size() == 0 && !dec_done && !rsp_taken && release_pending == '0)) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf(
             "port not idle: %0d marks, %0d commands, %0d results left",
             exp_marks.size(),
             exp_cmds.size(),
             results_owed
             ));
        break;
      end
    end
    if (exp_strays.size() != 0) fail($sformatf("%0d stray events missing", exp_strays.size()));
    if (out_cand != m_cands)
      fail($sformatf("%0d candidates ended, %0d expected", out_cand, m_cands));
    if (claims != m_cands) fail($sformatf("%0d claims, %0d candidates", claims, m_cands));
  endtask

  // item generators
  function automatic slp_block random_hevc_block(bit hiding);
    int unsigned log2_size;
    int unsigned c_idx;
    int unsigned scan_idx;
    log2_size = gen.chance(70) ? gen.range(2, 3) : gen.range(4, 5);
    c_idx = (log2_size == 5) ? 0 : gen.below(3);
    scan_idx = (log2_size <= 3) ? gen.below(3) : 0;
    return gen.hevc_block(
        log2_size, c_idx, scan_idx, 0, hiding, gen.range(18, 30), gen.below(65536)
    );
  endfunction

  function automatic slp_block random_avc_block();
    int unsigned cat;
    cat = gen.below(5);
    return gen.avc_block(
        cat,
        (cat == 4) ? gen.below(
            4
        ) : (cat == 0 || cat == 3) ? 0 : gen.below(
            16
        ),
        (cat >= 3) ? gen.range(
            1, 2
        ) : 0,
        gen.below(
            65536
        ),
        m_field
    );
  endfunction

  function automatic void random_unit();
    slp_unit_t value;
    value = slp_unit_t'(15'(gen.next()));
    value.mb_x = 9'(gen.below(NbrCols));
    value.ipcm = gen.chance(5);
    value.skip = gen.chance(5);
    add_unit(value, NbrFlagsW'(gen.next()), NbrFlagsW'(gen.next()),
             slp_avc_own_t'(27'(gen.next())));
  endfunction

  function automatic void random_syntax();
    int unsigned pick;
    pick = gen.below(10);
    if (pick < 6) begin
      add_regular(gen.below((m_std == StdHevc) ? HevcNumCtx : slp_rdo_pkg::AvcNumCtx), gen.chance(50
                  ));
    end else if (pick < 9) begin
      add_bypass(gen.range(1, 16), 16'(gen.next()));
    end else begin
      add_terminate(gen.chance(20));
    end
  endfunction

  function automatic void random_candidate(int unsigned items_max);
    int unsigned count;
    add_cand_begin(gen.next());
    count = gen.below(items_max + 1);
    if (m_std == StdAvc && count != 0) random_unit();
    for (int unsigned i = 0; i < count; i++) begin
      if (gen.chance(35)) begin
        if (m_std == StdHevc) add_block(random_hevc_block(m_hiding));
        else add_block(random_avc_block());
      end else begin
        random_syntax();
      end
    end
    add_cand_end();
  endfunction

  function automatic void random_decision(int unsigned candidates_max, int unsigned items_max);
    add_dec_begin(gen.below(65536), gen.below(1 << 20), gen.chance(50));
    repeat (gen.range(1, candidates_max)) random_candidate(items_max);
    add_dec_end();
  endfunction

  task automatic set_backpressure(int unsigned group_p, int unsigned mark_p, int unsigned other_p);
    group_stall = group_p;
    mark_stall  = mark_p;
    cmd_stall   = other_p;
    claim_stall = other_p;
    rsp_stall   = other_p;
    req_gap     = other_p;
  endtask

  // tests
  task automatic test_clean(int unsigned decisions);
    phase = "clean";
    add_setup(StdHevc, 30, 1, SrcInit);
    repeat (decisions) random_decision(4, 6);
    add_setup(StdHevc, 22, 0, SrcKeep, '0, 0, 1);
    repeat (decisions) random_decision(4, 6);
    add_setup(StdAvc, 26, 2, SrcSaved, 40'h12_3456_7800);
    repeat (decisions) random_decision(4, 6);
    add_setup(StdAvc, 40, 0, SrcInit, '0, 1, 0);
    repeat (decisions) random_decision(3, 5);
    add_save(40'h80_0000_0200);
    settle();
  endtask

  // each stray or missing item, then a clean decision
  task automatic test_framing();
    phase = "framing";
    add_setup(StdHevc, 27, 0, SrcInit);

    // strays outside a decision
    for (int op = 3; op <= 15; op++) begin
      if (op == ItemCandBegin) add_cand_begin(7);
      else if (op == ItemCandEnd) add_cand_end();
      else if (op == ItemDecEnd) add_dec_end();
      else if (op == ItemRegular) add_regular(3, 1);
      else if (op == ItemBypass) add_bypass(3, 16'h5);
      else if (op == ItemTerminate) add_terminate(1);
      else if (op == ItemUnit) random_unit();
      else if (op == ItemResidual) add_block(random_hevc_block(0));
      else if (op == ItemRecord) add_record('1);
      else add_raw(op);
    end
    random_decision(2, 4);

    // strays inside a decision, outside a candidate
    add_dec_begin(101, 300, 1);
    add_regular(5, 0);
    add_cand_end();
    add_record('0);
    add_raw(12);
    random_candidate(3);
    add_bypass(2, 16'h3);
    add_dec_end();
    random_decision(2, 4);

    // a stray inside a candidate marks the decision only
    add_dec_begin(102, 256, 0);
    add_cand_begin(9);
    add_regular(10, 1);
    add_raw(14);
    add_regular(11, 0);
    add_cand_end();
    add_dec_end();

    // missing candidate ends and decision ends
    add_dec_begin(103, 512, 1);
    add_cand_begin(1);
    add_regular(1, 1);
    add_cand_begin(2);
    add_regular(2, 0);
    add_dec_end();
    random_decision(2, 3);
    add_dec_begin(104, 1, 0);
    add_cand_begin(3);
    add_regular(3, 1);
    add_setup(StdHevc, 20, 2, SrcKeep);
    random_decision(2, 3);
    add_dec_begin(105, 1, 1);
    random_candidate(2);
    add_save(40'h400);
    add_dec_begin(106, 1, 1);
    add_cand_begin(4);
    add_dec_begin(107, 9, 0);
    random_candidate(3);
    add_dec_begin(108, 9, 1);
    add_setup(StdHevc, 20, 0, SrcInit);
    random_decision(2, 3);

    // candidate limit of a decision
    add_dec_begin(109, 4, 0);
    for (int c = 0; c < MaxCandidates; c++) begin
      add_cand_begin(c);
      if (c == MaxCandidates - 1) add_regular(c % HevcNumCtx, 1);
      else add_cand_end();
    end
    add_cand_begin(999);
    add_cand_end();
    add_dec_end();
    random_decision(2, 3);
    settle();
  endtask

  task automatic test_candidate_errors();
    slp_block blk;
    slp_rec_hdr_t hdr;
    slp_unit_t value;
    phase = "candidate errors";
    add_setup(StdHevc, 32, 1, SrcInit, '0, 0, 1);

    add_dec_begin(200, 700, 1);
    add_cand_begin(10);
    add_regular(HevcNumCtx, 1);
    add_regular(4, 1);
    add_cand_end();
    add_cand_begin(11);
    add_bypass(0, 16'h0);
    add_cand_end();
    add_cand_begin(12);
    add_bypass(17, 16'h0);
    add_cand_end();
    random_candidate(4);
    add_dec_end();

    // record order: an item inside the records, a record with no block, an end inside them
    add_dec_begin(201, 700, 1);
    add_cand_begin(20);
    blk = gen.hevc_block(4, 0, 0, 0, 1, 18, 77);
    add_block(blk, RdoOk, 3);
    add_regular(7, 1);
    add_cand_end();
    add_cand_begin(21);
    add_record('0);
    add_cand_end();
    add_cand_begin(22);
    add_regular(8, 0);
    blk = gen.hevc_block(3, 1, 1, 0, 1, 22, 78);
    add_block(blk, RdoOk, 1);
    add_cand_end();
    random_candidate(4);
    add_dec_end();

    // walk errors: a header field, an empty listed sub-block, a sign parity violation
    add_dec_begin(202, 50, 1);
    add_cand_begin(30);
    add_regular(9, 1);
    blk = gen.hevc_block(3, 0, 0, 0, 1, 22, 79);
    hdr = blk.header();
    hdr.blk_tag = hdr.blk_tag + 1;
    add_block(blk, RdoErrRecordField, 0, hdr, 1);
    add_bypass(4, 16'hA);
    add_cand_end();
    random_candidate(4);
    add_cand_begin(31);
    blk = gen.hevc_block(3, 0, 0, 0, 1, 22, 80);
    blk.clear();
    blk.set(5, 5, 3);
    blk.set(5, 1, -2);
    blk.set(1, 5, 4);
    add_block(blk, RdoErrRecordEmpty, 0, '0, 0, 3);
    add_cand_end();
    add_cand_begin(32);
    blk = gen.hevc_block(2, 0, 0, 0, 0, 22, 81);
    blk.clear();
    blk.set(0, 0, 1);
    blk.set(3, 3, 2);
    add_block(blk, RdoErrSignParity);
    add_cand_end();
    random_candidate(4);
    add_dec_end();

    // a port error behind a block that fails in the walk takes the block's error
    add_dec_begin(204, 50, 1);
    add_cand_begin(33);
    blk = gen.hevc_block(3, 0, 0, 0, 1, 22, 82);
    blk.clear();
    blk.set(5, 5, 3);
    blk.set(5, 1, -2);
    blk.set(1, 5, 4);
    add_block(blk, RdoErrRecordEmpty, 0, '0, 0, 3);
    add_regular(HevcNumCtx, 1);
    add_cand_end();
    add_cand_begin(34);
    blk = gen.hevc_block(3, 0, 0, 0, 1, 22, 83);
    hdr = blk.header();
    hdr.cbf = 1'b0;
    hdr.sb_count = '0;
    hdr.bitmap = '0;
    add_block(blk, RdoErrRecordField, 0, hdr, 1);
    add_cand_end();
    add_cand_begin(35);
    blk = gen.hevc_block(2, 0, 0, 0, 0, 22, 84);
    blk.clear();
    blk.set(0, 0, 1);
    blk.set(3, 3, 2);
    add_block(blk, RdoErrSignParity);
    add_cand_begin(36);
    blk = gen.hevc_block(3, 0, 0, 0, 1, 22, 85);
    blk.clear();
    blk.set(5, 5, 3);
    blk.set(5, 1, -2);
    blk.set(1, 5, 4);
    add_block(blk, RdoErrRecordEmpty, 0, '0, 0, 3);
    add_block(gen.hevc_block(4, 0, 0, 0, 1, 18, 86), RdoOk, 3);
    add_regular(7, 1);
    add_cand_end();
    random_candidate(3);
    add_dec_end();

    // H.264: a block before the unit, a field out of range, a header that disagrees
    add_setup(StdAvc, 32, 1, SrcInit);
    add_dec_begin(203, 50, 0);
    add_cand_begin(40);
    add_block(random_avc_block());
    add_cand_end();
    add_cand_begin(41);
    random_unit();
    blk = gen.avc_block(4, 5, 1, 5, 0);
    add_block(blk);
    add_cand_end();
    add_cand_begin(42);
    value = '0;
    value.above_avail = 1'b1;
    add_unit(value, '1, '0, '0);
    blk = gen.avc_block(2, 6, 0, 6, 0);
    hdr = blk.header();
    hdr.cbf = !hdr.cbf;
    add_block(blk, RdoErrRecordField, 0, hdr, 1);
    add_cand_end();
    random_candidate(5);
    add_dec_end();
    add_dec_begin(205, 50, 0);
    add_cand_begin(43);
    random_unit();
    blk = gen.avc_block(2, 6, 0, 6, 0);
    blk.coef[1] = 3;
    add_block(blk, RdoErrRecordEmpty, 0, '0, 0, 1);
    add_bypass(0, 16'h0);
    add_cand_end();
    random_candidate(3);
    add_dec_end();
    random_decision(3, 5);
    settle();
  endtask

  // H.265 candidates that open with a block while the block before is still in the walk, and
  // fail in that block, so the abort waits for the earlier candidate's groups
  task automatic test_walk_overlap(int unsigned decisions);
    slp_block blk;
    slp_rec_hdr_t hdr;
    bit open_next;
    int unsigned count;
    int unsigned kind;
    phase = "walk overlap";
    add_setup(StdHevc, 25, 0, SrcInit, '0, 0, 1);
    repeat (decisions) begin
      add_dec_begin(gen.below(65536), gen.below(1 << 20), gen.chance(50));
      open_next = 0;
      count = gen.range(2, 6);
      repeat (count) begin
        if (!open_next) add_cand_begin(gen.next());
        open_next = 0;
        kind = gen.below(8);
        unique case (kind)
          0: begin
            blk = random_hevc_block(1);
            hdr = blk.header();
            hdr.blk_tag = hdr.blk_tag + 1;
            add_block(blk, RdoErrRecordField, 0, hdr, 1);
          end
          1: begin
            blk = gen.hevc_block(3, 0, 0, 0, 1, 22, gen.below(65536));
            blk.clear();
            blk.set(5, 5, 3);
            blk.set(5, 1, -2);
            blk.set(1, 5, 4);
            add_block(blk, RdoErrRecordEmpty, 0, '0, 0, 3);
          end
          2: begin
            blk = gen.hevc_block(2, 0, 0, 0, 0, 22, gen.below(65536));
            blk.clear();
            blk.set(0, 0, 1);
            blk.set(3, 3, 2);
            add_block(blk, RdoErrSignParity);
          end
          3: begin
            add_block(gen.hevc_block(4, 0, 0, 0, 1, 18, gen.below(65536)), RdoOk, gen.range(1, 2));
            if (gen.chance(50)) begin
              add_cand_begin(gen.next());
              open_next = 1;
            end
          end
          4: begin
            // the block ends on the sig flags of an empty DC sub-block
            blk = gen.hevc_block(3, gen.below(3), gen.below(3), 0, 1, 22, gen.below(65536));
            blk.clear();
            blk.set(gen.range(4, 7), gen.range(4, 7), gen.range(1, 3));
            add_block(blk);
          end
          default: begin
            add_block(gen.hevc_block(5, 0, 0, 0, 1, gen.range(14, 22), gen.below(65536)));
          end
        endcase
        if (!open_next && kind != 4 && gen.chance(30)) add_block(random_hevc_block(1));
        if (!open_next) add_cand_end();
      end
      if (open_next) add_cand_end();
      add_dec_end();
    end
    settle();
  endtask

  // a candidate closed by a setup while the walk still issues the block of the one before
  task automatic test_close_behind_walk(int unsigned decisions);
    phase = "close behind walk";
    add_setup(StdHevc, 22, 0, SrcInit);
    repeat (decisions) begin
      add_dec_begin(gen.below(65536), gen.below(1 << 20), gen.chance(50));
      add_cand_begin(gen.next());
      add_block(gen.hevc_block(5, 0, 0, 0, 1, gen.range(14, 18), gen.below(65536)));
      add_cand_end();
      add_cand_begin(gen.next());
      add_setup(StdHevc, 22, 0, SrcKeep);
    end
    random_decision(2, 3);
    settle();
  endtask

  // tables and base invalid, and setup checks
  task automatic test_setup_errors();
    phase = "setup errors";
    tables_valid = 1'b0;
    add_setup(StdHevc, 30, 0, SrcInit);
    random_decision(3, 3);
    settle();
    tables_valid = 1'b1;
    base_valid   = 1'b0;
    random_decision(3, 3);
    settle();
    base_valid = 1'b1;
    add_setup(StdHevc, 52, 0, SrcInit);
    add_setup(StdHevc, 20, 3, SrcInit);
    add_setup(StdHevc, 20, 0, SrcInit, '0, 1, 0);
    add_setup(StdAvc, 20, 0, SrcInit, '0, 0, 1);
    add_setup(StdAvc, 20, 0, slp_rdo_src_e'(3));
    add_setup(StdAvc, 20, 0, SrcInit, '0, 0, 0, 2);
    add_setup(StdAvc, 20, 0, SrcSaved, 40'h100);
    add_save(40'h10);
    add_setup(StdAvc, 20, 3, SrcSaved, 40'h200);
    random_decision(3, 4);
    settle();
  endtask

  initial begin
    errors = 0;
    gen = new(41);
    bp = new(7);
    gap = new(13);
    exp_marks_total = 0;
    marks_taken = 0;
    claim_block = 1'b0;
    avc_model = new();
    hevc_model = new();
    coder = new(1);
    coder.keep_trace = 1;
    coder.ctx = '0;
    coder.start();
    m_std = StdAvc;
    m_decs = 0;
    m_cands = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    tables_valid = 1'b1;
    base_valid = 1'b1;
    claimed = '0;
    hold_left = 0;
    results_owed = 0;
    release_pending = '0;
    set_backpressure(0, 0, 0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_clean(4);
    set_backpressure(30, 20, 20);
    test_clean(6);
    test_framing();
    set_backpressure(60, 50, 40);
    test_candidate_errors();
    test_setup_errors();
    set_backpressure(0, 0, 0);
    test_walk_overlap(12);
    set_backpressure(50, 30, 20);
    test_walk_overlap(12);
    test_clean(8);
    set_backpressure(60, 0, 0);
    test_close_behind_walk(4);

    $display(
        "groups %0d candidates %0d stall cycles request %0d walk %0d overlay %0d merge %0d command %0d pick %0d",
        groups_taken, m_cands, stall_cycles[5], stall_cycles[4], stall_cycles[3], stall_cycles[2],
        stall_cycles[1], stall_cycles[0]);
    if (errors == 0) $display("PASS tb_rdo_port");
    else $display("FAIL tb_rdo_port: %0d errors", errors);
    $finish;
  end

endmodule
