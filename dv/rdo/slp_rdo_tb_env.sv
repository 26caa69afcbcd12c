module slp_rdo_tb_env
  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;
(
    input logic clk_i,
    input logic irq_i
);

  slp_rdo_model model;
  slp_rdo_stim stim;
  slp_rng rng;
  byte unsigned image[];
  longint unsigned next_set;
  int unsigned next_tag;

  // Host steps live in a class, so that Verilator compiles each one once.
  class slp_rdo_tb_host;

    function void setup(longint unsigned seed);
      model = new();
      rdo_model = model;
      stim = new(int'(seed));
      rng = new(seed ^ 64'h4D4D);
      next_set = RdoSetBase;
      next_tag = 1;
      table_image(image);
      model.set_image(image);
    endfunction

    task cycles(int unsigned count);
      repeat (count) @(posedge clk_i);
    endtask

    task reg_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
      tb_rdo.u_apb.write(addr, data);
    endtask

    task reg_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
      tb_rdo.u_apb.read(addr, data);
    endtask

    function longint unsigned take_set();
      longint unsigned addr;
      addr = next_set;
      next_set += NumCtx;
      return addr;
    endfunction

    function int unsigned take_tag();
      next_tag = (next_tag + 1) % 65536;
      return next_tag;
    endfunction

    // the image in memory, then a table load that must succeed
    task load_tables(int unsigned limit = 20000);
      logic [ApbDataW-1:0] status;
      logic [ApbDataW-1:0] irq;
      int unsigned waited;
      tb_rdo.u_mem.write_bytes(RdoTableAddr, image);
      reg_write(RdoRegTableBaseLo, RdoTableAddr[31:0]);
      reg_write(RdoRegTableBaseHi, 32'(RdoTableAddr[39:32]));
      reg_write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
      waited = 0;
      forever begin
        reg_read(RdoRegIrqStatus, irq);
        if (irq[RdoIrqTableDone] || irq[RdoIrqTableError] || waited > limit) break;
        cycles(8);
        waited += 8;
      end
      reg_read(RdoRegStatus, status);
      check(irq[RdoIrqTableDone] && !irq[RdoIrqTableError] && status[RdoStatusTablesValid],
            $sformatf("table load ended with IRQ_STATUS %h STATUS %h", irq, status));
      model.table_load();
      reg_write(RdoRegIrqStatus, (32'(1) << RdoIrqTableDone) | (32'(1) << RdoIrqTableError));
      model.irq_table_done = 0;
      model.irq_table_error = 0;
    endtask

    // items to the model and to the request stream
    task send(slp_rdo_item list[$]);
      foreach (list[i]) begin
        model.item(list[i]);
        tb_rdo.u_req.queue.push_back(to_req(list[i], rng));
      end
    endtask

    task send_one(slp_rdo_item item);
      slp_rdo_item list[$];
      list.push_back(item);
      send(list);
    endtask

    // every item taken and every expected result checked
    task drain(longint unsigned limit = 2_000_000);
      longint unsigned start;
      start = cycle;
      while ((tb_rdo.u_req.queue.size() != 0 || model.expected.size() != 0) &&
             cycle - start < limit)
        cycles(1);
      check(tb_rdo.u_req.queue.size() == 0 && model.expected.size() == 0, $sformatf(
            "after %0d cycles %0d items not taken and %0d results missing", cycle - start,
            tb_rdo.u_req.queue.size(), model.expected.size()));
      if (model.expected.size() != 0)
        note($sformatf("next result expected: %s", rdo_result_image(model.expected[0])));
    endtask

    task setup_init(slp_std_e standard, int unsigned init_type, int unsigned qp,
                    bit sign_hiding = 0, bit field = 0);
      send_one(slp_rdo_item::setup(standard, init_type, qp, RdoSrcInit, 0, sign_hiding, field));
    endtask

    task setup_saved(slp_std_e standard, longint unsigned addr, bit sign_hiding = 0,
                     bit field = 0);
      send_one(slp_rdo_item::setup(standard, 0, 0, RdoSrcSaved, addr, sign_hiding, field));
    endtask

    task save(longint unsigned addr);
      send_one(slp_rdo_item::save(addr));
    endtask

    // a set written into memory by the test, and known to the model
    task put_set(longint unsigned addr, slp_bank_t bank);
      byte unsigned bytes[$];
      set_image_bytes(bank, bytes);
      tb_rdo.u_mem.write_bytes(addr, bytes);
      model.preload_set(addr, bytes);
    endtask

    // the bank in memory at addr against an expected one
    task check_set(longint unsigned addr, slp_bank_t want, string what);
      byte unsigned bytes[$];
      slp_bank_t seen;
      bit bit7;
      tb_rdo.u_mem.read_bytes(addr, NumCtx, bytes);
      bit7 = 0;
      foreach (bytes[c]) begin
        seen[c] = StateW'(bytes[c]);
        if (bytes[c][7]) bit7 = 1;
      end
      check(!bit7, $sformatf("%s: saved set at %h has bit 7 set", what, addr));
      check(seen == want, $sformatf("%s: saved set at %h differs:%s", what, addr, bank_diff(want,
                                                                                          seen)));
    endtask

    // a decision of n random candidates of the set standard
    function void random_decision(input slp_std_e standard, input int unsigned count,
                                  input bit commit, input bit sign_hiding, input bit field,
                                  input int unsigned init_type, output slp_rdo_cand cands[$],
                                  ref slp_rdo_item list[$]);
      slp_unit_t unit;
      cands.delete();
      for (int unsigned i = 0; i < count; i++) begin
        if (standard == StdHevc) begin
          cands.push_back(stim.hevc_candidate(sign_hiding));
        end else begin
          unit = stim.avc_unit(init_type);
          cands.push_back(stim.avc_candidate(unit, NbrFlagsW'(stim.gen.next()), NbrFlagsW'(
                                             stim.gen.next()), field, init_type));
        end
      end
      decision_items(take_tag(), stim.gen.range(0, 1 << 16), commit, cands, list);
    endfunction

    // counters, first error and status against the model, once the streams are idle
    task check_registers(string what);
      logic [ApbDataW-1:0] value;
      cycles(20);
      reg_read(RdoRegStatus, value);
      check(!value[RdoStatusBusy] && value[RdoStatusTablesValid] == model.tables_valid &&
            value[RdoStatusBaseValid] == model.base_valid &&
            value[RdoStatusBusHang] == model.bus_hang, $sformatf(
            "%s: STATUS %h, tables %0d base %0d bus hang %0d expected and not busy", what, value,
            model.tables_valid, model.base_valid, model.bus_hang));
      reg_read(RdoRegDecisionCount, value);
      check(value == 32'(model.decision_count), $sformatf(
            "%s: DECISION_COUNT %0d, expected %0d", what, value, model.decision_count));
      reg_read(RdoRegCandidateCount, value);
      check(value == 32'(model.candidate_count), $sformatf(
            "%s: CANDIDATE_COUNT %0d, expected %0d", what, value, model.candidate_count));
      reg_read(RdoRegErrorCount, value);
      check(value == 32'(model.error_count), $sformatf(
            "%s: ERROR_COUNT %0d, expected %0d", what, value, model.error_count));
      reg_read(RdoRegRegularCount, value);
      check(value >= model.regular_count && value <= model.regular_count + model.regular_slack,
            $sformatf("%s: REGULAR_COUNT %0d, expected %0d to %0d", what, value,
                      model.regular_count, model.regular_count + model.regular_slack));
      reg_read(RdoRegBypassCount, value);
      check(value >= model.bypass_count && value <= model.bypass_count + model.bypass_slack,
            $sformatf("%s: BYPASS_COUNT %0d, expected %0d to %0d", what, value,
                      model.bypass_count, model.bypass_count + model.bypass_slack));
      reg_read(RdoRegTermCount, value);
      check(value >= model.term_count && value <= model.term_count + model.term_slack, $sformatf(
            "%s: TERM_COUNT %0d, expected %0d to %0d", what, value, model.term_count,
            model.term_count + model.term_slack));
      reg_read(RdoRegFirstError, value);
      check(value[RdoFirstErrorValid] == model.first_valid && (!model.first_valid ||
            (value[7:0] == 8'(model.first_code) && value[31:16] == 16'(model.first_tag))),
            $sformatf("%s: FIRST_ERROR %h, expected valid %0d code %0d tag %0d", what, value,
                      model.first_valid, model.first_code, model.first_tag));
      reg_read(RdoRegIrqStatus, value);
      check(value[RdoIrqError] == model.irq_error && value[RdoIrqBusHang] == model.irq_bus_hang,
            $sformatf("%s: IRQ_STATUS %h, expected ERROR %0d BUS_HANG %0d", what, value,
                      model.irq_error, model.irq_bus_hang));
    endtask
  endclass

  slp_rdo_tb_host host = new();

endmodule
