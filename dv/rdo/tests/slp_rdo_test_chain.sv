module slp_rdo_test_chain;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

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
      "rdo_chain_hevc": chain(StdHevc, 24);
      "rdo_chain_avc": chain(StdAvc, 24);
      "rdo_partition": partition(4);
      "rdo_wavefront": wavefront(4, 5);
      default: found = 0;
    endcase
  endtask

  // the encoder model's states after coding the winners' bins from a starting set
  function automatic slp_bank_t encoded(slp_std_e standard, slp_bank_t start, bit sign_hiding,
                                        bit field, slp_rdo_cand winners[$]);
    slp_model coder_model;
    slp_job job;
    slp_result res;
    byte unsigned bytes[$];
    coder_model = new();
    set_image_bytes(start, bytes);
    coder_model.preload_set(RdoSetBase, bytes);
    job = new(standard, 0, 0, 5);
    job.init_saved = 1;
    job.init_addr = RdoSetBase;
    job.sign_hiding = sign_hiding;
    job.field_pic = field;
    job.add_begin();
    foreach (winners[w])
    foreach (winners[w].job.items[i]) job.add(winners[w].job.items[i].req, winners[w].job.items[i].blk);
    job.add_terminate(TermMustEnd, 1);
    res = coder_model.encode(job);
    if (!res.ok()) fail($sformatf("encoder model fails on the winners: %s", res.err.name()));
    return res.ctx_final;
  endfunction

  // One committed decision of count candidates. H.264 candidates are macroblocks of one row,
  // whose left flags come from the winner before them, so the encoder model sees the same
  // neighbors through its own line of macroblocks.
  task automatic committed(input slp_std_e standard, input int unsigned count, input bit sign_hiding,
                           input bit field, input int unsigned init_type,
                           ref slp_rdo_cand winners[$]);
    slp_rdo_cand cands[$];
    slp_rdo_item list[$];
    slp_unit_t unit;
    logic [NbrFlagsW-1:0] left;
    int unsigned column;
    column = winners.size();
    left = (column == 0) ? '0 : avc_nbr_flags(winners[$].unit, winners[$].blocks, 1);
    for (int unsigned i = 0; i < count; i++) begin
      if (standard == StdHevc) begin
        cands.push_back(tb_rdo.u_env.stim.hevc_candidate(sign_hiding));
      end else begin
        unit = tb_rdo.u_env.stim.avc_unit(init_type);
        unit.mb_x = 9'(column % 512);
        unit.left_avail = column != 0;
        unit.above_avail = 0;
        cands.push_back(tb_rdo.u_env.stim.avc_candidate(unit, '0, left, field, init_type));
      end
    end
    decision_items(tb_rdo.u_env.host.take_tag(), tb_rdo.u_env.stim.gen.range(1, 1 << 16), 1, cands,
                   list);
    tb_rdo.u_env.host.send(list);
    if (tb_rdo.u_env.model.best_index >= 0 && tb_rdo.u_env.model.expected[$].committed)
      winners.push_back(cands[tb_rdo.u_env.model.best_index]);
  endtask

  // chains of committed decisions, the base read back through saves along the way
  task automatic chain(slp_std_e standard, int unsigned decisions);
    slp_rdo_cand winners[$];
    slp_bank_t start;
    longint unsigned addr;
    bit sign_hiding;
    bit field;
    int unsigned init_type;
    int unsigned qp;
    tb_rdo.u_env.host.load_tables();
    tb_rdo.u_env.stim.terminate_one_pct = 30;
    for (int unsigned round = 0; round < 2; round++) begin
      sign_hiding = standard == StdHevc && round == 1;
      field = standard == StdAvc && round == 1;
      init_type = tb_rdo.u_env.stim.gen.range(0, standard == StdAvc ? 3 : 2);
      qp = tb_rdo.u_env.stim.gen.range(0, QpMax);
      tb_rdo.u_env.host.setup_init(standard, init_type, qp, sign_hiding, field);
      start = init_bank(standard, init_type, qp);
      winners.delete();
      for (int unsigned d = 0; d < decisions; d++) begin
        committed(standard, tb_rdo.u_env.stim.gen.range(1, 4), sign_hiding, field, init_type,
                  winners);
        if (d % 8 == 7 || d + 1 == decisions) begin
          addr = tb_rdo.u_env.host.take_set();
          tb_rdo.u_env.host.save(addr);
          tb_rdo.u_env.host.drain();
          tb_rdo.u_env.host.check_set(addr, encoded(standard, start, sign_hiding, field, winners),
                                      $sformatf("chain round %0d after decision %0d", round, d));
        end
      end
      check(winners.size() == decisions, $sformatf("%0d of %0d decisions committed",
                                                   winners.size(), decisions));
    end
    tb_rdo.u_env.host.check_registers("chain");
  endtask

  // RD2: a 32x32 CU unsplit against four 16x16 CUs through saves and loads
  task automatic partition(int unsigned rounds);
    slp_rdo_cand unsplit[$];
    slp_rdo_cand split[$];
    slp_rdo_cand chosen[$];
    slp_rdo_cand cands[$];
    slp_rdo_cand cand;
    slp_rdo_item list[$];
    slp_bank_t start;
    longint unsigned at_split;
    longint unsigned after_unsplit;
    longint unsigned after_split;
    longint unsigned after_choice;
    longint unsigned unsplit_cost;
    longint unsigned split_cost;
    slp_gen gen;
    tb_rdo.u_env.host.load_tables();
    gen = tb_rdo.u_env.stim.gen;
    for (int unsigned round = 0; round < rounds; round++) begin
      tb_rdo.u_env.host.setup_init(StdHevc, round % 3, 22 + round, 1, 0);
      start = init_bank(StdHevc, round % 3, 22 + round);
      chosen.delete();
      committed(StdHevc, 2, 1, 0, 0, chosen);
      start = encoded(StdHevc, start, 1, 0, chosen);
      at_split = tb_rdo.u_env.host.take_set();
      tb_rdo.u_env.host.save(at_split);

      // unsplit: one decision among 32x32 candidates
      unsplit.delete();
      cands.delete();
      for (int unsigned i = 0; i < 3; i++) begin
        cand = new(StdHevc);
        cand.distortion = gen.below(1 << 18);
        cand.regular(HevcSplitCu + gen.below(3), 0);
        cand.block(gen.hevc_block(5, 0, 0, 0, 1, 22, i));
        cands.push_back(cand);
      end
      list.delete();
      decision_items(tb_rdo.u_env.host.take_tag(), 1 << 10, 1, cands, list);
      tb_rdo.u_env.host.send(list);
      unsplit.push_back(cands[tb_rdo.u_env.model.best_index]);
      unsplit_cost = tb_rdo.u_env.model.best_cost;
      after_unsplit = tb_rdo.u_env.host.take_set();
      tb_rdo.u_env.host.save(after_unsplit);

      // split: back to the set at the split point, four children
      tb_rdo.u_env.host.setup_saved(StdHevc, at_split, 1);
      split.delete();
      split_cost = 0;
      for (int unsigned child = 0; child < 4; child++) begin
        cands.delete();
        for (int unsigned i = 0; i < 2; i++) begin
          cand = new(StdHevc);
          cand.distortion = gen.below(1 << 16);
          if (child == 0) cand.regular(HevcSplitCu + gen.below(3), 1);
          cand.block(gen.hevc_block(4, 0, 0, 0, 1, 22, i));
          cands.push_back(cand);
        end
        list.delete();
        decision_items(tb_rdo.u_env.host.take_tag(), 1 << 10, 1, cands, list);
        tb_rdo.u_env.host.send(list);
        split.push_back(cands[tb_rdo.u_env.model.best_index]);
        split_cost += tb_rdo.u_env.model.best_cost;
      end
      after_split = tb_rdo.u_env.host.take_set();
      tb_rdo.u_env.host.save(after_split);

      // the cheaper branch goes on
      if (unsplit_cost <= split_cost) begin
        tb_rdo.u_env.host.setup_saved(StdHevc, after_unsplit, 1);
        chosen = unsplit;
      end else begin
        chosen = split;
      end
      committed(StdHevc, 2, 1, 0, 0, chosen);
      after_choice = tb_rdo.u_env.host.take_set();
      tb_rdo.u_env.host.save(after_choice);
      tb_rdo.u_env.host.drain();

      tb_rdo.u_env.host.check_set(after_unsplit, encoded(StdHevc, start, 1, 0, unsplit),
                                  $sformatf("round %0d unsplit branch", round));
      tb_rdo.u_env.host.check_set(after_split, encoded(StdHevc, start, 1, 0, split), $sformatf(
                                  "round %0d split branch", round));
      tb_rdo.u_env.host.check_set(after_choice, encoded(StdHevc, start, 1, 0, chosen), $sformatf(
                                  "round %0d after the %s branch", round,
                                  unsplit_cost <= split_cost ? "unsplit" : "split"));
    end
    tb_rdo.u_env.host.check_registers("partition");
  endtask

  // RD5: wavefront rows run by slp_rdo alone; each row starts from the set saved after the
  // second CTU of the row above
  task automatic wavefront(int unsigned rows, int unsigned ctus);
    slp_rdo_cand winners[$];
    slp_rdo_cand head[$];
    slp_bank_t start;
    slp_bank_t row_start[$];
    longint unsigned wpp[$];
    longint unsigned row_end[$];
    slp_rdo_cand row_winners[$][$];
    tb_rdo.u_env.host.load_tables();
    start = init_bank(StdHevc, 1, 30);
    for (int unsigned r = 0; r < rows; r++) begin
      if (r == 0) tb_rdo.u_env.host.setup_init(StdHevc, 1, 30, 0, 0);
      else tb_rdo.u_env.host.setup_saved(StdHevc, wpp[r-1]);
      winners.delete();
      for (int unsigned c = 0; c < ctus; c++) begin
        committed(StdHevc, tb_rdo.u_env.stim.gen.range(1, 3), 0, 0, 0, winners);
        if (c == 1) begin
          wpp.push_back(tb_rdo.u_env.host.take_set());
          tb_rdo.u_env.host.save(wpp[r]);
        end
      end
      row_end.push_back(tb_rdo.u_env.host.take_set());
      tb_rdo.u_env.host.save(row_end[r]);
      row_winners.push_back(winners);
    end
    tb_rdo.u_env.host.drain();

    for (int unsigned r = 0; r < rows; r++) begin
      head.delete();
      head.push_back(row_winners[r][0]);
      head.push_back(row_winners[r][1]);
      tb_rdo.u_env.host.check_set(wpp[r], encoded(StdHevc, start, 0, 0, head), $sformatf(
                                  "row %0d after its second CTU", r));
      tb_rdo.u_env.host.check_set(row_end[r], encoded(StdHevc, start, 0, 0, row_winners[r]),
                                  $sformatf("row %0d end", r));
      start = encoded(StdHevc, start, 0, 0, head);
    end
    tb_rdo.u_env.host.check_registers("wavefront");
  endtask

endmodule

bind tb_rdo slp_rdo_test_chain u_slp_rdo_test_chain ();
