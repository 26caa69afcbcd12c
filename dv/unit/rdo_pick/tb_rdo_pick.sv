module tb_rdo_pick;
  import slp_rdo_pkg::*;

  localparam longint unsigned CostMax = 64'hFFFF_FFFF;
  localparam int Timeout = 400000;

  // one step of the request order: a mark, or a setup or save served by the memory unit
  typedef struct {
    bit is_mem;
    slp_rdo_mark_t mark;
    slp_rdo_rate_t rate;
    int cand_id;
    slp_rdo_rsp_t mem_rsp;
    int results_before;
  } step_t;

  // store command in terms of candidates, not overlays
  typedef struct {
    bit merge;
    int merge_cand;
    int clear_cand;
    int decision;
  } cmd_t;

  typedef struct {
    slp_rdo_rate_t rate;
    int cand_id;
  } rate_item_t;

  logic clk;
  logic rst_n;
  slp_rdo_mark_t mark;
  logic mark_valid;
  logic mark_ready;
  slp_rdo_rate_t rate;
  logic rate_valid;
  logic rate_ready;
  slp_rdo_store_cmd_t store_cmd;
  logic store_cmd_valid;
  logic dec_done;
  slp_rdo_rsp_t mem_rsp;
  logic mem_rsp_valid;
  logic mem_rsp_ready;
  logic mem_rsp_pending;
  slp_rdo_rsp_t rsp;
  logic rsp_valid;
  logic rsp_ready;
  slp_rdo_err_ev_t err;
  logic cand_sent;
  logic dec_sent;
  logic idle;

  slp_rdo_pick dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mark_i           (mark),
      .mark_valid_i     (mark_valid),
      .mark_ready_o     (mark_ready),
      .rate_i           (rate),
      .rate_valid_i     (rate_valid),
      .rate_ready_o     (rate_ready),
      .store_cmd_o      (store_cmd),
      .store_cmd_valid_o(store_cmd_valid),
      .dec_done_o       (dec_done),
      .mem_rsp_i        (mem_rsp),
      .mem_rsp_valid_i  (mem_rsp_valid),
      .mem_rsp_ready_o  (mem_rsp_ready),
      .mem_rsp_pending_i(mem_rsp_pending),
      .rsp_o            (rsp),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready),
      .err_o            (err),
      .cand_sent_o      (cand_sent),
      .dec_sent_o       (dec_sent),
      .idle_o           (idle)
  );

  int errors;
  int seed;
  longint cycle;

  // scripted traffic and the model's expectations
  step_t steps[$];
  slp_rdo_rsp_t expected[$];
  cmd_t expected_cmds[$];
  int cmds_through_decision[$];
  int results_total;
  int next_cand_id;
  int decisions_total;

  // driver and monitor state
  rate_item_t rates[$];
  slp_rdo_rsp_t mem_queue[$];
  int owner[NumOverlays];
  int results_seen;
  int cmds_seen;
  int dec_done_seen;
  int rsp_ready_pct;
  bit driving;

  // statistics
  int stat_ties;
  int stat_saturated;
  int stat_invalid;
  int stat_no_valid;
  int stat_commits;
  int stat_mem;
  int stat_held;

  task automatic fail(string text);
    errors++;
    $display("%0d: ERROR %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL tb_rdo_pick");
      $finish;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // cost of the interface specification: J = D + floor(lambda * R / 2^20), saturating
  function automatic longint unsigned model_cost(longint unsigned distortion,
                                                 longint unsigned lambda, longint unsigned r);
    longint unsigned sum;
    sum = distortion + ((lambda * r) >> (LambdaFracW + CostFracW));
    return sum;
  endfunction

  function automatic string rsp_text(slp_rdo_rsp_t r);
    return $sformatf(
        "%s tag %0d index %0d status %s sat %0d committed %0d rate %0d cost %0d",
        r.kind.name(),
        r.tag,
        r.index,
        r.status.name(),
        r.saturated,
        r.committed,
        r.rate,
        r.cost
    );
  endfunction

  // script builders

  typedef struct {
    longint unsigned distortion;
    longint unsigned r;
    bit r_sat;
    slp_rdo_err_e status;
  } cand_spec_t;

  function automatic slp_rdo_mark_t noise_mark();
    slp_rdo_mark_t m;
    m = {$urandom, $urandom, $urandom, $urandom};
    return m;
  endfunction

  function automatic slp_rdo_err_e random_error();
    slp_rdo_err_e codes[$];
    codes = '{
        RdoErrTables,
        RdoErrBase,
        RdoErrField,
        RdoErrClosed,
        RdoErrStray,
        RdoErrRecordOrder,
        RdoErrCtxRange,
        RdoErrRecordField,
        RdoErrRecordEmpty,
        RdoErrSignParity
    };
    return codes[$urandom_range(codes.size() - 1)];
  endfunction

  // one decision: marks and rates for the driver, results and store commands from the model
  task automatic add_decision(int tag, longint unsigned lambda, bit commit,
                              slp_rdo_err_e dec_status, cand_spec_t cands[$]);
    step_t s;
    bit best_valid;
    int best_index;
    int best_id;
    longint unsigned best_cost;
    longint unsigned best_rate;
    bit best_sat;
    slp_rdo_rsp_t r;
    cmd_t c;

    s = '{default: 0};
    s.mark = noise_mark();
    s.mark.kind = MarkDecBegin;
    s.mark.tag = DecTagW'(tag);
    s.mark.lambda = LambdaW'(lambda);
    s.mark.commit = commit;
    s.cand_id = -1;
    s.results_before = results_total;
    steps.push_back(s);
    best_valid = 0;
    best_index = 0;
    best_id = -1;
    best_cost = 0;
    best_rate = 0;
    best_sat = 0;

    foreach (cands[i]) begin
      longint unsigned cost;
      bit sat;
      cost = model_cost(cands[i].distortion, lambda, cands[i].r);
      sat  = cands[i].r_sat;
      if (cost > CostMax) begin
        cost = CostMax;
        sat  = 1;
      end

      s = '{default: 0};
      s.mark = noise_mark();
      s.mark.kind = MarkCandEnd;
      s.mark.distortion = DistW'(cands[i].distortion);
      s.mark.index = CandIdxW'(i);
      s.mark.status = cands[i].status;
      s.rate.rate = RateW'(cands[i].r);
      s.rate.saturated = cands[i].r_sat;
      s.cand_id = next_cand_id;
      s.results_before = results_total;
      steps.push_back(s);

      r = '0;
      r.kind = RspCandidate;
      r.tag = DecTagW'(tag);
      r.index = CandIdxW'(i);
      r.status = cands[i].status;
      c = '{merge: 0, merge_cand: -1, clear_cand: -1, decision: decisions_total};
      if (cands[i].status == RdoOk) begin
        r.saturated = sat;
        r.rate = RateW'(cands[i].r);
        r.cost = CostW'(cost);
        if (sat) stat_saturated++;
        if (best_valid && cost == best_cost) stat_ties++;
        if (!best_valid || cost < best_cost) begin
          if (best_valid) begin
            c.clear_cand = best_id;
            expected_cmds.push_back(c);
          end
          best_valid = 1;
          best_index = i;
          best_id = next_cand_id;
          best_cost = cost;
          best_rate = cands[i].r;
          best_sat = sat;
        end else begin
          c.clear_cand = next_cand_id;
          expected_cmds.push_back(c);
        end
      end else begin
        stat_invalid++;
        c.clear_cand = next_cand_id;
        expected_cmds.push_back(c);
      end
      expected.push_back(r);
      results_total++;
      next_cand_id++;
    end

    s = '{default: 0};
    s.mark = noise_mark();
    s.mark.kind = MarkDecEnd;
    s.mark.status = dec_status;
    s.cand_id = -1;
    s.results_before = results_total;
    steps.push_back(s);

    r = '0;
    r.kind = RspDecision;
    r.tag = DecTagW'(tag);
    r.status = dec_status;
    if (best_valid) begin
      r.index = CandIdxW'(best_index);
      r.saturated = best_sat;
      r.rate = RateW'(best_rate);
      r.cost = CostW'(best_cost);
      r.committed = commit && (dec_status == RdoOk);
      if (r.committed) stat_commits++;
      c = '{merge: r.committed, merge_cand: best_id, clear_cand: best_id,
            decision: decisions_total};
      expected_cmds.push_back(c);
    end else if (dec_status == RdoOk) begin
      r.status = RdoErrNoValid;
      stat_no_valid++;
    end
    expected.push_back(r);
    results_total++;
    cmds_through_decision.push_back(expected_cmds.size());
    decisions_total++;
  endtask

  task automatic add_mem();
    step_t s;
    slp_rdo_rsp_t r;
    s = '{default: 0};
    s.is_mem = 1;
    s.cand_id = -1;
    s.results_before = results_total;
    r = '0;
    r.kind = ($urandom_range(1) != 0) ? RspSetup : RspSave;
    r.status = ($urandom_range(99) < 70) ? RdoOk : random_error();
    s.mem_rsp = r;
    steps.push_back(s);
    expected.push_back(r);
    results_total++;
  endtask

  function automatic cand_spec_t random_cand(cand_spec_t previous[$], longint unsigned lambda);
    cand_spec_t c;
    int unsigned dice;
    dice = $urandom_range(99);
    c.status = RdoOk;
    c.r_sat = 0;
    if (dice < 12 && previous.size() != 0) begin
      // the same cost as an earlier candidate
      c = previous[$urandom_range(previous.size() - 1)];
      c.status = RdoOk;
    end else if (dice < 20) begin
      c.distortion = {$urandom} | 32'hF000_0000;
      c.r = {$urandom} | 32'hFF00_0000;
    end else if (dice < 25) begin
      c.distortion = $urandom_range(1000);
      c.r = CostMax;
      c.r_sat = 1;
    end else if (dice < 30) begin
      c.distortion = {$urandom};
      c.r = {$urandom};
    end else begin
      c.distortion = $urandom_range(200000);
      c.r = $urandom_range(2000000);
    end
    // distortion differences below one lambda step give equal costs now and then
    if (dice >= 30 && dice < 40 && previous.size() != 0) begin
      c.distortion = previous[$].distortion;
      c.r = previous[$].r + $urandom_range(2);
      if (c.r > CostMax) c.r = CostMax;
      c.r_sat = 0;
    end
    if ($urandom_range(99) < 15) c.status = random_error();
    return c;
  endfunction

  task automatic random_decision(int max_cands);
    cand_spec_t cands[$];
    longint unsigned lambda;
    int count;
    bit commit;
    slp_rdo_err_e dec_status;
    int unsigned dice;

    dice = $urandom_range(99);
    if (dice < 10) lambda = LambdaW'($urandom) | 24'hF0_0000;
    else if (dice < 15) lambda = 0;
    else lambda = $urandom_range(256 * 200);
    count = ($urandom_range(99) < 8) ? 0 : $urandom_range(max_cands, 1);
    for (int i = 0; i < count; i++) cands.push_back(random_cand(cands, lambda));
    commit = ($urandom_range(99) < 60);
    dice = $urandom_range(99);
    if (dice < 75) begin
      dec_status = RdoOk;
    end else if (dice < 85) begin
      // a decision begun without tables or base fails every candidate with its status
      dec_status = ($urandom_range(1) != 0) ? RdoErrTables : RdoErrBase;
      foreach (cands[i]) cands[i].status = dec_status;
    end else begin
      dec_status = ($urandom_range(1) != 0) ? RdoErrStray : RdoErrClosed;
    end
    add_decision($urandom_range(65535), lambda, commit, dec_status, cands);
  endtask

  // directed decisions
  task automatic directed();
    cand_spec_t cands[$];

    // one bit at lambda 1.0 costs 1, plus the distortion; a tie keeps candidate 0
    cands = '{
        '{distortion: 10, r: 4096, r_sat: 0, status: RdoOk},
        '{distortion: 10, r: 4096, r_sat: 0, status: RdoOk},
        '{distortion: 10, r: 4095, r_sat: 0, status: RdoOk}
    };
    add_decision(1, 256, 1, RdoOk, cands);

    // the cheapest candidate is invalid, so the second best wins
    cands = '{
        '{distortion: 500, r: 0, r_sat: 0, status: RdoOk},
        '{distortion: 1, r: 0, r_sat: 0, status: RdoErrCtxRange},
        '{distortion: 400, r: 0, r_sat: 0, status: RdoOk}
    };
    add_decision(2, 1000, 1, RdoOk, cands);

    // saturation of J at the largest lambda and R, and of D alone
    cands = '{
        '{distortion: CostMax, r: CostMax, r_sat: 1, status: RdoOk},
        '{distortion: CostMax, r: 0, r_sat: 0, status: RdoOk},
        '{distortion: CostMax - 1, r: 1 << 20, r_sat: 0, status: RdoOk}
    };
    add_decision(3, (1 << LambdaW) - 1, 1, RdoOk, cands);

    // no candidate at all, and only invalid ones
    cands.delete();
    add_decision(4, 256, 1, RdoOk, cands);
    cands = '{'{distortion: 5, r: 5, r_sat: 0, status: RdoErrField}};
    add_decision(5, 256, 1, RdoOk, cands);

    // a failed decision still reports its best candidate and commits nothing
    cands = '{
        '{distortion: 9, r: 100, r_sat: 0, status: RdoOk},
        '{distortion: 3, r: 100, r_sat: 0, status: RdoOk}
    };
    add_decision(6, 512, 1, RdoErrStray, cands);

    // candidates closed by a later begin are invalid and numbered as usual
    cands = '{
        '{distortion: 3, r: 7, r_sat: 0, status: RdoErrClosed},
        '{distortion: 2, r: 9, r_sat: 0, status: RdoOk}
    };
    add_decision(7, 300, 0, RdoOk, cands);
    add_mem();
    add_decision(8, 300, 1, RdoOk, cands);
  endtask

  // drivers

  task automatic drive_steps(int gap_pct);
    while (steps.size() != 0) begin
      step_t s;
      s = steps.pop_front();
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      if (s.is_mem) begin
        // a command leaves the port only once every earlier result has been taken
        while (results_seen < s.results_before) @(negedge clk);
        mem_rsp_pending = 1'b1;
        mem_queue.push_back(s.mem_rsp);
        stat_mem++;
        continue;
      end
      if (s.mark.kind == MarkCandEnd) begin
        int free;
        free = -1;
        while (free < 0) begin
          for (int o = NumOverlays - 1; o >= 0; o--) if (owner[o] < 0) free = o;
          if (free < 0) @(negedge clk);
        end
        owner[free] = s.cand_id;
        s.mark.overlay = OverlayW'(free);
      end
      mark = s.mark;
      mark_valid = 1'b1;
      do @(posedge clk); while (!mark_ready);
      if (s.mark.kind == MarkCandEnd) rates.push_back('{rate: s.rate, cand_id: s.cand_id});
      @(negedge clk);
      mark_valid = 1'b0;
      mark = noise_mark();
    end
  endtask

  task automatic drive_rates(int gap_pct);
    forever begin
      rate_item_t item;
      while (rates.size() == 0) @(negedge clk);
      item = rates.pop_front();
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      rate = item.rate;
      rate_valid = 1'b1;
      do @(posedge clk); while (!rate_ready);
      @(negedge clk);
      rate_valid = 1'b0;
      rate = {$urandom, 1'($urandom)};
    end
  endtask

  task automatic drive_mem();
    forever begin
      slp_rdo_rsp_t r;
      while (mem_queue.size() == 0) @(negedge clk);
      r = mem_queue.pop_front();
      repeat ($urandom_range(($urandom_range(3) == 0) ? 60 : 6)) @(negedge clk);
      mem_rsp = r;
      mem_rsp_valid = 1'b1;
      do @(posedge clk); while (!mem_rsp_ready);
      @(negedge clk);
      mem_rsp_valid = 1'b0;
      mem_rsp = {$urandom, $urandom, $urandom, $urandom};
      if (mem_queue.size() == 0) mem_rsp_pending = 1'b0;
    end
  endtask

  task automatic drive_ready();
    int phase;
    phase = 0;
    forever begin
      @(negedge clk);
      if (($urandom_range(299)) == 0) begin
        int pcts[4] = '{100, 60, 10, 90};
        phase = (phase + 1) % 4;
        rsp_ready_pct = pcts[phase];
      end
      rsp_ready = ($urandom_range(99) < rsp_ready_pct);
    end
  endtask

  // monitors

  always @(posedge clk) begin
    if (rst_n) begin
      bit own;
      own = rsp_valid && (rsp.kind == RspCandidate || rsp.kind == RspDecision);

      // results in request order
      if (rsp_valid && rsp_ready) begin
        if (results_seen >= expected.size()) begin
          fail($sformatf("unexpected result %s", rsp_text(rsp)));
        end else if (rsp !== expected[results_seen]) begin
          fail($sformatf("result %0d\n  got      %s\n  expected %s", results_seen, rsp_text(rsp),
                         rsp_text(expected[results_seen])));
        end
        results_seen++;
      end
      if (own && mem_rsp_pending) fail("own result sent while a memory result is owed");
      if (mem_rsp_pending && !mem_rsp_valid && !idle) stat_held++;

      // error events and counts go with the sent result
      if (err.valid !== (rsp_valid && rsp_ready && own && rsp.status != RdoOk)) begin
        fail($sformatf("error event %0d for %s", err.valid, rsp_text(rsp)));
      end else if (err.valid && (err.code != rsp.status || err.tag != rsp.tag)) begin
        fail($sformatf("error event code %s tag %0d", err.code.name(), err.tag));
      end
      if (cand_sent !== (rsp_valid && rsp_ready && rsp.kind == RspCandidate)) begin
        fail("candidate count pulse");
      end
      if (dec_sent !== (rsp_valid && rsp_ready && rsp.kind == RspDecision)) begin
        fail("decision count pulse");
      end

      // a decision is done only once its store commands were applied at an earlier edge
      if (dec_done) begin
        if (dec_done_seen >= cmds_through_decision.size()) begin
          fail("decision done without a decision");
        end else if (cmds_seen < cmds_through_decision[dec_done_seen]) begin
          fail($sformatf("decision %0d done before its store commands", dec_done_seen));
        end
        dec_done_seen++;
      end

      // store commands in model order, each naming the overlay of its candidate
      if (store_cmd_valid) begin
        cmd_t want;
        int clears;
        clears = $countones(store_cmd.clear);
        if (cmds_seen >= expected_cmds.size()) begin
          fail("unexpected store command");
        end else begin
          want = expected_cmds[cmds_seen];
          if (dec_done_seen > want.decision) begin
            fail($sformatf("store command of decision %0d after its done", want.decision));
          end
          if (clears != 1 || store_cmd.clear[NumOverlays-1:0] == '0) begin
            fail($sformatf("store command clears %b", store_cmd.clear));
          end else begin
            for (int o = 0; o < NumOverlays; o++) begin
              if (store_cmd.clear[o] && owner[o] != want.clear_cand) begin
                fail($sformatf("clear of overlay %0d owned by %0d, expected candidate %0d", o,
                               owner[o], want.clear_cand));
              end
            end
          end
          if (store_cmd.merge != want.merge) begin
            fail($sformatf("merge %0d, expected %0d", store_cmd.merge, want.merge));
          end else if (want.merge && (32'(store_cmd.merge_overlay) >= NumOverlays ||
                                      owner[store_cmd.merge_overlay] != want.merge_cand)) begin
            fail($sformatf("merge of overlay %0d, expected candidate %0d",
                           store_cmd.merge_overlay, want.merge_cand));
          end
        end
        for (int o = 0; o < NumOverlays; o++) if (store_cmd.clear[o]) owner[o] = -1;
        cmds_seen++;
      end
    end
  end

  // reset outputs
  always @(posedge clk) begin
    if (!rst_n && (rsp_valid || store_cmd_valid || dec_done || err.valid)) begin
      fail("output active in reset");
    end
  end

  task automatic clear_state();
    steps.delete();
    expected.delete();
    expected_cmds.delete();
    cmds_through_decision.delete();
    rates.delete();
    mem_queue.delete();
    results_total = 0;
    results_seen = 0;
    cmds_seen = 0;
    dec_done_seen = 0;
    decisions_total = 0;
    for (int o = 0; o < NumOverlays; o++) owner[o] = -1;
    mark_valid = 1'b0;
    rate_valid = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp_pending = 1'b0;
  endtask

  // run the script to its end under the given gaps
  task automatic run(string name, int mark_gap, int rate_gap);
    int waited;
    waited = 0;
    fork
      begin
        fork
          drive_steps(mark_gap);
          drive_rates(rate_gap);
          drive_mem();
        join_none
        while ((results_seen < expected.size() || steps.size() != 0) && waited < Timeout) begin
          @(negedge clk);
          waited++;
        end
        repeat (8) @(negedge clk);
        disable fork;
      end
    join
    if (waited >= Timeout) begin
      fail($sformatf("%s: timeout with %0d of %0d results", name, results_seen, expected.size()));
    end
    if (cmds_seen != expected_cmds.size()) begin
      fail($sformatf("%s: %0d store commands, expected %0d", name, cmds_seen,
                     expected_cmds.size()));
    end
    if (dec_done_seen != decisions_total) begin
      fail($sformatf("%s: %0d decisions done, expected %0d", name, dec_done_seen, decisions_total));
    end
    for (int o = 0; o < NumOverlays; o++) begin
      if (owner[o] >= 0) fail($sformatf("%s: overlay %0d still held", name, o));
    end
    if (!idle) fail($sformatf("%s: not idle at the end", name));
    $display("%s: %0d results, %0d decisions, %0d store commands", name, results_seen,
             decisions_total, cmds_seen);
  endtask

  task automatic random_script(int decisions, int max_cands, int mem_pct);
    for (int d = 0; d < decisions; d++) begin
      if ($urandom_range(99) < mem_pct) add_mem();
      random_decision(max_cands);
    end
  endtask

  initial begin
    int reset_at;
    errors = 0;
    cycle = 0;
    next_cand_id = 0;
    rsp_ready_pct = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_rdo_pick seed %0d", seed);
    mark = '0;
    rate = '0;
    mem_rsp = '0;
    rsp_ready = 1'b0;
    clear_state();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle) fail("not idle after reset");
    fork
      drive_ready();
    join_none

    // model arithmetic against values worked by hand
    if (model_cost(0, 256, 4096) != 1) fail("model: one bit at lambda 1");
    if (model_cost(7, 384, 8192) != 10) fail("model: two bits at lambda 1.5");
    if (model_cost(0, 255, 4111) != 0) fail("model: floor");

    directed();
    run("directed", 0, 0);

    random_script(1500, 4, 10);
    run("random back to back", 0, 0);

    random_script(1000, 8, 15);
    run("random with gaps", 40, 40);

    random_script(1000, 3, 30);
    run("random slow rates", 10, 85);

    random_script(500, 20, 10);
    run("random long decisions", 20, 10);

    // reset in mid-traffic: what was in flight is abandoned
    random_script(100, 6, 10);
    reset_at = $urandom_range(400, 60);
    fork
      begin
        fork
          drive_steps(20);
          drive_rates(20);
          drive_mem();
        join_none
        repeat (reset_at) @(negedge clk);
        disable fork;
      end
    join
    if (results_seen == 0 || results_seen == expected.size()) fail("reset outside traffic");
    rst_n = 1'b0;
    clear_state();
    repeat (2) @(negedge clk);
    if (rsp_valid || store_cmd_valid) fail("outputs active in reset");
    rst_n = 1'b1;
    #1;
    if (!idle) fail("not idle after reset in mid-traffic");

    // traffic in the first cycle after reset
    random_script(200, 6, 15);
    run("after reset", 0, 10);

    $display(
        "ties %0d, saturated %0d, invalid candidates %0d, no valid %0d, commits %0d, memory %0d, held %0d",
        stat_ties, stat_saturated, stat_invalid, stat_no_valid, stat_commits, stat_mem, stat_held);
    if (stat_ties < 20 || stat_saturated < 20 || stat_no_valid < 10 || stat_held < 10) begin
      fail("too few corner cases");
    end
    if (errors == 0) $display("PASS tb_rdo_pick");
    else $display("FAIL tb_rdo_pick");
    $finish;
  end

endmodule
