module slp_rdo_test_review;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

  localparam int unsigned AvcPrevIntraMode = 68;
  localparam int unsigned AvcRemIntraMode = 69;

  initial rdo_test_modules++;

  initial begin
    bit found;
    wait (rdo_test_go);
    run(rdo_test_name, found);
    if (found) rdo_test_claims++;
    rdo_test_done++;
  end

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "rdo_commit_hold": commit_hold(24);
      "rdo_avc_own_flags": avc_own_flags(10);
      "rdo_walk_error_next": walk_error_next(12);
      "rdo_load_race": load_race();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_rdo.u_env.stim.gen;
  endfunction

  function automatic int unsigned map_size(slp_std_e standard);
    return (standard == StdAvc) ? slp_model_pkg::AvcNumCtx : HevcNumCtx;
  endfunction

  // the expected result that lies back places before the newest
  function automatic slp_rdo_result_t expected_back(int unsigned back);
    int unsigned n;
    n = tb_rdo.u_env.model.expected.size();
    return tb_rdo.u_env.model.expected[n-1-back];
  endfunction

  function automatic slp_bank_t model_set(longint unsigned addr);
    byte unsigned bytes[$];
    slp_bank_t bank;
    tb_rdo.u_env.model.set_bytes(addr, bytes);
    foreach (bytes[c]) bank[c] = StateW'(bytes[c]);
    return bank;
  endfunction

  task automatic save_and_check(string what);
    longint unsigned addr;
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_env.host.save(addr);
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_set(addr, tb_rdo.u_env.model.base, what);
  endtask

  // commit hold

  // a candidate of one to three regular bins, the first on ctx
  function automatic void bins_on(input int unsigned ctx, input int unsigned extra_limit,
                                  ref slp_rdo_item list[$]);
    list.push_back(slp_rdo_item::cand_begin(gen().below(4000)));
    list.push_back(slp_rdo_item::regular(ctx, gen().chance(50)));
    for (int unsigned k = gen().below(3); k > 0; k--)
    list.push_back(slp_rdo_item::regular(gen().chance(50) ? ctx : gen().below(extra_limit),
                                         gen().chance(60)));
    list.push_back(slp_rdo_item::cand_end());
  endfunction

  function automatic void one_bin(input int unsigned ctx, ref slp_rdo_item list[$]);
    list.push_back(slp_rdo_item::cand_begin(gen().below(4000)));
    list.push_back(slp_rdo_item::regular(ctx, gen().chance(50)));
    list.push_back(slp_rdo_item::cand_end());
  endfunction

  function automatic void empty_decisions(input int unsigned count, input bit any_commit,
                                          ref slp_rdo_item list[$]);
    for (int unsigned e = 0; e < count; e++) begin
      list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), gen().below(1 << 16),
                                             any_commit && gen().chance(50)));
      list.push_back(slp_rdo_item::dec_end());
    end
  endfunction

  function automatic slp_rdo_cand random_cand(slp_std_e standard, bit sign_hiding, bit field,
                                              int unsigned init_type);
    slp_unit_t unit;
    if (standard == StdHevc) return tb_rdo.u_env.stim.hevc_candidate(sign_hiding);
    unit = tb_rdo.u_env.stim.avc_unit(init_type);
    return tb_rdo.u_env.stim.avc_candidate(unit, NbrFlagsW'(gen().next()),
                                           NbrFlagsW'(gen().next()), field, init_type);
  endfunction

  task automatic commit_hold(int unsigned rounds);
    slp_rdo_item list[$];
    slp_rdo_cand cands[$];
    slp_rdo_cand cand;
    slp_std_e standard;
    bit sign_hiding;
    bit field;
    int unsigned init_type;
    int unsigned ctx;
    int unsigned count;
    int unsigned kind;

    req_cfg.gap_pct = 0;
    stretches_off();
    tb_rdo.u_env.host.load_tables();
    for (int unsigned round = 0; round < rounds; round++) begin
      if (round % 6 == 0) begin
        standard = (round % 12 == 0) ? StdHevc : StdAvc;
        sign_hiding = standard == StdHevc;
        field = standard == StdAvc && round % 24 == 6;
        init_type = gen().range(0, standard == StdAvc ? 3 : 2);
        tb_rdo.u_env.host.setup_init(standard, init_type, gen().range(0, QpMax), sign_hiding,
                                     field);
      end
      rsp_cfg.ready_pct = (round < rounds / 2) ? 100 : 60;
      ctx = gen().below(map_size(standard));
      kind = round % 4;
      list.delete();

      case (kind)
        // one-bin candidates around one empty decision
        0: begin
          list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 1 << 12, 1));
          for (int unsigned i = gen().range(1, 3); i > 0; i--) one_bin(ctx, list);
          list.push_back(slp_rdo_item::dec_end());
          empty_decisions(1, 0, list);
          list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 1 << 12,
                                                 gen().chance(50)));
          for (int unsigned i = gen().range(1, 3); i > 0; i--) one_bin(ctx, list);
          list.push_back(slp_rdo_item::dec_end());
        end

        // several empty decisions, some asking to commit
        1: begin
          list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 1 << 10, 1));
          for (int unsigned i = gen().range(1, 3); i > 0; i--) bins_on(ctx, map_size(standard), list);
          list.push_back(slp_rdo_item::dec_end());
          empty_decisions(gen().range(2, 5), 1, list);
          list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 1 << 10, 1));
          for (int unsigned i = gen().range(1, 3); i > 0; i--) bins_on(ctx, map_size(standard), list);
          list.push_back(slp_rdo_item::dec_end());
        end

        // a chain of committing decisions on ctx, each followed by an empty one
        2: begin
          count = gen().range(2, 4);
          for (int unsigned d = 0; d < count; d++) begin
            list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 1 << 11, 1));
            for (int unsigned i = gen().range(1, 2); i > 0; i--) one_bin(ctx, list);
            list.push_back(slp_rdo_item::dec_end());
            empty_decisions(1, 0, list);
          end
          list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 1 << 11, 0));
          for (int unsigned i = gen().range(1, 3); i > 0; i--) bins_on(ctx, map_size(standard), list);
          list.push_back(slp_rdo_item::dec_end());
        end

        // whole candidates with blocks, the first bin of the last decision on ctx
        default: begin
          cands.delete();
          for (int unsigned i = gen().range(1, 3); i > 0; i--) begin
            cand = random_cand(standard, sign_hiding, field, init_type);
            cand.items.push_back(slp_rdo_item::regular(ctx, gen().chance(50)));
            cands.push_back(cand);
          end
          decision_items(tb_rdo.u_env.host.take_tag(), gen().range(1, 1 << 16), 1, cands, list);
          empty_decisions(gen().range(1, 2), 0, list);
          cands.delete();
          for (int unsigned i = gen().range(1, 3); i > 0; i--) begin
            cand = random_cand(standard, sign_hiding, field, init_type);
            cand.items.push_front(slp_rdo_item::regular(ctx, gen().chance(50)));
            cands.push_back(cand);
          end
          decision_items(tb_rdo.u_env.host.take_tag(), gen().range(1, 1 << 16), gen().chance(50),
                         cands, list);
        end
      endcase
      tb_rdo.u_env.host.send(list);

      // every third round runs straight into the next one
      if (round % 3 != 2)
        save_and_check($sformatf("commit hold round %0d kind %0d ctx %0d", round, kind, ctx));
    end
    tb_rdo.u_env.host.drain();
    save_and_check("commit hold end");
    tb_rdo.u_env.host.check_registers("commit hold");
  endtask

  // H.264 decisions block by block inside one macroblock

  task automatic avc_own_flags(int unsigned macroblocks);
    slp_rdo_item list[$];
    slp_block blk;
    slp_unit_t unit;
    logic [NbrFlagsW-1:0] left;
    logic [NbrFlagsW-1:0] above;
    logic [26:0] own;
    logic [15:0] coded;
    logic [15:0] known;
    int unsigned blocks_coded[$];
    int unsigned init_type;
    int unsigned trials;
    int unsigned count;
    int unsigned best;
    int unsigned tag;
    bit field;
    bit commit;
    bit mode_flag;
    slp_rdo_result_t result;

    tb_rdo.u_env.host.load_tables();
    tag = 1;
    for (int unsigned mb = 0; mb < macroblocks; mb++) begin
      if (mb % 3 == 0) begin
        field = mb % 6 == 3;
        init_type = gen().range(0, 3);
        tb_rdo.u_env.host.setup_init(StdAvc, init_type, gen().range(0, QpMax), 0, field);
      end
      unit = '0;
      unit.mb_x = 9'(gen().below(512));
      unit.intra = 1;
      unit.left_avail = (mb % 4 != 1) && gen().chance(75);
      unit.above_avail = (mb % 4 != 2) && gen().chance(75);
      unit.cbp = 6'(gen().below(3) * 16 + ((mb % 4 == 3) ? gen().range(1, 14) : 15));
      left = NbrFlagsW'(gen().next());
      above = NbrFlagsW'(gen().next());
      coded = '0;
      known = '0;

      for (int unsigned b = 0; b < 16; b++) begin
        trials = gen().chance(25) ? 2 : 1;
        for (int unsigned t = 0; t < trials; t++) begin
          commit = t + 1 == trials;

          // blocks not yet committed carry noise, which the walk must not read
          own = (27'(gen().next()) & ~27'(known)) | 27'(coded);
          count = gen().range(2, 4);
          blocks_coded.delete();
          list.delete();
          list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(),
                                                 gen().range(1 << 8, 1 << 14), commit));
          for (int unsigned i = 0; i < count; i++) begin
            list.push_back(slp_rdo_item::cand_begin(gen().below(20000)));
            list.push_back(slp_rdo_item::unit_item(unit, above, left, own));
            mode_flag = gen().chance(40);
            list.push_back(slp_rdo_item::regular(AvcPrevIntraMode, mode_flag));
            if (!mode_flag)
              for (int unsigned k = 0; k < 3; k++)
              list.push_back(slp_rdo_item::regular(AvcRemIntraMode, gen().chance(50)));
            if (unit.cbp[b/4]) begin
              blk = gen().avc_block(2, b, 0, tag++, field);
              if (i % 2 == 1 && gen().chance(50)) blk.clear();
              slp_rdo_item::block_items(blk, list);
              blocks_coded.push_back(blk.nonzero_count() != 0);
            end else begin
              blocks_coded.push_back(0);
            end
            list.push_back(slp_rdo_item::cand_end());
          end
          list.push_back(slp_rdo_item::dec_end());
          tb_rdo.u_env.host.send(list);

          result = expected_back(0);
          check(result.kind == RdoKindDecision && result.status == RdoCodeOk && result.committed
                == commit, $sformatf("test construction: macroblock %0d block %0d gives %s", mb,
                                     b, rdo_result_image(result)));
          if (commit && unit.cbp[b/4]) begin
            best = result.index;
            coded[b] = blocks_coded[best];
            known[b] = 1;
          end
        end
      end
      save_and_check($sformatf("macroblock %0d cbp %h", mb, unit.cbp));
    end
    tb_rdo.u_env.host.check_registers("own flags");
  endtask

  // walk errors late in a candidate's last block

  // Dense blocks that list several sub-blocks; the DC sub-block is always listed and is the
  // last one in the records.
  function automatic slp_block hevc_dense(int unsigned log2_size, int unsigned scan_idx,
                                          int unsigned tag);
    slp_block blk;
    blk = gen().hevc_block(log2_size, 0, scan_idx, 0, 1, 4, tag);
    if (blk.get(0, 0) == 0) blk.set(0, 0, gen().chance(50) ? 2 : -2);
    hevc_apply_sign_hiding(blk);
    return blk;
  endfunction

  // the DC sub-block full, its hidden sign then flipped
  function automatic slp_block hevc_parity_error(int unsigned log2_size, int unsigned scan_idx,
                                                 int unsigned tag);
    slp_block blk;
    blk = gen().hevc_block(log2_size, 0, scan_idx, 0, 1, 4, tag);
    for (int unsigned y = 0; y < 4; y++)
    for (int unsigned x = 0; x < 4; x++) blk.set(x, y, (gen().chance(50) ? 1 : -1) * int'(gen().range(1, 3)));
    hevc_apply_sign_hiding(blk);
    blk.set(0, 0, -blk.get(0, 0));
    return blk;
  endfunction

  // a block's items with the beats of its last listed sub-block cleared
  function automatic void empty_last(input slp_block blk, ref slp_rdo_item list[$]);
    slp_beat_t beats[$];
    blk.records(beats);
    beats[beats.size()-1] = '0;
    beats[beats.size()-2] = '0;
    list.push_back(slp_rdo_item::residual(blk.resid()));
    foreach (beats[b]) list.push_back(slp_rdo_item::record_beat(beats[b]));
  endfunction

  function automatic slp_unit_t coded_unit();
    slp_unit_t unit;
    unit = '0;
    unit.intra = 1;
    unit.left_avail = gen().chance(50);
    unit.above_avail = gen().chance(50);
    unit.cbp = 6'h2F;
    return unit;
  endfunction

  task automatic walk_error_next(int unsigned rounds);
    slp_rdo_item list[$];
    slp_rdo_cand cand;
    slp_block blk;
    slp_std_e standard;
    slp_rdo_code_e want;
    slp_rdo_result_t result;
    int unsigned log2_size;
    int unsigned scan_idx;
    int unsigned earlier;
    int unsigned later;
    int unsigned tag;
    bit parity;

    req_cfg.gap_pct = 0;
    tb_rdo.u_env.host.load_tables();
    tag = 100;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      standard = (pass == 0) ? StdHevc : StdAvc;
      tb_rdo.u_env.host.setup_init(standard, (standard == StdHevc) ? 1 : 0, gen().range(20, 36),
                                   standard == StdHevc, 0);
      for (int unsigned round = 0; round < rounds; round++) begin
        parity = standard == StdHevc && round % 2 == 1;
        want = parity ? RdoCodeSignParity : RdoCodeRecordEmpty;
        log2_size = (standard == StdHevc) ? gen().range(3, 5) : 2;
        scan_idx = (log2_size == 3) ? gen().below(3) : 0;
        earlier = gen().below(3);
        later = gen().below(2);
        list.delete();
        list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), gen().range(1, 1 << 14),
                                               gen().chance(70)));
        for (int unsigned i = 0; i < earlier; i++) begin
          cand = random_cand(standard, 1, 0, 0);
          cand.framed(list);
        end

        // candidate k, its error in the last sub-block of its last block
        list.push_back(slp_rdo_item::cand_begin(gen().below(5000)));
        if (standard == StdAvc) list.push_back(slp_rdo_item::unit_item(coded_unit(), '0, '0));
        list.push_back(slp_rdo_item::regular(gen().below(40), gen().chance(50)));
        if (gen().chance(50)) begin
          if (standard == StdHevc) blk = hevc_dense(log2_size, scan_idx, tag++);
          else blk = gen().avc_block(2, 0, 0, tag++);
          slp_rdo_item::block_items(blk, list);
        end
        if (standard == StdHevc) begin
          list.push_back(slp_rdo_item::regular(HevcCbfLuma, 1));
          if (parity) begin
            slp_rdo_item::block_items(hevc_parity_error(log2_size, scan_idx, tag++), list);
          end else begin
            empty_last(hevc_dense(log2_size, scan_idx, tag++), list);
          end
        end else begin
          blk = gen().avc_block(2, gen().range(1, 15), 0, tag++);
          if (blk.nonzero_count() == 0) blk.coef[avc_slot(2, 0, 0)] = 1;
          empty_last(blk, list);
        end
        list.push_back(slp_rdo_item::cand_end());

        // candidate k+1 opens with a block of the same size
        list.push_back(slp_rdo_item::cand_begin(gen().below(5000)));
        if (standard == StdHevc) begin
          slp_rdo_item::block_items(hevc_dense(log2_size, scan_idx, tag++), list);
        end else begin
          list.push_back(slp_rdo_item::unit_item(coded_unit(), NbrFlagsW'(gen().next()),
                                                 NbrFlagsW'(gen().next())));
          blk = gen().avc_block(2, gen().below(16), 0, tag++);
          slp_rdo_item::block_items(blk, list);
          slp_rdo_item::block_items(gen().avc_block(2, gen().below(16), 0, tag++), list);
        end
        list.push_back(slp_rdo_item::regular(gen().below(40), gen().chance(50)));
        list.push_back(slp_rdo_item::cand_end());

        for (int unsigned i = 0; i < later; i++) begin
          cand = random_cand(standard, 1, 0, 0);
          cand.framed(list);
        end
        list.push_back(slp_rdo_item::dec_end());
        tb_rdo.u_env.host.send(list);

        result = expected_back(later + 2);
        check(result.kind == RdoKindCandidate && result.status == want, $sformatf(
              "test construction: round %0d candidate %0d gives %s, expected %s", round, earlier,
              rdo_result_image(result), want.name()));
        result = expected_back(later + 1);
        check(result.kind == RdoKindCandidate && result.status == RdoCodeOk, $sformatf(
              "test construction: round %0d candidate %0d gives %s", round, earlier + 1,
              rdo_result_image(result)));
        if (round % 4 == 3)
          save_and_check($sformatf("walk error %s round %0d", standard.name(), round));
      end
    end
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("walk error");
  endtask

  // table load against request items

  longint unsigned load_write_cycle = 0;
  longint unsigned race_take_cycle = 0;
  bit race_watch = 0;

  always @(posedge tb_rdo.clk_i) begin
    if (tb_rdo.psel && tb_rdo.penable && tb_rdo.pready && tb_rdo.pwrite && tb_rdo.paddr ==
        RdoRegCtrl && tb_rdo.pwdata[RdoCtrlTableLoad])
      load_write_cycle <= cycle;
    if (race_watch && tb_rdo.req_valid && tb_rdo.req_ready) begin
      race_take_cycle <= cycle;
      race_watch <= 0;
    end
  end

  task automatic load_command();
    tb_rdo.u_env.host.reg_write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
  endtask

  task automatic clear_table_events();
    tb_rdo.u_env.host.reg_write(RdoRegIrqStatus, (32'(1) << RdoIrqTableDone) |
                                (32'(1) << RdoIrqTableError) | (32'(1) << RdoIrqError));
    tb_rdo.u_env.host.reg_write(RdoRegFirstError, 32'(1) << RdoFirstErrorValid);
    tb_rdo.u_env.model.irq_table_done = 0;
    tb_rdo.u_env.model.irq_table_error = 0;
    tb_rdo.u_env.model.irq_error = 0;
    tb_rdo.u_env.model.first_valid = 0;
  endtask

  task automatic expect_rejected(string what);
    logic [ApbDataW-1:0] value;
    tb_rdo.u_env.host.cycles(20);
    tb_rdo.u_env.host.reg_read(RdoRegIrqStatus, value);
    check(value[RdoIrqTableError] && !value[RdoIrqTableDone], $sformatf(
          "%s: IRQ_STATUS %h, expected TABLE_ERROR and no TABLE_DONE", what, value));
    tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
    check(value[RdoStatusTablesValid] && !value[RdoStatusTableLoading], $sformatf(
          "%s: STATUS %h, expected the tables valid and no load", what, value));
    tb_rdo.u_env.host.reg_read(RdoRegFirstError, value);
    check(value[RdoFirstErrorValid] && value[7:0] == 8'(RdoErrTableLoad), $sformatf(
          "%s: FIRST_ERROR %h, expected code %0d", what, value, RdoErrTableLoad));
  endtask

  // The first item of list is released so that it is taken in the cycle of the CTRL write
  // (lead 0) or one cycle before it (lead 1); the rest waits until the checks are done.
  task automatic race(input slp_rdo_item list[$], input int unsigned lead, input string what);
    logic [ApbDataW-1:0] value;

    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.cycles(20);
    tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
    check(!value[RdoStatusBusy] && value[RdoStatusTablesValid], $sformatf(
          "%s: STATUS %h before the race", what, value));
    clear_table_events();

    channel_hold[StretchReq] = 1;
    tb_rdo.u_env.model.table_load_rejected();
    tb_rdo.u_env.host.send(list);
    tb_rdo.u_env.host.cycles(4);
    race_watch = 1;

    // The APB setup phase starts at this edge, so the access phase is the next cycle.
    @(posedge tb_rdo.clk_i);
    if (lead == 1) begin
      @(negedge tb_rdo.clk_i);
      channel_hold[StretchReq] = 0;
      @(posedge tb_rdo.clk_i);
      fork
        load_command();
      join_none
    end else begin
      fork
        load_command();
      join_none
      @(negedge tb_rdo.clk_i);
      channel_hold[StretchReq] = 0;
    end
    @(negedge tb_rdo.clk_i);
    channel_hold[StretchReq] = 1;
    tb_rdo.u_env.host.cycles(4);
    wait fork;

    check(!race_watch && race_take_cycle + lead == load_write_cycle, $sformatf(
          "%s: item taken in cycle %0d (pending %0d), CTRL written in cycle %0d, lead %0d", what,
          race_take_cycle, race_watch, load_write_cycle, lead));
    race_watch = 0;
    expect_rejected(what);
    channel_hold[StretchReq] = 0;
    tb_rdo.u_env.host.drain();
  endtask

  function automatic void clean_decision(slp_std_e standard, ref slp_rdo_item list[$]);
    slp_rdo_cand cands[$];
    tb_rdo.u_env.host.random_decision(standard, gen().range(2, 3), 1, standard == StdHevc, 0, 1,
                                      cands, list);
  endfunction

  task automatic load_race();
    slp_rdo_item list[$];
    slp_rdo_item item;
    slp_std_e standard;
    longint unsigned addr;
    logic [ApbDataW-1:0] value;

    req_cfg.gap_pct = 0;
    stretches_off();
    tb_rdo.u_env.host.load_tables();
    for (int unsigned pass = 0; pass < 2; pass++) begin
      standard = (pass == 0) ? StdHevc : StdAvc;
      for (int unsigned lead = 0; lead < 2; lead++) begin
        // setup from the initial states, then a decision
        list.delete();
        list.push_back(slp_rdo_item::setup(standard, 1, gen().range(0, QpMax), RdoSrcInit, 0,
                                           standard == StdHevc));
        clean_decision(standard, list);
        race(list, lead, $sformatf("%s setup, lead %0d", standard.name(), lead));

        // setup that keeps the base
        list.delete();
        list.push_back(slp_rdo_item::setup(standard, 1, 0, RdoSrcKeep, 0, standard == StdHevc));
        clean_decision(standard, list);
        race(list, lead, $sformatf("%s keep setup, lead %0d", standard.name(), lead));

        // save, read back
        addr = tb_rdo.u_env.host.take_set();
        list.delete();
        list.push_back(slp_rdo_item::save(addr));
        clean_decision(standard, list);
        race(list, lead, $sformatf("%s save, lead %0d", standard.name(), lead));
        tb_rdo.u_env.host.check_set(addr, model_set(addr), "raced save");

        // decision begin
        list.delete();
        clean_decision(standard, list);
        race(list, lead, $sformatf("%s decision begin, lead %0d", standard.name(), lead));
      end

      // stray items outside a decision, in the cycle of the write
      list.delete();
      list.push_back(slp_rdo_item::regular(gen().below(40), 1));
      clean_decision(standard, list);
      race(list, 0, $sformatf("%s stray regular bin", standard.name()));
      list.delete();
      item = new(13);
      list.push_back(item);
      clean_decision(standard, list);
      race(list, 0, $sformatf("%s op 13", standard.name()));
    end

    // a load while a decision is open, with and without an open candidate
    for (int unsigned k = 0; k < 2; k++) begin
      list.delete();
      clean_decision(StdAvc, list);
      clear_table_events();
      channel_hold[StretchReq] = 0;
      tb_rdo.u_env.host.send(list[0:k]);
      while (tb_rdo.u_req.queue.size() != 0 || tb_rdo.req_valid) tb_rdo.u_env.host.cycles(1);
      tb_rdo.u_env.host.cycles(40);
      tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
      check(value[RdoStatusBusy], $sformatf("STATUS %h with a decision open", value));
      load_command();
      tb_rdo.u_env.model.table_load_rejected();
      expect_rejected($sformatf("load with a decision open, %0d items", k + 1));
      tb_rdo.u_env.host.send(list[k+1:$]);
      tb_rdo.u_env.host.drain();
    end

    // a load that is accepted once idle, and a decision after it
    clear_table_events();
    tb_rdo.u_env.host.load_tables();
    list.delete();
    list.push_back(slp_rdo_item::setup(StdHevc, 2, 30, RdoSrcInit, 0, 1));
    clean_decision(StdHevc, list);
    tb_rdo.u_env.host.send(list);
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("load race");
  endtask

endmodule

bind tb_rdo slp_rdo_test_review u_slp_rdo_test_review ();
