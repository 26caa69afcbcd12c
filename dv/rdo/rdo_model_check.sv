module rdo_model_check;
  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

  int unsigned passed;
  int unsigned failed;
  byte unsigned image[];
  slp_rdo_model model;
  slp_rdo_stim stim;
  longint unsigned set_addr;

  function automatic void expect_that(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL: %s", what);
    end
  endfunction

  function automatic int unsigned image_cost(int unsigned offset);
    return int'(image[offset]) | (int'(image[offset+1]) << 8);
  endfunction

  // a fresh model whose base is bank, through a set in memory and a setup from it
  function automatic void start_from(slp_std_e standard, slp_bank_t bank, bit sign_hiding = 0,
                                     bit field = 0);
    byte unsigned bytes[$];
    model = new();
    model.set_image(image);
    model.table_load();
    set_image_bytes(bank, bytes);
    model.preload_set(set_addr, bytes);
    model.item(slp_rdo_item::setup(standard, 0, 0, RdoSrcSaved, set_addr, sign_hiding, field));
    expect_that(model.expected.size() == 1 && model.expected[0].status == RdoCodeOk,
                "setup from a saved set");
    model.expected.delete();
  endfunction

  function automatic slp_rdo_result_t pop();
    slp_rdo_result_t r;
    r = '{default: 0};
    if (model.expected.size() != 0) r = model.expected.pop_front();
    return r;
  endfunction

  // costs of the image against the probability model at a few states worked by hand
  task automatic cost_table();
    int unsigned prev_lps;
    int unsigned prev_mps;
    expect_that(image_cost(RateCostOffset) == 4096 && image_cost(RateCostOffset + 2) == 4096,
                "state 0 costs one bit for either outcome");
    // pLPS(63) = 0.01875: 5.73697 bits and 0.02731 bits
    expect_that(image_cost(RateCostOffset + 4 * 63 + 2) == 23499, $sformatf(
                "LPS cost of state 63 is %0d", image_cost(RateCostOffset + 4 * 63 + 2)));
    expect_that(image_cost(RateCostOffset + 4 * 63) == 112, $sformatf(
                "MPS cost of state 63 is %0d", image_cost(RateCostOffset + 4 * 63)));
    // pLPS(1) = 0.474609: 1.07519 bits and 0.92854 bits
    expect_that(image_cost(RateCostOffset + 4 + 2) == 4404, $sformatf(
                "LPS cost of state 1 is %0d", image_cost(RateCostOffset + 6)));
    expect_that(image_cost(RateCostOffset + 4) == 3803, $sformatf(
                "MPS cost of state 1 is %0d", image_cost(RateCostOffset + 4)));
    expect_that(image_cost(RateTermOffset) == 31 && image_cost(RateTermOffset + 2) == 31053,
                $sformatf("terminate costs %0d and %0d", image_cost(RateTermOffset),
                          image_cost(RateTermOffset + 2)));
    prev_lps = 0;
    prev_mps = 65535;
    for (int unsigned s = 0; s < NumPState; s++) begin
      expect_that(image_cost(RateCostOffset + 4 * s + 2) >= prev_lps
                  && image_cost(RateCostOffset + 4 * s) <= prev_mps, $sformatf(
                  "costs of state %0d are not monotonic", s));
      prev_lps = image_cost(RateCostOffset + 4 * s + 2);
      prev_mps = image_cost(RateCostOffset + 4 * s);
    end
  endtask

  // every state and outcome as a one-bin candidate, R from the image bytes
  task automatic single_bins();
    slp_bank_t bank;
    slp_rdo_result_t r;
    int unsigned want;
    longint unsigned lambda;
    bank = '0;
    for (int unsigned c = 0; c < 128; c++) bank[c] = StateW'(c);
    start_from(StdHevc, bank);
    lambda = 24'h12_3456;
    for (int unsigned half = 0; half < 2; half++) begin
      model.item(slp_rdo_item::dec_begin(half, lambda, 0));
      for (int unsigned c = 0; c < 128; c++) begin
        model.item(slp_rdo_item::cand_begin(c * 1000));
        model.item(slp_rdo_item::regular(c, half[0]));
        model.item(slp_rdo_item::cand_end());
      end
      model.item(slp_rdo_item::dec_end());
      for (int unsigned c = 0; c < 128; c++) begin
        r = pop();
        want = image_cost(RateCostOffset + 4 * (c % 64) + 2 * (half != c / 64));
        expect_that(r.kind == RdoKindCandidate && r.status == RdoCodeOk && r.rate == want
                    && r.cost == c * 1000 + ((want * lambda) >> 20), $sformatf(
                    "state %0d bin %0d: %s, rate %0d expected", c, half, rdo_result_image(r), want));
      end
      r = pop();
      expect_that(r.kind == RdoKindDecision && r.index == 0 && !r.committed, $sformatf(
                  "decision of single bins: %s", rdo_result_image(r)));
    end

    // bypass counts and both terminate values
    model.item(slp_rdo_item::dec_begin(7, 256, 0));
    for (int unsigned count = 1; count <= 16; count++) begin
      model.item(slp_rdo_item::cand_begin(0));
      model.item(slp_rdo_item::bypass(count, 16'hA5C3));
      model.item(slp_rdo_item::cand_end());
    end
    for (int unsigned v = 0; v < 2; v++) begin
      model.item(slp_rdo_item::cand_begin(0));
      model.item(slp_rdo_item::terminate(v[0]));
      model.item(slp_rdo_item::cand_end());
    end
    model.item(slp_rdo_item::dec_end());
    for (int unsigned count = 1; count <= 16; count++) begin
      r = pop();
      expect_that(r.rate == 4096 * count && r.cost == (4096 * count * 256) >> 20, $sformatf(
                  "bypass %0d: %s", count, rdo_result_image(r)));
    end
    for (int unsigned v = 0; v < 2; v++) begin
      r = pop();
      expect_that(r.rate == image_cost(RateTermOffset + 2 * v), $sformatf(
                  "terminate %0d: %s", v, rdo_result_image(r)));
    end
    r = pop();
    expect_that(r.index == 16, $sformatf("cheapest is terminate 0: %s", rdo_result_image(r)));
  endtask

  function automatic string trace_diff(slp_bin_t want[$], slp_bin_t got[$]);
    if (got.size() != want.size())
      return $sformatf("%0d bins, the encoder model codes %0d", got.size(), want.size());
    foreach (want[k]) begin
      if (got[k].kind != want[k].kind || got[k].value != want[k].value
          || (want[k].kind == BinRegular && got[k].ctx != want[k].ctx))
        return $sformatf("bin %0d is %p, the encoder model's %p", k, got[k], want[k]);
    end
    return "";
  endfunction

  // A candidate of random blocks against the encoder model: the same bins, the base after
  // a commit equal to the encoder's states, and blocks that decode back.
  task automatic encoder_bins(int unsigned rounds);
    slp_rdo_cand cand;
    slp_model coder_model;
    slp_result enc;
    slp_result dec;
    slp_job job;
    slp_bin_t want[$];
    slp_rdo_result_t r;
    slp_rdo_item list[$];
    slp_rdo_cand cands[$];
    slp_std_e standard;
    bit sign_hiding;
    bit field;
    int unsigned qp;
    int unsigned init_type;

    for (int unsigned round = 0; round < rounds; round++) begin
      standard = (round % 2 == 0) ? StdHevc : StdAvc;
      sign_hiding = standard == StdHevc && stim.gen.chance(50);
      field = standard == StdAvc && stim.gen.chance(40);
      init_type = stim.gen.range(0, (standard == StdAvc) ? 3 : 2);
      qp = stim.gen.range(0, QpMax);
      stim.terminate_one_pct = 0;
      if (standard == StdHevc) cand = stim.hevc_candidate(sign_hiding);
      else
        cand = stim.avc_candidate(stim.avc_unit(init_type), stim.gen.below(2048),
                                  stim.gen.below(2048), field, init_type);

      // the candidate's content as a job with unavailable neighbors
      job = new(standard, init_type, qp, 9);
      job.field_pic = field;
      job.sign_hiding = sign_hiding;
      job.add_begin();
      foreach (cand.job.items[i]) begin
        if (cand.job.items[i].req.op == SynUnit) begin
          cand.unit.left_avail = 0;
          cand.unit.above_avail = 0;
          job.add_unit(cand.unit);
        end else begin
          job.add(cand.job.items[i].req, cand.job.items[i].blk);
        end
      end
      job.add_terminate(TermMustEnd, 1);
      coder_model = new();
      coder_model.keep_trace = 1;
      enc = coder_model.encode(job);
      dec = coder_model.decode(job, enc.bytes);
      expect_that(enc.ok() && dec.ok() && dec.blocks.size() == enc.blocks.size(), $sformatf(
                  "round %0d: encoder %s, decoder %s", round, enc.err.name(), dec.err.name()));
      foreach (enc.blocks[i])
      if (i < dec.blocks.size())
        expect_that(dec.blocks[i].same(enc.blocks[i]), $sformatf(
                    "round %0d: block %0d decodes differently", round, i));
      want = enc.bin_trace;
      void'(want.pop_back());

      foreach (cand.items[i])
      if (cand.items[i].op == RdoOpUnit) begin
        cand.items[i].unit.left_avail = 0;
        cand.items[i].unit.above_avail = 0;
      end
      model = new();
      model.set_image(image);
      model.table_load();
      model.item(slp_rdo_item::setup(standard, init_type, qp, RdoSrcInit, 0, sign_hiding, field));
      cands.delete();
      cands.push_back(cand);
      list.delete();
      decision_items(round, 1 << 8, 1, cands, list);
      model.items(list);
      void'(pop());
      r = pop();
      expect_that(r.status == RdoCodeOk && trace_diff(want, model.last_trace) == "", $sformatf(
                  "round %0d (%s): %s %s", round, standard.name(), rdo_result_image(r),
                  trace_diff(want, model.last_trace)));
      r = pop();
      expect_that(r.committed && model.base == enc.ctx_final, $sformatf(
                  "round %0d: base after the commit differs from the encoder's states:%s",
                  round, bank_diff(enc.ctx_final, model.base)));
    end
  endtask

  // RD4: the macroblock at (1, 1) of a 2x2 picture, coded by the encoder model with its
  // real neighbors, and as a candidate whose flags are derived from the blocks of (0, 1)
  // and (1, 0)
  task automatic avc_neighbors(int unsigned rounds);
    slp_rdo_cand mbs[4];
    slp_job job;
    slp_model coder_model;
    slp_result head_result;
    slp_result whole;
    slp_unit_t unit;
    slp_bin_t want[$];
    slp_rdo_result_t r;
    logic [NbrFlagsW-1:0] left;
    logic [NbrFlagsW-1:0] above;
    int unsigned init_type;
    int unsigned qp;
    int unsigned skip_bins;
    bit field;
    byte unsigned bytes[$];

    for (int unsigned round = 0; round < rounds; round++) begin
      init_type = stim.gen.range(0, 3);
      qp = stim.gen.range(0, QpMax);
      field = stim.gen.chance(30);
      stim.terminate_one_pct = 0;
      for (int unsigned m = 0; m < 4; m++) begin
        unit = stim.avc_unit(init_type);
        unit.mb_x = 9'(m % 2);
        unit.left_avail = (m % 2) == 1;
        unit.above_avail = m >= 2;
        mbs[m] = stim.avc_candidate(unit, '0, '0, field, init_type);
      end

      // the encoder model: three macroblocks, then all four
      for (int unsigned pass = 0; pass < 2; pass++) begin
        job = new(StdAvc, init_type, qp, 3);
        job.field_pic = field;
        job.add_begin();
        for (int unsigned m = 0; m < 3 + pass; m++)
        foreach (mbs[m].job.items[i]) job.add(mbs[m].job.items[i].req, mbs[m].job.items[i].blk);
        job.add_terminate(TermMustEnd, 1);
        coder_model = new();
        coder_model.keep_trace = 1;
        if (pass == 0) head_result = coder_model.encode(job);
        else whole = coder_model.encode(job);
      end
      skip_bins = head_result.bin_trace.size() - 1;
      want.delete();
      for (int unsigned k = skip_bins; k + 1 < whole.bin_trace.size(); k++)
      want.push_back(whole.bin_trace[k]);

      left = avc_nbr_flags(mbs[2].unit, mbs[2].blocks, 1);
      above = avc_nbr_flags(mbs[1].unit, mbs[1].blocks, 0);
      foreach (mbs[3].items[i])
      if (mbs[3].items[i].op == RdoOpUnit) begin
        mbs[3].items[i].left = left;
        mbs[3].items[i].above = above;
      end
      model = new();
      model.set_image(image);
      model.table_load();
      set_image_bytes(head_result.ctx_final, bytes);
      model.preload_set(set_addr, bytes);
      model.item(slp_rdo_item::setup(StdAvc, init_type, qp, RdoSrcSaved, set_addr, 0, field));
      model.item(slp_rdo_item::dec_begin(round, 100, 1));
      model.item(slp_rdo_item::cand_begin(0));
      foreach (mbs[3].items[i]) model.item(mbs[3].items[i]);
      model.item(slp_rdo_item::cand_end());
      model.item(slp_rdo_item::dec_end());
      void'(pop());
      r = pop();
      expect_that(r.status == RdoCodeOk && trace_diff(want, model.last_trace) == "", $sformatf(
                  "neighbors round %0d left %h above %h: %s %s", round, left, above,
                  rdo_result_image(r), trace_diff(want, model.last_trace)));
      void'(pop());
      expect_that(model.base == whole.ctx_final, $sformatf(
                  "neighbors round %0d: base after the commit differs", round));
    end
  endtask

  // a candidate's R does not depend on the candidates before it
  task automatic independence(int unsigned rounds);
    slp_rdo_cand cands[$];
    slp_rdo_cand first;
    slp_rdo_item list[$];
    slp_rdo_result_t r;
    longint unsigned rate[$];
    for (int unsigned round = 0; round < rounds; round++) begin
      model = new();
      model.set_image(image);
      model.table_load();
      model.item(slp_rdo_item::setup(StdHevc, round % 3, 22, RdoSrcInit, 0, 1, 0));
      void'(pop());
      cands.delete();
      first = stim.hevc_candidate(1);
      cands.push_back(first);
      for (int unsigned i = 0; i < 4; i++) cands.push_back(stim.hevc_candidate(1));
      cands.push_back(first);
      list.delete();
      decision_items(round, 300, 0, cands, list);
      model.items(list);
      rate.delete();
      foreach (cands[i]) begin
        r = pop();
        rate.push_back(r.rate);
      end
      void'(pop());
      expect_that(rate[0] == rate[$] && rate[0] != 0, $sformatf(
                  "round %0d: the same candidate costs %0d first and %0d last", round, rate[0],
                  rate[$]));
    end
  endtask

  initial begin
    string message;
    passed = 0;
    failed = 0;
    set_addr = RdoSetBase;
    table_image(image);
    stim = new(11);
    message = code_check();
    expect_that(message == "", message);
    cost_table();
    single_bins();
    encoder_bins(60);
    avc_neighbors(40);
    independence(10);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS rdo_model_check");
    else $display("FAIL rdo_model_check: %0d checks failed", failed);
    $finish;
  end

endmodule
