module slp_rdo_test_func;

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
      "rdo_smoke": smoke();
      "rdo_single_bins": single_bins();
      "rdo_bypass_term": bypass_term();
      "rdo_same_ctx": same_ctx();
      "rdo_rd1": rd1();
      "rdo_random": random_mix(60);
      "rdo_avc_neighbors": avc_neighbors(48);
      "rdo_backpressure": backpressure();
      default: found = 0;
    endcase
  endtask

  // one decision of each standard, a save and the registers
  task automatic smoke();
    slp_rdo_cand cands[$];
    slp_rdo_item list[$];
    longint unsigned addr;
    logic [ApbDataW-1:0] id;
    tb_rdo.u_env.host.reg_read(RdoRegId, id);
    check(id == RdoIdValue, $sformatf("ID reads %h", id));
    tb_rdo.u_env.host.load_tables();
    for (int unsigned s = 0; s < 2; s++) begin
      list.delete();
      if (s == 0) tb_rdo.u_env.host.setup_init(StdHevc, 1, 22, 1, 0);
      else tb_rdo.u_env.host.setup_init(StdAvc, 2, 30, 0, 0);
      tb_rdo.u_env.host.random_decision(s == 0 ? StdHevc : StdAvc, 3, 1, s == 0, 0, 2, cands,
                                        list);
      tb_rdo.u_env.host.send(list);
      addr = tb_rdo.u_env.host.take_set();
      tb_rdo.u_env.host.save(addr);
      tb_rdo.u_env.host.drain();
      tb_rdo.u_env.host.check_set(addr, tb_rdo.u_env.model.base, "smoke");
    end
    tb_rdo.u_env.host.check_registers("smoke");
  endtask

  // every state and outcome as a one-bin candidate; contexts 0 to 127 hold states 0 to 127
  task automatic single_bins();
    slp_bank_t bank;
    slp_rdo_item list[$];
    longint unsigned addr;
    tb_rdo.u_env.host.load_tables();
    bank = '0;
    for (int unsigned c = 0; c < NumCtx; c++) bank[c] = StateW'(c);
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_env.host.put_set(addr, bank);
    for (int unsigned standard = 0; standard < 2; standard++) begin
      tb_rdo.u_env.host.setup_saved(slp_std_e'(standard), addr);
      for (int unsigned value = 0; value < 2; value++) begin
        list.delete();
        list.push_back(slp_rdo_item::dec_begin(2 * standard + value, 24'h0F_FFFF, 0));
        for (int unsigned c = 0; c < 128; c++) begin
          list.push_back(slp_rdo_item::cand_begin(tb_rdo.u_env.stim.gen.below(1 << 20)));
          list.push_back(slp_rdo_item::regular(c, value[0]));
          list.push_back(slp_rdo_item::cand_end());
        end
        list.push_back(slp_rdo_item::dec_end());
        tb_rdo.u_env.host.send(list);
      end
    end
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("single bins");
  endtask

  // bypass counts 1 to 16 and both terminate values, alone and mixed with regular bins
  task automatic bypass_term();
    slp_rdo_item list[$];
    tb_rdo.u_env.host.load_tables();
    for (int unsigned standard = 0; standard < 2; standard++) begin
      tb_rdo.u_env.host.setup_init(slp_std_e'(standard), 1, 27);
      list.delete();
      list.push_back(slp_rdo_item::dec_begin(standard, 256, standard == 1));
      for (int unsigned count = 1; count <= 16; count++) begin
        list.push_back(slp_rdo_item::cand_begin(0));
        list.push_back(slp_rdo_item::bypass(count, tb_rdo.u_env.stim.gen.below(1 << count)));
        list.push_back(slp_rdo_item::cand_end());
      end
      for (int unsigned value = 0; value < 2; value++) begin
        list.push_back(slp_rdo_item::cand_begin(10));
        list.push_back(slp_rdo_item::terminate(value[0]));
        list.push_back(slp_rdo_item::cand_end());
      end
      for (int unsigned i = 0; i < 12; i++) begin
        list.push_back(slp_rdo_item::cand_begin(tb_rdo.u_env.stim.gen.below(5000)));
        for (int unsigned k = tb_rdo.u_env.stim.gen.range(1, 6); k > 0; k--) begin
          case (tb_rdo.u_env.stim.gen.below(3))
            0: list.push_back(slp_rdo_item::bypass(tb_rdo.u_env.stim.gen.range(1, 16),
                                                   tb_rdo.u_env.stim.gen.next()));
            1: list.push_back(slp_rdo_item::terminate(tb_rdo.u_env.stim.gen.chance(50)));
            default:
            list.push_back(slp_rdo_item::regular(tb_rdo.u_env.stim.gen.below(155),
                                                 tb_rdo.u_env.stim.gen.chance(50)));
          endcase
        end
        list.push_back(slp_rdo_item::cand_end());
      end
      list.push_back(slp_rdo_item::dec_end());
      tb_rdo.u_env.host.send(list);
    end
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("bypass and terminate");
  endtask

  // Chained bins on one context: runs of regular items, and dense blocks whose sig and
  // greater1 runs and 32x32 last prefixes share a context, with no gap between items.
  task automatic same_ctx();
    slp_rdo_item list[$];
    slp_rdo_cand cand;
    slp_rdo_cand cands[$];
    slp_gen gen;
    int unsigned ctx;
    req_cfg.gap_pct = 0;
    tb_rdo.u_env.host.load_tables();
    gen = tb_rdo.u_env.stim.gen;
    for (int unsigned round = 0; round < 6; round++) begin
      tb_rdo.u_env.host.setup_init(StdHevc, round % 3, gen.range(0, QpMax), round % 2, 0);
      list.delete();
      list.push_back(slp_rdo_item::dec_begin(round, gen.below(1 << 16), round % 2));
      for (int unsigned i = 0; i < 16; i++) begin
        list.push_back(slp_rdo_item::cand_begin(gen.below(1 << 16)));
        ctx = gen.below(HevcNumCtx);
        for (int unsigned k = gen.range(2, 8); k > 0; k--)
        list.push_back(slp_rdo_item::regular(ctx, gen.chance(70)));
        list.push_back(slp_rdo_item::cand_end());
      end
      list.push_back(slp_rdo_item::dec_end());
      tb_rdo.u_env.host.send(list);

      list.delete();
      cands.delete();
      for (int unsigned i = 0; i < 6; i++) begin
        cand = new(StdHevc);
        cand.distortion = gen.below(1 << 16);
        if (i % 3 == 0) begin
          cand.block(gen.corner_last_final(5, 0, 0, round % 2));
        end else begin
          cand.block(gen.hevc_block(i % 2 ? 3 : 4, 0, gen.below(i % 2 ? 3 : 1), 0, round % 2, 0,
                                    i));
          cand.block(gen.hevc_block(2, 1, gen.below(3), 0, round % 2, 0, i));
        end
        cands.push_back(cand);
      end
      decision_items(100 + round, gen.below(1 << 16), 1, cands, list);
      tb_rdo.u_env.host.send(list);
    end
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("same context");
  endtask

  // RD1: a one-group candidate and a next candidate on the same context, inside a decision,
  // across a decision that does not commit and across one that does
  task automatic rd1();
    slp_rdo_item list[$];
    slp_bank_t bank;
    longint unsigned addr;
    int unsigned ctx;
    bit value;
    req_cfg.gap_pct = 0;
    rsp_cfg.ready_pct = 100;
    tb_rdo.u_env.host.load_tables();
    bank = '0;
    for (int unsigned c = 0; c < NumCtx; c++) bank[c] = StateW'(tb_rdo.u_env.stim.gen.below(128));
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_env.host.put_set(addr, bank);
    for (int unsigned round = 0; round < 40; round++) begin
      if (round % 10 == 0) tb_rdo.u_env.host.setup_saved(StdAvc, addr);
      ctx = tb_rdo.u_env.stim.gen.below(slp_model_pkg::AvcNumCtx);
      value = tb_rdo.u_env.stim.gen.chance(50);
      list.delete();

      // inside one decision
      list.push_back(slp_rdo_item::dec_begin(round, 1 << 12, 0));
      for (int unsigned i = 0; i < 4; i++) begin
        list.push_back(slp_rdo_item::cand_begin(i));
        list.push_back(slp_rdo_item::regular(ctx, i == 3 ? !value : value));
        list.push_back(slp_rdo_item::cand_end());
      end
      list.push_back(slp_rdo_item::dec_end());

      // across decisions, the first one committing only in odd rounds
      for (int unsigned d = 0; d < 3; d++) begin
        list.push_back(slp_rdo_item::dec_begin(1000 + 3 * round + d, 1 << 12, d == 0 && round % 2
                                                 == 1));
        list.push_back(slp_rdo_item::cand_begin(0));
        list.push_back(slp_rdo_item::regular(ctx, value));
        list.push_back(slp_rdo_item::cand_end());
        list.push_back(slp_rdo_item::dec_end());
      end
      tb_rdo.u_env.host.send(list);
    end
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("RD1");
  endtask

  // random decisions of both standards: every block size, scan and category, sign hiding on
  // and off, frame and field, syntax bins, random commits and setups, noise in unused bits
  task automatic random_mix(int unsigned decisions);
    slp_rdo_item list[$];
    slp_rdo_cand cands[$];
    slp_gen gen;
    slp_std_e standard;
    bit sign_hiding;
    bit field;
    int unsigned init_type;
    longint unsigned addr;
    payload_noise = 1;
    tb_rdo.u_env.host.load_tables();
    gen = tb_rdo.u_env.stim.gen;
    for (int unsigned d = 0; d < decisions; d++) begin
      if (d % 6 == 0) begin
        standard = gen.chance(50) ? StdHevc : StdAvc;
        sign_hiding = standard == StdHevc && gen.chance(50);
        field = standard == StdAvc && gen.chance(40);
        init_type = gen.range(0, standard == StdAvc ? 3 : 2);
        tb_rdo.u_env.host.setup_init(standard, init_type, gen.range(0, QpMax), sign_hiding,
                                     field);
      end
      list.delete();
      tb_rdo.u_env.host.random_decision(standard, gen.range(1, 5), gen.chance(60), sign_hiding,
                                        field, init_type, cands, list);
      tb_rdo.u_env.host.send(list);
      if (gen.chance(10)) begin
        addr = tb_rdo.u_env.host.take_set();
        tb_rdo.u_env.host.save(addr);
        tb_rdo.u_env.host.drain();
        tb_rdo.u_env.host.check_set(addr, tb_rdo.u_env.model.base, $sformatf("decision %0d", d));
        if (gen.chance(50)) tb_rdo.u_env.host.setup_saved(standard, addr, sign_hiding, field);
      end
    end
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("random");
  endtask

  // RD4: H.264 units whose left and above flags differ, with flags of the macroblock's own
  // blocks from earlier decisions
  task automatic avc_neighbors(int unsigned decisions);
    slp_rdo_item list[$];
    slp_rdo_cand cands[$];
    slp_rdo_cand cand;
    slp_unit_t unit;
    slp_gen gen;
    logic [NbrFlagsW-1:0] left;
    logic [NbrFlagsW-1:0] above;
    bit field;
    int unsigned init_type;
    tb_rdo.u_env.host.load_tables();
    gen = tb_rdo.u_env.stim.gen;
    for (int unsigned d = 0; d < decisions; d++) begin
      if (d % 8 == 0) begin
        field = gen.chance(50);
        init_type = gen.range(0, 3);
        tb_rdo.u_env.host.setup_init(StdAvc, init_type, gen.range(0, QpMax), 0, field);
      end
      cands.delete();
      for (int unsigned i = 0; i < 4; i++) begin
        unit = tb_rdo.u_env.stim.avc_unit(init_type);
        unit.left_avail = 1;
        unit.above_avail = 1;
        do begin
          left  = NbrFlagsW'(gen.next());
          above = NbrFlagsW'(gen.next());
        end while (left == above);
        // the review's case: block 5 of the left macroblock coded, its block 10 not
        if (i == 0) begin
          left[0] = 1;
          above[0] = 0;
        end
        cand = tb_rdo.u_env.stim.avc_candidate(unit, above, left, field, init_type);
        if (i >= 2) cand.items[0].own = 27'(gen.next());
        cands.push_back(cand);
      end
      list.delete();
      decision_items(tb_rdo.u_env.host.take_tag(), gen.below(1 << 14), gen.chance(50), cands, list);
      tb_rdo.u_env.host.send(list);
    end
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.check_registers("neighbors");
  endtask

  // results held back for long stretches, a slow bus, saves and setups among decisions
  task automatic backpressure();
    slp_rdo_item list[$];
    slp_rdo_cand cands[$];
    slp_gen gen;
    longint unsigned addr[$];
    rsp_cfg.ready_pct = 30;
    stretch_cfg[StretchRsp] = '{20, 20, 400};
    stretch_cfg[StretchReq] = '{10, 5, 60};
    mem_cfg = '{50, 150, 50, 150, 30, 30, 40, 40, 40, 50};
    stretch_cfg[StretchR] = '{5, 10, 200};
    stretch_cfg[StretchB] = '{5, 10, 300};
    stretch_cfg[StretchW] = '{5, 10, 100};
    tb_rdo.u_env.host.load_tables();
    gen = tb_rdo.u_env.stim.gen;
    tb_rdo.u_env.host.setup_init(StdHevc, 2, 32, 1, 0);
    for (int unsigned d = 0; d < 30; d++) begin
      list.delete();
      tb_rdo.u_env.host.random_decision(StdHevc, gen.range(1, 4), gen.chance(70), 1, 0, 2, cands,
                                        list);
      tb_rdo.u_env.host.send(list);
      if (d % 3 == 2) begin
        addr.push_back(tb_rdo.u_env.host.take_set());
        tb_rdo.u_env.host.save(addr[$]);
      end
      if (d % 7 == 6) tb_rdo.u_env.host.setup_saved(StdHevc, addr[gen.below(addr.size())], 1);
    end
    tb_rdo.u_env.host.drain(4_000_000);
    foreach (addr[i]) begin
      byte unsigned bytes[$];
      slp_bank_t want;
      tb_rdo.u_env.model.set_bytes(addr[i], bytes);
      foreach (bytes[c]) want[c] = StateW'(bytes[c]);
      tb_rdo.u_env.host.check_set(addr[i], want, $sformatf("save %0d", i));
    end
    stretches_off();
    tb_rdo.u_env.host.check_registers("backpressure");
  endtask

endmodule

bind tb_rdo slp_rdo_test_func u_slp_rdo_test_func ();
