package slp_rdo_tb_pkg;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

  // memory map of the testbench
  localparam longint unsigned RdoTableAddr = 40'h21_0000_0000;
  localparam longint unsigned RdoSetBase = 40'h5C_0000_0000;

  // request and result stream settings
  typedef struct {
    int unsigned gap_pct;
    int unsigned gap_max;
    int unsigned ready_pct;
    int unsigned stall_permille;
    int unsigned stall_max;
  } slp_rdo_stream_cfg_t;

  slp_rdo_stream_cfg_t req_cfg = '{gap_pct: 20, gap_max: 4, ready_pct: 0, stall_permille: 0,
                                   stall_max: 0};
  slp_rdo_stream_cfg_t rsp_cfg = '{gap_pct: 0, gap_max: 0, ready_pct: 70, stall_permille: 0,
                                   stall_max: 0};

  // random reserved bits in every payload, which the design must ignore
  bit payload_noise = 0;

  // test modules bind themselves into tb_rdo; each looks at the name once the run starts
  string rdo_test_name = "";
  bit rdo_test_go = 0;
  int unsigned rdo_test_modules = 0;
  int unsigned rdo_test_claims = 0;
  int unsigned rdo_test_done = 0;

  // the model that the result monitor checks against
  slp_rdo_model rdo_model;
  longint unsigned results_checked = 0;
  longint unsigned results_seen[4];

  function automatic logic [ItemDataW-1:0] noise(slp_rng rng);
    logic [ItemDataW-1:0] value;
    for (int unsigned w = 0; w < ItemDataW / 32; w++) value[32*w+:32] = rng.next();
    return payload_noise ? value : '0;
  endfunction

  // a model item on the request stream, its unnamed bits drawn from rng
  function automatic slp_rdo_req_t to_req(slp_rdo_item item, slp_rng rng);
    slp_rdo_req_t req;
    slp_rdo_setup_t setup;
    slp_rdo_save_t save;
    slp_rdo_dec_t dec;
    slp_rdo_cand_t cand;
    slp_rdo_regular_t regular;
    slp_rdo_bypass_t bypass;
    slp_rdo_term_t term;
    slp_rdo_unit_t unit;
    slp_rdo_resid_t resid;

    req.op = slp_rdo_op_e'(item.op);
    req.data = noise(rng);
    case (item.op)
      RdoOpSetup: begin
        setup = req.data;
        setup.standard = 2'(item.standard);
        setup.slice_qp = QpW'(item.slice_qp);
        setup.init_type = 2'(item.init_type);
        setup.sign_hiding = item.sign_hiding;
        setup.field_pic = item.field_pic;
        setup.source = slp_rdo_src_e'(item.source);
        setup.addr = AddrW'(item.addr);
        req.data = setup;
      end
      RdoOpSave: begin
        save = req.data;
        save.addr = AddrW'(item.addr);
        req.data = save;
      end
      RdoOpDecBegin: begin
        dec = req.data;
        dec.tag = DecTagW'(item.tag);
        dec.lambda = LambdaW'(item.lambda);
        dec.commit = item.commit;
        req.data = dec;
      end
      RdoOpCandBegin: begin
        cand = req.data;
        cand.distortion = DistW'(item.distortion);
        req.data = cand;
      end
      RdoOpRegular: begin
        regular = req.data;
        regular.ctx = CtxW'(item.ctx);
        regular.value = item.value[0];
        req.data = regular;
      end
      RdoOpBypass: begin
        bypass = req.data;
        bypass.count = 5'(item.count);
        bypass.value = 16'(item.value);
        req.data = bypass;
      end
      RdoOpTerminate: begin
        term = req.data;
        term.value = item.value[0];
        req.data = term;
      end
      RdoOpUnit: begin
        unit = req.data;
        unit.unit = item.unit;
        unit.above = item.above;
        unit.left = item.left;
        unit.own = item.own;
        req.data = unit;
      end
      RdoOpResidual: begin
        resid = req.data;
        resid.resid = item.resid;
        req.data = resid;
      end
      RdoOpRecord: req.data = item.record;
      default: ;
    endcase
    return req;
  endfunction

  function automatic string rsp_image(slp_rdo_rsp_t rsp);
    return $sformatf(
        "%s tag %0d index %0d status %s saturated %0d committed %0d rate %0d cost %0d",
        rsp.kind.name(),
        rsp.tag,
        rsp.index,
        rsp.status.name(),
        rsp.saturated,
        rsp.committed,
        rsp.rate,
        rsp.cost
    );
  endfunction

  // the fields that differ, empty where the result is the model's
  function automatic string rsp_diff(slp_rdo_result_t want, slp_rdo_rsp_t got);
    if (int'(got.kind) != int'(want.kind) || int'(got.tag) != int'(want.tag)
        || int'(got.index) != int'(want.index) || int'(got.status) != int'(want.status)
        || got.saturated != want.saturated || got.committed != want.committed
        || longint'(got.rate) != want.rate || longint'(got.cost) != want.cost)
      return $sformatf("expected %s, seen %s", rdo_result_image(want), rsp_image(got));
    return "";
  endfunction

  // the model's status codes must be the package's
  function automatic string code_check();
    slp_rdo_err_e code;
    slp_rdo_code_e mine;
    code = code.first();
    mine = mine.first();
    forever begin
      if (int'(code) != int'(mine)) return $sformatf("code %s is %0d in the model", code.name(), mine);
      if (code == code.last() || mine == mine.last()) break;
      code = code.next();
      mine = mine.next();
    end
    if (code != code.last() || mine != mine.last()) return "status code lists differ in length";
    return "";
  endfunction

  // One candidate's content, and the same bins as a job script of the CABAC encoder, so
  // that the encoder model can code the winners of a chain of decisions.
  class slp_rdo_cand;
    slp_rdo_item items[$];
    slp_job job;
    slp_block blocks[$];
    slp_unit_t unit;
    longint unsigned distortion;

    function new(slp_std_e standard);
      job = new(standard);
    endfunction

    function void regular(int unsigned ctx, bit value);
      items.push_back(slp_rdo_item::regular(ctx, value));
      job.add_regular(ctx, value);
    endfunction

    function void bypass(int unsigned count, int unsigned value);
      items.push_back(slp_rdo_item::bypass(count, value));
      job.add_bypass(count, value);
    endfunction

    // a terminate bin of 1 goes to the job as an I_PCM bin, so the job goes on after it
    function void terminate(bit value);
      items.push_back(slp_rdo_item::terminate(value));
      job.add_terminate(value ? TermPcm : TermEndOfSlice, value);
    endfunction

    function void block(slp_block blk);
      slp_rdo_item::block_items(blk, items);
      job.add_residual(blk);
      blocks.push_back(blk);
    endfunction

    function void unit_item(slp_unit_t value, logic [NbrFlagsW-1:0] above,
                            logic [NbrFlagsW-1:0] left);
      unit = value;
      items.push_back(slp_rdo_item::unit_item(value, above, left));
      job.add_unit(value);
    endfunction

    // the candidate framed by its begin and end
    function void framed(ref slp_rdo_item list[$]);
      list.push_back(slp_rdo_item::cand_begin(distortion));
      foreach (items[i]) list.push_back(items[i]);
      list.push_back(slp_rdo_item::cand_end());
    endfunction
  endclass

  // seeded candidates of both standards
  class slp_rdo_stim;
    slp_gen gen;
    int unsigned max_blocks;
    int unsigned terminate_one_pct;
    int unsigned next_tag;

    function new(int unsigned seed);
      gen = new(seed ^ 32'h5D0);
      max_blocks = 3;
      terminate_one_pct = 20;
      next_tag = 1;
    endfunction

    function void syntax_bins(slp_rdo_cand cand, int unsigned ctx_lo, int unsigned ctx_hi,
                              int unsigned init_type);
      int unsigned count;
      int unsigned ctx;
      count = gen.range(0, 4);
      for (int unsigned i = 0; i < count; i++) begin
        ctx = gen.range(ctx_lo, ctx_hi);
        if (cand.job.standard == StdAvc && !avc_ctx_used(init_type, ctx)) ctx = 60;
        cand.regular(ctx, gen.chance(50));
      end
      if (gen.chance(30)) begin
        count = gen.range(1, 16);
        cand.bypass(count, gen.below(1 << count));
      end
      if (gen.chance(10)) cand.terminate(gen.chance(terminate_one_pct));
    endfunction

    // transform blocks of every size, scan and component with cbf bins before them
    function slp_rdo_cand hevc_candidate(bit sign_hiding, int unsigned qp = 22);
      slp_rdo_cand cand;
      int unsigned count;
      int unsigned log2_size;
      int unsigned c_idx;
      int unsigned scan_idx;
      bit tq_bypass;
      cand = new(StdHevc);
      cand.distortion = gen.below(200000);
      syntax_bins(cand, HevcSaoMerge, HevcTransformSkip + 1, 0);
      count = gen.range(0, max_blocks);
      for (int unsigned b = 0; b < count; b++) begin
        c_idx = gen.chance(60) ? 0 : gen.range(1, 2);
        log2_size = (c_idx == 0) ? gen.range(2, 5) : gen.range(2, 4);
        scan_idx = (log2_size <= 3) ? gen.below(3) : 0;
        tq_bypass = gen.chance(10);
        cand.regular((c_idx == 0) ? HevcCbfLuma + gen.below(2) : HevcCbfChroma + gen.below(5), 1);
        cand.block(gen.hevc_block(log2_size, c_idx, scan_idx, tq_bypass, sign_hiding,
                                  gen.chance(50) ? qp : gen.range(10, 45), next_tag++));
        if (gen.chance(30)) syntax_bins(cand, 0, HevcNumCtx - 1, 0);
      end
      return cand;
    endfunction

    function slp_unit_t avc_unit(int unsigned init_type);
      slp_unit_t unit;
      int unsigned cbp_luma;
      unit = '0;
      unit.left_avail = gen.chance(70);
      unit.above_avail = gen.chance(70);
      unit.intra = (init_type == 0) || gen.chance(30);
      unit.skip = !unit.intra && gen.chance(10);
      unit.ipcm = unit.intra && gen.chance(3);
      unit.intra16x16 = unit.intra && !unit.ipcm && gen.chance(35);
      cbp_luma = unit.intra16x16 ? (gen.chance(50) ? 15 : 0) : gen.below(16);
      unit.cbp = (unit.skip || unit.ipcm) ? 6'd0 : 6'(gen.below(3) * 16 + cbp_luma);
      return unit;
    endfunction

    // a macroblock: its unit, syntax bins and the blocks that its cbp codes
    function slp_rdo_cand avc_candidate(slp_unit_t unit, logic [NbrFlagsW-1:0] above,
                                        logic [NbrFlagsW-1:0] left, bit field,
                                        int unsigned init_type);
      slp_rdo_cand cand;
      int unsigned cbp_luma;
      int unsigned cbp_chroma;
      cand = new(StdAvc);
      cand.distortion = gen.below(200000);
      cand.job.field_pic = field;
      cand.unit_item(unit, above, left);
      syntax_bins(cand, 0, 84, init_type);
      if (unit.skip || unit.ipcm) return cand;
      cbp_luma = unit.cbp[3:0];
      cbp_chroma = unit.cbp[5:4];
      if (unit.intra16x16) begin
        cand.block(gen.avc_block(0, 0, 0, next_tag++, field));
        if (cbp_luma == 15)
          for (int unsigned b = 0; b < 16; b++) cand.block(gen.avc_block(1, b, 0, next_tag++, field));
      end else begin
        for (int unsigned b = 0; b < 16; b++)
        if (cbp_luma[b/4]) cand.block(gen.avc_block(2, b, 0, next_tag++, field));
      end
      if (cbp_chroma != 0)
        for (int unsigned c = 1; c <= 2; c++) cand.block(gen.avc_block(3, 0, c, next_tag++, field));
      if (cbp_chroma == 2)
        for (int unsigned c = 1; c <= 2; c++)
        for (int unsigned b = 0; b < 4; b++) cand.block(gen.avc_block(4, b, c, next_tag++, field));
      return cand;
    endfunction
  endclass

  // a decision of the given candidates
  function automatic void decision_items(input int unsigned tag, input int unsigned lambda,
                                         input bit commit, input slp_rdo_cand cands[$],
                                         ref slp_rdo_item list[$]);
    list.push_back(slp_rdo_item::dec_begin(tag, lambda, commit));
    foreach (cands[i]) cands[i].framed(list);
    list.push_back(slp_rdo_item::dec_end());
  endfunction

  function automatic void set_image_bytes(input slp_bank_t bank, output byte unsigned bytes[$]);
    bytes.delete();
    for (int unsigned c = 0; c < NumCtx; c++) bytes.push_back({1'b0, bank[c]});
  endfunction

endpackage
