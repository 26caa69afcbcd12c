module tb_rdo_cost;

  import slp_pkg::*;
  import slp_rdo_pkg::*;

  localparam int unsigned Seed = 32'h5D0C_0001;
  localparam int unsigned RandomDecisions = 1500;
  localparam int unsigned StallLimit = 3000;
  localparam longint unsigned RateMax = 64'hFFFF_FFFF;
  localparam int unsigned DirectedStates = 2 * NumPState;

  typedef enum int {
    PlanGroup,
    PlanDecEnd
  } plan_kind_e;

  typedef struct {
    plan_kind_e kind;
    slp_rdo_group_t group;
    bit first;
    bit commit;
    bit tight;
  } plan_item_t;

  typedef struct {
    bit decision;
    bit commit;
    int overlay;
    longint unsigned rate;
    bit saturated;
  } mark_t;

  typedef struct {
    int overlay;
    int addr;
    logic [StateW-1:0] state;
  } write_t;

  logic clk;
  logic rst_n;

  logic tbl_start;
  slp_rdo_tbl_beat_t tbl_beat;
  logic tbl_beat_valid;
  logic tbl_end;
  logic tbl_ok;
  logic tables_valid;
  logic tbl_busy;
  slp_rdo_group_t group;
  logic group_valid;
  logic group_ready;
  slp_rdo_rd_t [1:0] rd;
  logic [1:0][StateW-1:0] rd_state;
  slp_rdo_wr_t [1:0] wr;
  slp_rdo_rate_t rate;
  logic rate_valid;
  logic rate_ready;
  slp_rdo_bins_t costed;
  logic cost_idle;

  logic claim_ready;
  logic [OverlayW-1:0] claim_overlay;
  logic claim;
  logic [NumOverlays-1:0] claimed;
  slp_rdo_store_cmd_t store_cmd;
  logic store_cmd_valid;
  slp_rdo_base_beat_t base_wr;
  logic base_wr_valid;
  logic [SetBeatW-1:0] base_rd_index;
  logic [StatesPerBeat-1:0][StateW-1:0] base_rd;

  slp_rdo_cost u_cost (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tbl_start_i     (tbl_start),
      .tbl_beat_i      (tbl_beat),
      .tbl_beat_valid_i(tbl_beat_valid),
      .tbl_end_i       (tbl_end),
      .tbl_ok_i        (tbl_ok),
      .tables_valid_o  (tables_valid),
      .tbl_busy_o      (tbl_busy),
      .group_i         (group),
      .group_valid_i   (group_valid),
      .group_ready_o   (group_ready),
      .rd_o            (rd),
      .rd_state_i      (rd_state),
      .wr_o            (wr),
      .rate_o          (rate),
      .rate_valid_o    (rate_valid),
      .rate_ready_i    (rate_ready),
      .bins_o          (costed),
      .idle_o          (cost_idle)
  );

  slp_rdo_store u_store (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rd_i             (rd),
      .rd_state_o       (rd_state),
      .wr_i             (wr),
      .claim_ready_o    (claim_ready),
      .claim_overlay_o  (claim_overlay),
      .claim_i          (claim),
      .claimed_o        (claimed),
      .store_cmd_i      (store_cmd),
      .store_cmd_valid_i(store_cmd_valid),
      .base_wr_i        (base_wr),
      .base_wr_valid_i  (base_wr_valid),
      .base_rd_index_i  (base_rd_index),
      .base_rd_o        (base_rd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // table image and the model's copy of it
  logic [5:0] m_next[NumPState][2];
  logic [15:0] m_cost[NumPState][2];
  logic [15:0] m_term[2];
  bit m_tables_valid;

  // store model
  logic [StateW-1:0] m_base[NumCtx];
  logic [StateW-1:0] m_over[NumOverlays][NumCtx];
  bit m_valid[NumOverlays][NumCtx];
  bit m_claimed[NumOverlays];

  // stream state
  plan_item_t plan[$];
  mark_t marks[$];
  write_t writes[$];
  bit presenting;
  bit next_claimed;
  int next_overlay;
  int cur_overlay;
  bit open_candidate;
  longint unsigned cand_sum;
  int outstanding;
  int waiting_commits;
  bit have_best;
  int best_overlay;
  longint unsigned best_rate;
  int base_check_beat;

  // knobs of the current phase
  int gap_pct;
  int ready_pct;
  int invalid_pct;

  // statistics
  int errors;
  int rates_checked;
  int writes_checked;
  int beats_checked;
  int groups_taken;
  int pairs_same;
  int forwards_near;
  int forwards_far;
  int boundary_same_ctx;
  int boundary_decision_same_ctx;
  int merges;
  int resets;
  int table_loads;
  int failed_loads;
  int base_loads;
  int saturated_rates;
  int stall_cycles;
  int rate_held_cycles;
  int idle_cycles;
  bit state_seen[2][NumPState][2];
  longint unsigned bins_regular;
  longint unsigned bins_bypass;
  longint unsigned bins_terminate;
  longint unsigned model_regular;
  longint unsigned model_bypass;
  longint unsigned model_terminate;

  // takes of the last two cycles, for the stimulus counts
  int cand_id;
  bit dec_end_seen;
  bit hist_took[2];
  bit hist_regular[2];
  bit hist_last[2];
  int hist_cand[2];
  logic [CtxW-1:0] hist_ctx[2][2];
  bit base_known;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) begin
      $display("ERROR at %0t: %s", $time, msg);
    end
  endtask

  // table images
  task automatic new_image(input bit max_costs);
    for (int s = 0; s < NumPState; s++) begin
      for (int o = 0; o < 2; o++) begin
        m_next[s][o] = 6'($urandom_range(NumPState - 1));
        m_cost[s][o] = max_costs ? 16'hFFFF : 16'($urandom);
      end
      if ($urandom_range(3) == 0) begin
        m_next[s][0] = 6'((s + 1 < NumPState) ? s + 1 : s);
      end
    end
    m_term[0] = max_costs ? 16'hFFFF : 16'($urandom);
    m_term[1] = max_costs ? 16'hFFFF : 16'($urandom);
  endtask

  function automatic logic [7:0] image_byte(input int offset);
    if (offset >= MpsTransOffset && offset < LpsTransOffset) begin
      return {2'b00, m_next[offset-MpsTransOffset][0]};
    end
    if (offset >= LpsTransOffset && offset < CostTableOffset) begin
      return {2'b00, m_next[offset-LpsTransOffset][1]};
    end
    if (offset >= CostTableOffset && offset < TermCostOffset) begin
      int entry = (offset - CostTableOffset) / 2;
      logic [15:0] value = m_cost[entry/2][entry%2];
      return ((offset % 2) == 0) ? value[7:0] : value[15:8];
    end
    if (offset >= TermCostOffset && offset < TermCostOffset + 4) begin
      logic [15:0] value = m_term[(offset-TermCostOffset)/2];
      return ((offset % 2) == 0) ? value[7:0] : value[15:8];
    end
    return 8'($urandom);
  endfunction

  function automatic slp_rdo_tbl_beat_t image_beat(input int index);
    slp_rdo_tbl_beat_t beat;
    beat.index = 6'(index);
    for (int b = 0; b < BeatBytes; b++) begin
      beat.data[8*b+:8] = image_byte(BeatBytes * index + b);
    end
    return beat;
  endfunction

  // rate rules of the interface specification
  function automatic logic [StateW-1:0] model_read(input int overlay, input int addr);
    return m_valid[overlay][addr] ? m_over[overlay][addr] : m_base[addr];
  endfunction

  task automatic model_group(input slp_rdo_group_t g);
    if (!g.has_bins) begin
      return;
    end
    case (g.bin.kind)
      BinRegular: begin
        logic [StateW-1:0] state[2];
        for (int i = 0; i < int'(g.bin.count); i++) begin
          int addr = int'(g.bin.ctx[i]);
          logic mps;
          logic [5:0] sigma;
          bit lps;
          state[i] = model_read(g.overlay, addr);
          mps = state[i][StateW-1];
          sigma = state[i][5:0];
          lps = (g.bin.value[i] != mps);
          state_seen[mps][sigma][lps] = 1'b1;
          cand_sum += longint'(m_cost[sigma][lps]);
          if (lps && (sigma == 0)) begin
            mps = !mps;
          end
          sigma = m_next[sigma][lps];
          state[i] = {mps, sigma};
          m_over[g.overlay][addr] = state[i];
          m_valid[g.overlay][addr] = 1'b1;
        end
        model_regular += g.bin.count;
        if (g.bin.count == 2 && g.bin.ctx[0] == g.bin.ctx[1]) begin
          writes.push_back('{overlay: g.overlay, addr: g.bin.ctx[0], state: state[1]});
        end else begin
          for (int i = 0; i < int'(g.bin.count); i++) begin
            writes.push_back('{overlay: g.overlay, addr: g.bin.ctx[i], state: state[i]});
          end
        end
      end
      BinBypass: begin
        cand_sum += 64'(BypassCost) * g.bin.count;
        model_bypass += g.bin.count;
      end
      BinTerminate: begin
        cand_sum += longint'(m_term[g.bin.value[0]]);
        model_terminate++;
      end
      default: fail("plan holds a raw group");
    endcase
  endtask

  // group generation
  function automatic logic [CtxW-1:0] pick_ctx(input logic [CtxW-1:0] pool[4]);
    if ($urandom_range(9) < 8) begin
      return pool[$urandom_range(3)];
    end
    return CtxW'($urandom_range(NumCtx - 1));
  endfunction

  function automatic slp_rdo_group_t random_group(input logic [CtxW-1:0] pool[4]);
    slp_rdo_group_t g;
    int kind;
    g = '0;
    g.has_bins = 1'b1;
    g.bin.value = 16'($urandom);
    kind = $urandom_range(99);
    if (kind < 35) begin
      g.bin.kind = BinRegular;
      g.bin.count = 5'd1;
      g.bin.ctx[0] = pick_ctx(pool);
      g.bin.ctx[1] = CtxW'($urandom);
    end else if (kind < 75) begin
      g.bin.kind = BinRegular;
      g.bin.count = 5'd2;
      g.bin.ctx[0] = pick_ctx(pool);
      g.bin.ctx[1] = ($urandom_range(1) == 0) ? g.bin.ctx[0] : pick_ctx(pool);
    end else if (kind < 90) begin
      g.bin.kind  = BinBypass;
      g.bin.count = 5'($urandom_range(MaxBypassItem, 1));
    end else begin
      g.bin.kind  = BinTerminate;
      g.bin.count = 5'd1;
    end
    g.bin.term = slp_term_e'($urandom_range(2));
    return g;
  endfunction

  function automatic slp_rdo_group_t empty_group();
    slp_rdo_group_t g;
    g = '0;
    g.bin.kind = slp_bin_kind_e'($urandom_range(3));
    g.bin.count = 5'($urandom);
    g.bin.ctx[0] = CtxW'($urandom);
    g.bin.ctx[1] = CtxW'($urandom);
    g.bin.value = 16'($urandom);
    return g;
  endfunction

  task automatic plan_group(input slp_rdo_group_t g, input bit first, input bit last,
                            input bit tight);
    g.last = last;
    plan.push_back('{kind: PlanGroup, group: g, first: first, commit: 1'b0, tight: tight});
  endtask

  task automatic plan_dec_end(input bit commit);
    plan.push_back('{kind: PlanDecEnd, group: '0, first: 1'b0, commit: commit, tight: 1'b0});
  endtask

  task automatic plan_random_decision();
    logic [CtxW-1:0] pool[4];
    int candidates;
    for (int i = 0; i < 4; i++) begin
      pool[i] = CtxW'($urandom_range(NumCtx - 1));
    end
    candidates = $urandom_range(5, 1);
    for (int c = 0; c < candidates; c++) begin
      int groups;
      bit tight;
      tight = ($urandom_range(3) == 0);
      if ($urandom_range(19) == 0) begin
        plan_group(empty_group(), 1'b1, 1'b1, tight);
        continue;
      end
      groups = ($urandom_range(3) == 0) ? 1 : $urandom_range(14, 1);
      for (int i = 0; i < groups; i++) begin
        plan_group(random_group(pool), i == 0, i == groups - 1, tight);
      end
    end
    plan_dec_end($urandom_range(1));
  endtask

  // claims: the next candidate whose first group has no overlay yet, if no commit lies before it
  function automatic bit claim_wanted();
    if (next_claimed) begin
      return 1'b0;
    end
    for (int i = 0; i < plan.size(); i++) begin
      if (plan[i].kind == PlanDecEnd && plan[i].commit) begin
        return 1'b0;
      end
      if (plan[i].kind == PlanGroup && plan[i].first) begin
        return (i == 0) || ($urandom_range(3) != 0);
      end
    end
    return 1'b0;
  endfunction

  function automatic int lowest_free();
    for (int o = 0; o < NumOverlays; o++) begin
      if (!m_claimed[o]) begin
        return o;
      end
    end
    return -1;
  endfunction

  // checks of one cycle, on outputs that come from registers
  task automatic check_cycle();
    bit expect_idle;

    for (int k = 0; k < 2; k++) begin
      if (wr[k].valid) begin
        if (writes.size() == 0) begin
          fail($sformatf("unexpected write to overlay %0d context %0d", wr[k].overlay, wr[k].addr));
        end else begin
          write_t w = writes.pop_front();
          if (int'(wr[k].overlay) != w.overlay || int'(wr[k].addr) != w.addr ||
              wr[k].state !== w.state) begin
            fail($sformatf("write %0d: overlay %0d context %0d state %h, model %0d %0d %h", k,
                           wr[k].overlay, wr[k].addr, wr[k].state, w.overlay, w.addr, w.state));
          end
          writes_checked++;
        end
      end
    end

    expect_idle = !open_candidate && (outstanding == 0);
    if (cost_idle !== expect_idle) begin
      fail($sformatf("idle %b, model %b", cost_idle, expect_idle));
    end
    if (cost_idle) begin
      idle_cycles++;
    end

    if (claim_ready !== (lowest_free() >= 0)) begin
      fail("claim ready differs from the model");
    end else if (claim_ready && int'(claim_overlay) != lowest_free()) begin
      fail($sformatf("claim offers overlay %0d, model %0d", claim_overlay, lowest_free()));
    end
    for (int o = 0; o < NumOverlays; o++) begin
      if (claimed[o] !== m_claimed[o]) begin
        fail($sformatf("claimed mask %b differs for overlay %0d", claimed, o));
      end
    end

    bins_regular += costed.regular;
    bins_bypass += costed.bypass;
    bins_terminate += costed.terminate;

    base_rd_index = SetBeatW'(base_check_beat);
    #1;
    for (int i = 0; i < StatesPerBeat && base_known; i++) begin
      if (base_rd[i] !== m_base[StatesPerBeat*base_check_beat+i]) begin
        fail($sformatf("base context %0d: %h, model %h", StatesPerBeat * base_check_beat + i,
                       base_rd[i], m_base[StatesPerBeat*base_check_beat+i]));
      end
    end
    beats_checked += int'(base_known);
    base_check_beat = (base_check_beat + 1) % SetBeats;
  endtask

  task automatic drive_idle();
    tbl_start = 1'b0;
    tbl_beat = '0;
    tbl_beat_valid = 1'b0;
    tbl_end = 1'b0;
    tbl_ok = 1'b0;
    group = '0;
    group_valid = 1'b0;
    rate_ready = 1'b0;
    claim = 1'b0;
    store_cmd = '0;
    store_cmd_valid = 1'b0;
    base_wr = '0;
    base_wr_valid = 1'b0;
  endtask

  // the pick side: rates in order, comparisons, clears and merges. It runs after the port side
  // in each cycle, so the port sees a merge only in the cycle after it is applied.
  task automatic pick_step();
    rate_ready = ($urandom_range(99) < ready_pct);
    if (rate_valid && !rate_ready) begin
      rate_held_cycles++;
    end
    if (marks.size() == 0) begin
      if (rate_valid && rate_ready) begin
        fail("rate with no candidate");
      end
      return;
    end
    if (marks[0].decision) begin
      mark_t m = marks.pop_front();
      rate_ready = 1'b0;
      if (have_best) begin
        store_cmd_valid = 1'b1;
        store_cmd.clear = NumOverlays'(1) << best_overlay;
        if (m.commit) begin
          store_cmd.merge = 1'b1;
          store_cmd.merge_overlay = OverlayW'(best_overlay);
          for (int e = 0; e < NumCtx; e++) begin
            if (m_valid[best_overlay][e]) begin
              m_base[e] = m_over[best_overlay][e];
            end
          end
          merges++;
        end
        for (int e = 0; e < NumCtx; e++) begin
          m_valid[best_overlay][e] = 1'b0;
        end
        m_claimed[best_overlay] = 1'b0;
      end
      have_best = 1'b0;
      if (m.commit) begin
        waiting_commits--;
      end
    end else if (rate_valid && rate_ready) begin
      mark_t m = marks.pop_front();
      int loser;
      outstanding--;
      rates_checked++;
      if (longint'(rate.rate) != m.rate || rate.saturated !== m.saturated) begin
        fail($sformatf("rate %0d saturated %b, model %0d %b", rate.rate, rate.saturated, m.rate,
                       m.saturated));
      end
      if (m.saturated) begin
        saturated_rates++;
      end
      loser = m.overlay;
      if (($urandom_range(99) >= invalid_pct) && (!have_best || m.rate < best_rate)) begin
        loser = have_best ? best_overlay : -1;
        have_best = 1'b1;
        best_overlay = m.overlay;
        best_rate = m.rate;
      end
      if (loser >= 0) begin
        store_cmd_valid = 1'b1;
        store_cmd.clear = NumOverlays'(1) << loser;
        for (int e = 0; e < NumCtx; e++) begin
          m_valid[loser][e] = 1'b0;
        end
        m_claimed[loser] = 1'b0;
      end
    end
  endtask

  // the port side: claims and groups in plan order
  task automatic port_step();
    bit take;

    while (plan.size() > 0 && plan[0].kind == PlanDecEnd) begin
      marks.push_back('{decision: 1'b1, commit: plan[0].commit, overlay: 0, rate: 0,
                        saturated: 1'b0});
      if (plan[0].commit) begin
        waiting_commits++;
      end
      dec_end_seen = 1'b1;
      void'(plan.pop_front());
    end
    if (waiting_commits > 0) begin
      return;
    end

    if (claim_wanted() && claim_ready) begin
      claim = 1'b1;
      next_claimed = 1'b1;
      next_overlay = int'(claim_overlay);
      m_claimed[next_overlay] = 1'b1;
    end

    if (plan.size() == 0 || (plan[0].first && !next_claimed)) begin
      return;
    end
    if (!presenting && !plan[0].tight && $urandom_range(99) < gap_pct) begin
      return;
    end

    group = plan[0].group;
    group.overlay = OverlayW'(plan[0].first ? next_overlay : cur_overlay);
    group_valid = 1'b1;
    presenting = 1'b1;
    take = group_ready;
    if (!take) begin
      stall_cycles++;
      return;
    end

    presenting = 1'b0;
    groups_taken++;
    if (plan[0].first) begin
      cur_overlay  = next_overlay;
      next_claimed = 1'b0;
      cand_sum = 0;
    end
    count_take(group, plan[0].first);
    model_group(group);
    open_candidate = !group.last;
    if (group.last) begin
      marks.push_back('{decision: 1'b0, commit: 1'b0, overlay: cur_overlay,
                        rate: (cand_sum > RateMax) ? RateMax : cand_sum,
                        saturated: (cand_sum > RateMax)});
      outstanding++;
    end
    void'(plan.pop_front());
  endtask

  // stimulus counts from the order of takes
  task automatic count_take(input slp_rdo_group_t g, input bit first);
    bit regular;
    regular = g.has_bins && (g.bin.kind == BinRegular);
    if (first) begin
      cand_id++;
    end
    if (regular && g.bin.count == 2 && g.bin.ctx[0] == g.bin.ctx[1]) begin
      pairs_same++;
    end
    if (first && hist_took[0] && hist_last[0] && hist_regular[0] && regular &&
        g.bin.ctx[0] == hist_ctx[0][0]) begin
      if (dec_end_seen) begin
        boundary_decision_same_ctx++;
      end else begin
        boundary_same_ctx++;
      end
    end
    for (int d = 0; d < 2; d++) begin
      if (regular && hist_took[d] && hist_regular[d] && hist_cand[d] == cand_id &&
          (g.bin.ctx[0] == hist_ctx[d][0] || g.bin.ctx[0] == hist_ctx[d][1] ||
           (g.bin.count == 2 && (g.bin.ctx[1] == hist_ctx[d][0] || g.bin.ctx[1] == hist_ctx[d][1]))))
          begin
        if (d == 0) begin
          forwards_near++;
        end else begin
          forwards_far++;
        end
      end
    end
    dec_end_seen = 1'b0;
  endtask

  task automatic shift_history(input bit took, input slp_rdo_group_t g);
    hist_took[1] = hist_took[0];
    hist_regular[1] = hist_regular[0];
    hist_last[1] = hist_last[0];
    hist_cand[1] = hist_cand[0];
    hist_ctx[1] = hist_ctx[0];
    hist_took[0] = took;
    hist_regular[0] = g.has_bins && (g.bin.kind == BinRegular);
    hist_last[0] = g.last;
    hist_cand[0] = cand_id;
    hist_ctx[0][0] = g.bin.ctx[0];
    hist_ctx[0][1] = (g.bin.count == 2) ? g.bin.ctx[1] : g.bin.ctx[0];
  endtask

  task automatic cycle();
    int taken_before;
    drive_idle();
    check_cycle();
    taken_before = groups_taken;
    port_step();
    shift_history(groups_taken != taken_before, group);
    pick_step();
    @(negedge clk);
  endtask

  task automatic run_until_quiet();
    int wait_cycles;
    wait_cycles = 0;
    while (plan.size() > 0 || marks.size() > 0 || writes.size() > 0 || !cost_idle) begin
      cycle();
      wait_cycles++;
      if (wait_cycles > 200000) begin
        fail("stream did not drain");
        return;
      end
    end
  endtask

  // base set loads through the memory unit's beat port
  task automatic load_base(input bit directed);
    logic [StateW-1:0] states[NumCtx];
    for (int e = 0; e < NumCtx; e++) begin
      if (directed && e < DirectedStates) begin
        states[e] = {1'(e / NumPState), 6'(e % NumPState)};
      end else begin
        states[e] = StateW'($urandom);
      end
    end
    for (int b = 0; b < SetBeats; b++) begin
      while ($urandom_range(3) == 0) begin
        drive_idle();
        check_cycle();
        @(negedge clk);
      end
      drive_idle();
      check_cycle();
      base_wr_valid = 1'b1;
      base_wr.index = SetBeatW'(b);
      for (int i = 0; i < StatesPerBeat; i++) begin
        base_wr.states[i] = states[StatesPerBeat*b+i];
        m_base[StatesPerBeat*b+i] = states[StatesPerBeat*b+i];
      end
      @(negedge clk);
    end
    base_known = 1'b1;
    base_loads++;
  endtask

  // loads the model's image; drop names a beat left out, or -1
  task automatic load_tables(input bit ok, input int drop);
    int build_cycles;
    drive_idle();
    check_cycle();
    tbl_start = 1'b1;
    @(negedge clk);
    for (int index = RdoTableFirstBeat; index <= RdoTableLastBeat; index++) begin
      while ($urandom_range(3) == 0) begin
        drive_idle();
        check_cycle();
        if (!tbl_busy) begin
          fail("table load not busy while beats arrive");
        end
        @(negedge clk);
      end
      drive_idle();
      check_cycle();
      if (index != drop) begin
        tbl_beat_valid = 1'b1;
        tbl_beat = image_beat(index);
      end
      if (index == RdoTableLastBeat && $urandom_range(1) == 0) begin
        tbl_end = 1'b1;
        tbl_ok  = ok;
        @(negedge clk);
        continue;
      end
      @(negedge clk);
      if (index == RdoTableLastBeat) begin
        drive_idle();
        check_cycle();
        tbl_end = 1'b1;
        tbl_ok  = ok;
        @(negedge clk);
      end
    end
    build_cycles = 0;
    drive_idle();
    check_cycle();
    while (tbl_busy && build_cycles < 1000) begin
      if (tables_valid) begin
        fail("tables valid while busy");
      end
      @(negedge clk);
      drive_idle();
      check_cycle();
      build_cycles++;
    end
    m_tables_valid = ok && (drop < 0);
    if (tables_valid !== m_tables_valid) begin
      fail($sformatf("tables valid %b after a load, model %b", tables_valid, m_tables_valid));
    end
    if (m_tables_valid && build_cycles < 2 * NumPState) begin
      fail($sformatf("rows built in %0d cycles", build_cycles));
    end
    if (m_tables_valid) begin
      table_loads++;
    end else begin
      failed_loads++;
    end
  endtask

  task automatic model_reset();
    plan.delete();
    marks.delete();
    writes.delete();
    for (int o = 0; o < NumOverlays; o++) begin
      m_claimed[o] = 1'b0;
      for (int e = 0; e < NumCtx; e++) begin
        m_valid[o][e] = 1'b0;
      end
    end
    m_tables_valid = 1'b0;
    presenting = 1'b0;
    next_claimed = 1'b0;
    cur_overlay = 0;
    open_candidate = 1'b0;
    outstanding = 0;
    waiting_commits = 0;
    have_best = 1'b0;
    hist_took[0] = 1'b0;
    hist_took[1] = 1'b0;
    dec_end_seen = 1'b0;
    base_known = 1'b0;
    bins_regular = 0;
    bins_bypass = 0;
    bins_terminate = 0;
    model_regular = 0;
    model_bypass = 0;
    model_terminate = 0;
  endtask

  // reset in mid-stream; the first cycle after it claims, presents an empty candidate and starts
  // a table load
  task automatic reset_pulse();
    drive_idle();
    rst_n = 1'b0;
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      if (group_ready !== 1'b0 || rate_valid !== 1'b0 || claimed !== '0 || wr[0].valid !== 1'b0 ||
          wr[1].valid !== 1'b0) begin
        fail("outputs active in reset");
      end
    end
    rst_n = 1'b1;
    resets++;
    model_reset();
    plan_group(empty_group(), 1'b1, 1'b1, 1'b1);
    plan_dec_end(1'b0);
    drive_idle();
    check_cycle();
    if (group_ready !== 1'b0) begin
      fail("group taken in the first cycle after reset");
    end
    port_step();
    tbl_start = 1'b1;
    @(negedge clk);
    drive_idle();
    while (plan.size() > 0) begin
      cycle();
    end
    run_until_quiet();
    new_image(1'b0);
    load_tables(1'b1, -1);
    load_base(1'b0);
  endtask

  // every state and outcome from the base, then chained pairs of every state
  task automatic directed_states();
    slp_rdo_group_t g;
    for (int value = 0; value < 2; value++) begin
      for (int e = 0; e < DirectedStates; e++) begin
        g = '0;
        g.has_bins = 1'b1;
        g.bin.kind = BinRegular;
        g.bin.count = 5'd1;
        g.bin.ctx[0] = CtxW'(e);
        g.bin.value = 16'(value);
        plan_group(g, e == 0, e == DirectedStates - 1, 1'b0);
      end
    end
    for (int pattern = 0; pattern < 4; pattern++) begin
      for (int e = 0; e < DirectedStates; e++) begin
        g = '0;
        g.has_bins = 1'b1;
        g.bin.kind = BinRegular;
        g.bin.count = 5'd2;
        g.bin.ctx[0] = CtxW'(e);
        g.bin.ctx[1] = CtxW'(e);
        g.bin.value = 16'(pattern);
        plan_group(g, e == 0, e == DirectedStates - 1, 1'b0);
      end
    end
    plan_dec_end(1'b0);
    run_until_quiet();
  endtask

  // a one-group candidate and then a candidate on the same context, inside a decision and
  // across a decision that does not commit; each round starts with every overlay free, so
  // the second candidate follows in the next cycle
  task automatic directed_boundary();
    slp_rdo_group_t g;
    logic [CtxW-1:0] pool[4];
    for (int i = 0; i < 4; i++) begin
      pool[i] = CtxW'(10 + i);
    end
    for (int round = 0; round < 20; round++) begin
      g = '0;
      g.has_bins = 1'b1;
      g.bin.kind = BinRegular;
      g.bin.count = 5'(1 + round % 2);
      g.bin.ctx[0] = CtxW'(10);
      g.bin.ctx[1] = CtxW'((round % 4 == 1) ? 10 : 11);
      g.bin.value = 16'($urandom);
      plan_group(g, 1'b1, 1'b1, 1'b1);
      if (round % 2 == 1) begin
        plan_dec_end(1'b0);
      end
      g.bin.value = 16'($urandom);
      plan_group(g, 1'b1, 1'b0, 1'b1);
      plan_group(random_group(pool), 1'b0, 1'b1, 1'b1);
      plan_dec_end(round % 3 == 0);
      run_until_quiet();
    end
  endtask

  // long candidates at the saturation bound: 32768 pairs at the largest cost, then bypass bins
  task automatic directed_saturation();
    slp_rdo_group_t g;
    int extra[3] = '{15, 16, 0};
    new_image(1'b1);
    load_tables(1'b1, -1);
    for (int round = 0; round < 3; round++) begin
      int pairs = (round == 2) ? 32770 : 32768;
      for (int i = 0; i < pairs; i++) begin
        g = '0;
        g.has_bins = 1'b1;
        g.bin.kind = BinRegular;
        g.bin.count = 5'd2;
        g.bin.ctx[0] = CtxW'($urandom_range(NumCtx - 1));
        g.bin.ctx[1] = ($urandom_range(1) == 0) ? g.bin.ctx[0] : CtxW'($urandom_range(NumCtx - 1));
        g.bin.value = 16'($urandom);
        plan_group(g, i == 0, (i == pairs - 1) && (extra[round] == 0), 1'b1);
      end
      if (extra[round] != 0) begin
        g = '0;
        g.has_bins = 1'b1;
        g.bin.kind = BinBypass;
        g.bin.count = 5'(extra[round]);
        plan_group(g, 1'b0, 1'b1, 1'b1);
      end
      plan_dec_end(1'b0);
    end
    run_until_quiet();
  endtask

  task automatic check_bins();
    if (bins_regular != model_regular || bins_bypass != model_bypass ||
        bins_terminate != model_terminate) begin
      fail($sformatf("bins %0d %0d %0d, model %0d %0d %0d", bins_regular, bins_bypass,
                     bins_terminate, model_regular, model_bypass, model_terminate));
    end
  endtask

  task automatic set_phase(input int phase);
    case (phase % 4)
      0: begin
        gap_pct = 0;
        ready_pct = 100;
      end
      1: begin
        gap_pct = 30;
        ready_pct = 60;
      end
      2: begin
        gap_pct = 5;
        ready_pct = 15;
      end
      default: begin
        gap_pct = 50;
        ready_pct = 90;
      end
    endcase
  endtask

  initial begin
    int reset_at[2];
    bit all_seen;
    void'($urandom(Seed));
    errors = 0;
    base_check_beat = 0;
    invalid_pct = 10;
    set_phase(0);
    drive_idle();
    base_rd_index = '0;
    model_reset();
    cand_id = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // loads that must leave the tables invalid, then a good one
    new_image(1'b0);
    load_tables(1'b0, -1);
    load_tables(1'b1, $urandom_range(RdoTableLastBeat, RdoTableFirstBeat));
    load_tables(1'b1, -1);
    load_base(1'b1);

    directed_states();
    all_seen = 1'b1;
    for (int m = 0; m < 2; m++) begin
      for (int s = 0; s < NumPState; s++) begin
        for (int o = 0; o < 2; o++) begin
          all_seen &= state_seen[m][s][o];
        end
      end
    end
    if (!all_seen) begin
      fail("a state and outcome was never costed");
    end
    set_phase(2);
    directed_boundary();
    set_phase(0);
    directed_boundary();
    check_bins();

    reset_at[0] = $urandom_range(RandomDecisions / 3, 10);
    reset_at[1] = $urandom_range(RandomDecisions - 10, RandomDecisions / 2);
    new_image(1'b0);
    load_tables(1'b1, -1);
    for (int d = 0; d < RandomDecisions; d++) begin
      if (d % 50 == 0) begin
        set_phase(d / 50);
      end
      plan_random_decision();
      if (d == reset_at[0] || d == reset_at[1]) begin
        for (int i = $urandom_range(40, 1); i > 0 && plan.size() > 0; i--) begin
          cycle();
        end
        reset_pulse();
        continue;
      end
      while (plan.size() > 4) begin
        cycle();
      end
      if (d % 200 == 199) begin
        run_until_quiet();
        check_bins();
        if ($urandom_range(1) == 0) begin
          new_image(1'b0);
          load_tables(1'b1, -1);
        end
        load_base(1'b0);
      end
    end
    run_until_quiet();
    check_bins();

    set_phase(0);
    directed_saturation();
    check_bins();

    $display("rdo_cost: %0d rates, %0d writes, %0d base beats checked, %0d groups taken",
             rates_checked, writes_checked, beats_checked, groups_taken);
    $display("rdo_cost: %0d same-context pairs, %0d forwards at one cycle, %0d at two",
             pairs_same, forwards_near, forwards_far);
    $display("rdo_cost: %0d candidate boundaries on one context, %0d across a decision",
             boundary_same_ctx, boundary_decision_same_ctx);
    $display("rdo_cost: %0d merges, %0d resets, %0d table loads, %0d refused, %0d base loads",
             merges, resets, table_loads, failed_loads, base_loads);
    $display("rdo_cost: %0d saturated rates, %0d cycles with a group held, %0d with a rate held",
             saturated_rates, stall_cycles, rate_held_cycles);
    $display("rdo_cost: %0d idle cycles", idle_cycles);
    if (boundary_same_ctx < 10 || boundary_decision_same_ctx < 10 || forwards_near < 100 ||
        forwards_far < 100 || pairs_same < 1000 || merges < 100 || resets < 2 ||
        failed_loads < 2 || saturated_rates < 2 || rate_held_cycles < 1000) begin
      fail("stimulus missed a case");
    end
    if (errors == 0) begin
      $display("PASS tb_rdo_cost");
    end else begin
      $display("FAIL tb_rdo_cost: %0d errors", errors);
      $error("tb_rdo_cost failed");
    end
    $finish;
  end

  // no progress for too long
  int quiet_cycles;

  always @(posedge clk) begin
    if (group_valid && group_ready || rate_valid && rate_ready || !rst_n) begin
      quiet_cycles <= 0;
    end else if (plan.size() > 0 || marks.size() > 0) begin
      quiet_cycles <= quiet_cycles + 1;
      if (quiet_cycles == StallLimit) begin
        $display("FAIL tb_rdo_cost: no progress for %0d cycles", StallLimit);
        $error("tb_rdo_cost hung");
        $finish;
      end
    end
  end

endmodule
