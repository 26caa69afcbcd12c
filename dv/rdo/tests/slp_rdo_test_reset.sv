module slp_rdo_test_reset;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

  slp_rdo_req_t first_item;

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
      "rdo_reset_decision": reset_in(0);
      "rdo_reset_load": reset_in(1);
      "rdo_reset_save": reset_in(2);
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_rdo.u_env.stim.gen;
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge tb_rdo.clk_i);
  endtask

  // every register as the reset leaves it, apart from the error that the first request
  // after the reset raises (a setup without tables)
  task automatic check_reset_values(string after);
    logic [ApbDataW-1:0] value;
    logic [ApbAddrW-1:0] offsets[$];
    logic [ApbDataW-1:0] want[$];
    offsets = '{RdoRegId, RdoRegCtrl, RdoRegStatus, RdoRegIrqStatus, RdoRegIrqEnable,
                RdoRegTableBaseLo, RdoRegTableBaseHi, RdoRegBusTimeout, RdoRegFirstError,
                RdoRegErrorCount, RdoRegDecisionCount, RdoRegCandidateCount,
                RdoRegRegularCount, RdoRegBypassCount, RdoRegTermCount};
    want = '{RdoIdValue, 0, 0, 32'(1) << RdoIrqError, 0, 0, 0, 65536,
             (32'(1) << RdoFirstErrorValid) | 32'(RdoErrTables), 1, 0, 0, 0, 0, 0};
    foreach (offsets[i]) begin
      tb_rdo.u_env.host.reg_read(offsets[i], value);
      check(value == want[i], $sformatf("%s: register %h reads %h, expected %h", after, offsets[i],
                                        value, want[i]));
    end
    check(tb_rdo.irq === 1'b0, $sformatf("%s: irq high", after));
  endtask

  // registers away from their reset values, so that the reset has something to clear
  task automatic dirty_registers();
    tb_rdo.u_env.host.reg_write(RdoRegIrqEnable, 32'hF);
    tb_rdo.u_env.host.reg_write(RdoRegBusTimeout, 32'd90000);
  endtask

  // traffic to be cut: a long committing decision, a table load or a save
  task automatic cut_traffic(int unsigned kind, int unsigned round);
    slp_rdo_cand cands[$];
    slp_rdo_item list[$];
    longint unsigned addr;
    longint unsigned base;
    int unsigned waited;

    case (kind)
      0: begin
        tb_rdo.u_env.host.load_tables();
        tb_rdo.u_env.host.setup_init(StdHevc, 2, 26, 1, 0);
        tb_rdo.u_env.host.drain();
        dirty_registers();
        tb_rdo.u_env.stim.max_blocks = 4;
        tb_rdo.u_env.host.random_decision(StdHevc, 6, 1, 1, 0, 0, cands, list);
        base = tb_rdo.u_req.accepted;
        tb_rdo.u_env.host.send(list);
        waited = 0;
        while (tb_rdo.u_req.accepted < base + 20 + 30 * round && waited < 20000) begin
          cycles(1);
          waited++;
        end
        check(tb_rdo.u_req.queue.size() != 0, "the decision was taken whole before the reset");
      end
      1: begin
        mem_cfg = '{60, 120, 60, 120, 100, 100, 100, 0, 0, 0};
        tb_rdo.u_mem.write_bytes(RdoTableAddr, tb_rdo.u_env.image);
        tb_rdo.u_env.host.reg_write(RdoRegTableBaseLo, RdoTableAddr[31:0]);
        tb_rdo.u_env.host.reg_write(RdoRegTableBaseHi, 32'(RdoTableAddr[39:32]));
        dirty_registers();
        tb_rdo.u_env.host.reg_write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
        cycles(gen().range(5, 40) + 15 * round);
        check(tb_rdo.u_mem.reads_out != 0, "no table read outstanding at the reset");
      end
      default: begin
        tb_rdo.u_env.host.load_tables();
        tb_rdo.u_env.host.setup_init(StdAvc, 1, 33, 0, 0);
        tb_rdo.u_env.host.random_decision(StdAvc, 3, 1, 0, 0, 1, cands, list);
        tb_rdo.u_env.host.send(list);
        tb_rdo.u_env.host.drain();
        dirty_registers();
        mem_cfg = '{20, 40, 200, 400, 100, 100, 60, 0, 0, 0};
        addr = tb_rdo.u_env.host.take_set();
        base = tb_rdo.u_mem.write_bursts;
        tb_rdo.u_env.host.save(addr);
        waited = 0;
        while (tb_rdo.u_mem.write_bursts == base && waited < 20000) begin
          cycles(1);
          waited++;
        end
        cycles(gen().range(0, 20) + 100 * round);
        check(!tb_rdo.u_mem.idle(), "the save was complete before the reset");
      end
    endcase
  endtask

  // the pin reset with the memory and both streams; an APB read and a request are
  // presented in the first cycle after it and must wait until the block takes them
  task automatic reset_with_first_cycle_access();
    logic [ApbDataW-1:0] id;
    slp_rdo_item item;
    longint unsigned rise;
    longint unsigned taken;

    // where items are still queued, the reset falls at an edge that takes one, so
    // req_ready_o is high when it falls
    while (tb_rdo.u_apb.busy) cycles(1);
    for (int unsigned i = 0; i < 200 && tb_rdo.u_req.queue.size() > 1; i++) begin
      if (tb_rdo.req_valid === 1'b1 && tb_rdo.req_ready === 1'b1) break;
      cycles(1);
    end
    tb_rdo.rst_ni <= 1'b0;
    cycles(gen().range(1, 6));
    tb_rdo.u_env.model.reset();
    tb_rdo.u_mem.clear_faults();
    mem_cfg = '{1, 40, 1, 40, 70, 70, 75, 20, 20, 50};
    tb_rdo.rst_ni <= 1'b1;
    rise = cycle;

    // The request driver is reset with the block, so the first item is forced onto
    // the stream for the cycles until it is taken.
    item = slp_rdo_item::setup(StdHevc, 0, 30);
    tb_rdo.u_env.model.item(item);
    first_item = to_req(item, tb_rdo.u_env.rng);
    taken = 0;
    fork
      tb_rdo.u_apb.read(RdoRegId, id);
      begin
        force tb_rdo.req = first_item;
        force tb_rdo.req_valid = 1'b1;
        do @(posedge tb_rdo.clk_i); while (tb_rdo.req_ready !== 1'b1 && cycle < rise + 5000);
        taken = cycle;

        // Drop valid after the edge that took the item, and release only then: a released
        // variable may keep its forced value until its driver changes.
        @(negedge tb_rdo.clk_i);
        force tb_rdo.req_valid = 1'b0;
        @(negedge tb_rdo.clk_i);
        release tb_rdo.req_valid;
        release tb_rdo.req;
      end
    join
    note($sformatf("first request taken %0d cycles after the reset, APB read done after %0d",
                   taken - rise, tb_rdo.u_apb.last_done_cycle - rise));
    check(id == RdoIdValue, $sformatf("ID reads %h when read in the first cycle after reset", id));
    check(tb_rdo.u_apb.last_done_cycle >= rise + 3, $sformatf(
          "APB access completed %0d cycles after the reset", tb_rdo.u_apb.last_done_cycle - rise));
    check(taken >= rise + 3 && taken < rise + 5000, $sformatf(
          "request presented in the first cycle after reset taken %0d cycles after it",
          taken - rise));
    tb_rdo.u_env.host.drain();
  endtask

  // the reset in mid-operation, then a clean decision and the registers
  task automatic reset_in(int unsigned kind);
    slp_rdo_cand cands[$];
    slp_rdo_item list[$];
    slp_std_e standard;

    for (int unsigned round = 0; round < 3; round++) begin
      cut_traffic(kind, round);
      reset_with_first_cycle_access();
      check_reset_values($sformatf("reset %0d", round));

      // a request against the cleared block, then a clean run
      tb_rdo.u_env.host.setup_init(StdAvc, 0, 20, 0, 0);
      list.delete();
      list.push_back(slp_rdo_item::dec_begin(7, 300, 1));
      list.push_back(slp_rdo_item::cand_begin(5));
      list.push_back(slp_rdo_item::regular(11, 1));
      list.push_back(slp_rdo_item::cand_end());
      list.push_back(slp_rdo_item::dec_end());
      tb_rdo.u_env.host.send(list);
      tb_rdo.u_env.host.drain();
      tb_rdo.u_env.host.load_tables();
      standard = (round % 2 == 0) ? StdHevc : StdAvc;
      tb_rdo.u_env.host.setup_init(standard, 1, 24 + round, standard == StdHevc, 0);
      list.delete();
      tb_rdo.u_env.host.random_decision(standard, 3, 1, standard == StdHevc, 0, 1, cands, list);
      tb_rdo.u_env.host.send(list);
      tb_rdo.u_env.host.drain();
      tb_rdo.u_env.host.check_registers($sformatf("after reset %0d", round));
    end
  endtask

endmodule

bind tb_rdo slp_rdo_test_reset u_slp_rdo_test_reset ();
