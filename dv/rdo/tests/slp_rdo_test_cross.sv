module slp_rdo_test_cross
  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;
();

  localparam longint unsigned SliceAddr = BufferBase + 40'h1_0000;
  localparam longint unsigned RecordAddr = BufferBase + 40'h2_0000;

  int unsigned sets_checked = 0;

  slp_rng rng;
  slp_rdo_model model;
  slp_rdo_stim stim;
  slp_model enc_model;
  byte unsigned image[];
  int unsigned enc_jobs = 0;
  int unsigned next_tag = 100;

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge tb_rdo_cross.clk_i);
  endtask

  // memory handover, with the bus idle
  task automatic give_memory(int unsigned block);
    int unsigned waited;
    waited = 0;
    while (!tb_rdo_cross.u_mem.idle() && waited < 100_000) begin
      cycles(1);
      waited++;
    end
    check(tb_rdo_cross.u_mem.idle(), "bus still busy when the memory changes hands");
    tb_rdo_cross.owner = block;
    cycles(2);
  endtask

  // items to the model and to the request driver
  task automatic send(slp_rdo_item list[$]);
    foreach (list[i]) begin
      model.item(list[i]);
      tb_rdo_cross.u_req.queue.push_back(to_req(list[i], rng));
    end
  endtask

  task automatic drain(string what);
    int unsigned waited;
    waited = 0;
    while ((tb_rdo_cross.u_req.queue.size() != 0 || model.expected.size() != 0) &&
           waited < 400_000) begin
      cycles(1);
      waited++;
    end
    if (model.expected.size() != 0 || tb_rdo_cross.u_req.queue.size() != 0) begin
      fail($sformatf("%s: %0d items not taken and %0d results missing after %0d cycles", what,
                     tb_rdo_cross.u_req.queue.size(), model.expected.size(), waited));
      tb_rdo_cross.finish_test();
    end
  endtask

  // register access of either block, 0 slp_rdo and 1 slp_cabac_enc
  task automatic reg_write(int unsigned block, logic [ApbAddrW-1:0] addr,
                           logic [ApbDataW-1:0] data);
    tb_rdo_cross.apb_target = block;
    tb_rdo_cross.u_apb.write(addr, data);
  endtask

  task automatic reg_read(input int unsigned block, input logic [ApbAddrW-1:0] addr,
                          output logic [ApbDataW-1:0] data);
    tb_rdo_cross.apb_target = block;
    tb_rdo_cross.u_apb.read(addr, data);
  endtask

  // table load of either block, polled on its interrupt status
  task automatic load_tables(int unsigned block);
    logic [ApbDataW-1:0] value;
    int unsigned waited;
    int unsigned done_bit;
    int unsigned error_bit;
    give_memory(block);
    done_bit = (block == 0) ? RdoIrqTableDone : IrqTableDone;
    error_bit = (block == 0) ? RdoIrqTableError : IrqTableError;
    if (block == 0) begin
      reg_write(0, RdoRegTableBaseLo, TableAddr[31:0]);
      reg_write(0, RdoRegTableBaseHi, 32'(TableAddr[39:32]));
      reg_write(0, RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
    end else begin
      reg_write(1, RegTableBaseLo, TableAddr[31:0]);
      reg_write(1, RegTableBaseHi, 32'(TableAddr[39:32]));
      reg_write(1, RegCtrl, 32'(1) << CtrlTableLoad);
    end
    waited = 0;
    do begin
      cycles(32);
      waited += 32;
      if (block == 0) reg_read(0, RdoRegIrqStatus, value);
      else reg_read(1, RegIrqStatus, value);
    end while (!value[done_bit] && !value[error_bit] && waited < 50_000);
    check(value[done_bit] && !value[error_bit], $sformatf(
          "%s table load: interrupt status %h", (block == 0) ? "slp_rdo" : "slp_cabac_enc", value));
  endtask

  // one slp_cabac_enc job of syntax bins, started from the set at init_addr, that
  // takes a wavefront snapshot at save_addr; returns the model's snapshot
  task automatic encoder_job(input slp_std_e standard, input longint unsigned init_addr,
                             input longint unsigned save_addr, output slp_bank_t snapshot);
    slp_job script;
    slp_result result;
    slp_desc_t desc;
    slp_syn_item_t item;
    byte unsigned bytes[$];
    slp_cmpl_t got;
    slp_cmpl_t expected;
    logic [ApbDataW-1:0] head;
    int unsigned slot;
    int unsigned waited;
    int unsigned ctx_count;
    string where;

    ctx_count = (standard == StdAvc) ? slp_rdo_pkg::AvcNumCtx : HevcNumCtx;
    script = new(standard, (standard == StdAvc) ? 2 : 1, 30, next_tag++);
    script.init_saved = 1;
    script.init_addr = init_addr;
    script.save_wpp = 1;
    script.wpp_addr = save_addr;
    script.add_begin();
    repeat (60) script.add_regular(rng.below(ctx_count), rng.chance(40));
    script.add_bypass(rng.range(1, 16), rng.next());
    repeat (60) script.add_regular(rng.below(ctx_count), rng.chance(40));
    script.add_snapshot(SnapWpp);
    repeat (10) script.add_regular(rng.below(ctx_count), rng.chance(40));
    script.add_terminate(TermEndOfSlice, 1);
    result = enc_model.encode(script);
    where = $sformatf("slp_cabac_enc job %0d", script.tag);
    if (result.err != ErrNone || result.saved.size() != 1) begin
      fail($sformatf("%s: the model gives %s and %0d sets", where, err_name(result.err),
                     result.saved.size()));
      tb_rdo_cross.finish_test();
    end
    snapshot = result.saved[0].bank;

    // descriptor, buffers and script
    give_memory(1);
    slot = enc_jobs % JobRing;
    desc = '0;
    desc.ctrl = script.ctrl();
    desc.slice_addr_lo = SliceAddr[31:0];
    desc.slice_addr_hi = SliceAddr[39:32];
    desc.slice_len = result.stream_bytes + 16;
    desc.record_addr_lo = RecordAddr[31:0];
    desc.record_addr_hi = RecordAddr[39:32];
    desc.record_len = 0;
    script.saved_words(desc);
    desc_bytes(desc, bytes);
    tb_rdo_cross.u_mem.write_bytes(DescRingAddr + DescBytes * slot, bytes);
    tb_rdo_cross.u_mem.fill(SliceAddr, result.stream_bytes + 32, 8'hCD);
    foreach (script.items[i]) begin
      item.req = script.items[i].req;
      item.rsp = result.rsp[i];
      item.mode = RspExact;
      item.job_tag = script.tag;
      item.index = i;
      tb_rdo_cross.u_syn.push(item);
    end
    enc_jobs++;
    reg_write(1, RegDescTail, enc_jobs % (2 * JobRing));

    // completion record and output
    waited = 0;
    do begin
      cycles(32);
      waited += 32;
      reg_read(1, RegCmplHead, head);
    end while (head[4:0] != 5'(enc_jobs % (2 * JobRing)) && waited < 200_000);
    if (head[4:0] != 5'(enc_jobs % (2 * JobRing))) begin
      fail($sformatf("%s did not complete in %0d cycles", where, waited));
      tb_rdo_cross.finish_test();
    end
    reg_write(1, RegCmplTail, enc_jobs % (2 * JobRing));
    tb_rdo_cross.u_mem.read_bytes(CmplRingAddr + CmplBytes * slot, CmplBytes, bytes);
    got = cmpl_of(bytes);
    expected = result.cmpl(script.tag);
    check(got.tag == expected.tag && got.code == expected.code && got.flags == expected.flags &&
              got.stream_bytes == expected.stream_bytes &&
              got.regular_bins == expected.regular_bins &&
              got.bypass_bins == expected.bypass_bins, $sformatf(
          "%s: %s, expected %s", where, cmpl_image(got), cmpl_image(expected)));
    tb_rdo_cross.u_mem.read_bytes(SliceAddr, result.bytes.size(), bytes);
    foreach (result.bytes[i]) begin
      if (bytes[i] !== result.bytes[i]) begin
        fail($sformatf("%s: slice byte %0d is %02h, expected %02h", where, i, bytes[i],
                       result.bytes[i]));
        break;
      end
    end
    check_set(where, save_addr, snapshot);
    check(tb_rdo_cross.u_syn.idle(), $sformatf("%s: syntax requests left", where));
  endtask

  // a set in memory against the model's states
  function automatic void check_set(string where, longint unsigned addr, slp_bank_t bank);
    byte unsigned seen[$];
    tb_rdo_cross.u_mem.read_bytes(addr, SnapBytes, seen);
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (seen[c] !== 8'(bank[c])) begin
        fail($sformatf("%s: set at %h holds %02h for context %0d, expected %02h", where, addr,
                       seen[c], c, 8'(bank[c])));
        return;
      end
    end
    sets_checked++;
  endfunction

  // slp_cabac_enc: rings and its engine enabled
  task automatic encoder_start();
    give_memory(1);
    reg_write(1, RegDescBaseLo, DescRingAddr[31:0]);
    reg_write(1, RegDescBaseHi, 32'(DescRingAddr[39:32]));
    reg_write(1, RegCmplBaseLo, CmplRingAddr[31:0]);
    reg_write(1, RegCmplBaseHi, 32'(CmplRingAddr[39:32]));
    reg_write(1, RegCtrl, 32'(1) << CtrlEnable);
  endtask

  // a committed decision of random candidates of the set standard
  function automatic void decision(input slp_std_e standard, input int unsigned init_type,
                                   ref slp_rdo_item list[$]);
    slp_rdo_cand cands[$];
    slp_unit_t unit;
    for (int unsigned c = 0; c < 3; c++) begin
      if (standard == StdHevc) begin
        cands.push_back(stim.hevc_candidate(0));
      end else begin
        unit = stim.avc_unit(init_type);
        cands.push_back(stim.avc_candidate(unit, NbrFlagsW'(rng.next()), NbrFlagsW'(rng.next()), 0,
                                           init_type));
      end
    end
    decision_items(next_tag++, rng.range(64, 1 << 14), 1, cands, list);
  endfunction

  // one set handed each way in one standard
  task automatic exchange(slp_std_e standard, longint unsigned set_base);
    slp_rdo_item list[$];
    slp_bank_t snapshot;
    byte unsigned bytes[$];
    int unsigned init_type;
    string where;

    where = $sformatf("%s exchange", standard.name());
    init_type = (standard == StdAvc) ? 2 : 1;

    // slp_rdo moves its base away from the table image and saves it
    give_memory(0);
    list.push_back(slp_rdo_item::setup(standard, init_type, 27));
    decision(standard, init_type, list);
    decision(standard, init_type, list);
    list.push_back(slp_rdo_item::save(set_base));
    send(list);
    drain($sformatf("%s, slp_rdo before the save", where));
    check_set($sformatf("%s, set saved by slp_rdo", where), set_base, model.base);

    // slp_cabac_enc starts from that set, and takes a snapshot of its own
    set_image_bytes(model.base, bytes);
    enc_model.preload_set(set_base, bytes);
    encoder_job(standard, set_base, set_base + SnapBytes, snapshot);

    // slp_rdo restores the encoder's snapshot and costs from it
    give_memory(0);
    set_image_bytes(snapshot, bytes);
    model.preload_set(set_base + SnapBytes, bytes);
    list.delete();
    list.push_back(slp_rdo_item::setup(standard, 0, 0, RdoSrcSaved, set_base + SnapBytes));
    decision(standard, init_type, list);
    list.push_back(slp_rdo_item::save(set_base + 2 * SnapBytes));
    send(list);
    drain($sformatf("%s, slp_rdo from the encoder's set", where));
    check_set($sformatf("%s, set saved after the encoder's", where), set_base + 2 * SnapBytes,
              model.base);
  endtask

  task automatic exchange_all();
    rng = new(test_seed ^ 64'hC055);
    model = new();
    rdo_model = model;
    stim = new(int'(test_seed));
    enc_model = new();
    table_image(image);
    model.set_image(image);
    tb_rdo_cross.u_mem.write_bytes(TableAddr, image);

    load_tables(0);
    model.table_load();
    load_tables(1);
    encoder_start();
    exchange(StdHevc, SetBase);
    exchange(StdAvc, SetBase + 4 * SnapBytes);
    exchange(StdHevc, SetBase + 8 * SnapBytes);
    check(results_checked != 0, "no slp_rdo result was checked");
  endtask

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "rdo_cross": exchange_all();
      default: found = 0;
    endcase
  endtask

endmodule
