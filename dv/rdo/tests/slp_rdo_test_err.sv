module slp_rdo_test_err;

  import slp_pkg::*;
  import slp_rdo_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
  import slp_rdo_tb_pkg::*;

  localparam int unsigned HevcInit = 1;
  localparam int unsigned HevcQp = 30;
  localparam int unsigned AvcInit = 2;
  localparam int unsigned AvcQp = 28;
  localparam int unsigned ShortTimeout = 400;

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
      "rdo_err_stray": stray_items();
      "rdo_err_framing": framing();
      "rdo_err_candidate": candidate_errors();
      "rdo_err_record": record_errors();
      "rdo_err_setup": setup_errors();
      "rdo_err_axi": axi_errors();
      "rdo_err_bus_timeout": bus_timeout();
      "rdo_err_counters": counters();
      "rdo_result_hold": result_hold();
      "rdo_save_setup": save_setup();
      "rdo_table_base": table_base();
      "rdo_err_saturate": saturate();
      default: found = 0;
    endcase
  endtask

  // stimulus helpers
  function automatic slp_gen gen();
    return tb_rdo.u_env.stim.gen;
  endfunction

  function automatic slp_rdo_cand candidate(slp_std_e standard);
    slp_unit_t unit;
    if (standard == StdHevc) return tb_rdo.u_env.stim.hevc_candidate(1);
    unit = tb_rdo.u_env.stim.avc_unit(AvcInit);
    return tb_rdo.u_env.stim.avc_candidate(unit, NbrFlagsW'(gen().next()), NbrFlagsW'(gen().next()
                                           ), 0, AvcInit);
  endfunction

  // a candidate's begin and items, without its end
  function automatic void open_candidate(input slp_std_e standard, ref slp_rdo_item list[$]);
    slp_rdo_cand cand;
    cand = candidate(standard);
    list.push_back(slp_rdo_item::cand_begin(cand.distortion));
    foreach (cand.items[i]) list.push_back(cand.items[i]);
  endfunction

  function automatic void whole_candidate(input slp_std_e standard, ref slp_rdo_item list[$]);
    slp_rdo_cand cand;
    cand = candidate(standard);
    cand.framed(list);
  endfunction

  function automatic slp_rdo_item dec_begin(bit commit = 1);
    return slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), gen().range(0, 1 << 16), commit);
  endfunction

  // a committing decision of two or three clean candidates
  function automatic void clean_decision(input slp_std_e standard, ref slp_rdo_item list[$]);
    slp_rdo_cand cands[$];
    tb_rdo.u_env.host.random_decision(standard, gen().range(2, 3), 1, standard == StdHevc, 0,
                                      AvcInit, cands, list);
  endfunction

  function automatic slp_rdo_item setup_item(slp_std_e standard);
    if (standard == StdHevc) return slp_rdo_item::setup(StdHevc, HevcInit, HevcQp, RdoSrcInit, 0, 1);
    return slp_rdo_item::setup(StdAvc, AvcInit, AvcQp);
  endfunction

  task automatic setup(slp_std_e standard);
    tb_rdo.u_env.host.send_one(setup_item(standard));
  endtask

  // any item of an op, with a payload that would be good where the op belongs
  function automatic slp_rdo_item any_item(int unsigned op);
    slp_rdo_item item;
    slp_block blk;
    slp_beat_t beat;
    case (op)
      RdoOpCandBegin: item = slp_rdo_item::cand_begin(gen().below(5000));
      RdoOpRegular: item = slp_rdo_item::regular(gen().below(HevcNumCtx), gen().chance(50));
      RdoOpBypass: item = slp_rdo_item::bypass(gen().range(1, 16), gen().next());
      RdoOpTerminate: item = slp_rdo_item::terminate(gen().chance(50));
      RdoOpUnit:
      item = slp_rdo_item::unit_item(
          tb_rdo.u_env.stim.avc_unit(AvcInit), NbrFlagsW'(gen().next()), NbrFlagsW'(gen().next())
      );
      RdoOpResidual: begin
        blk = gen().hevc_block(3, 0, 0, 0, 1, 22, 7);
        item = slp_rdo_item::residual(blk.resid());
      end
      RdoOpRecord: begin
        for (int unsigned w = 0; w < ItemDataW / 32; w++) beat[32*w+:32] = gen().next();
        item = slp_rdo_item::record_beat(beat);
      end
      RdoOpCandEnd: item = slp_rdo_item::cand_end();
      RdoOpDecEnd: item = slp_rdo_item::dec_end();
      default: item = new(op);
    endcase
    return item;
  endfunction

  task automatic send_and_drain(slp_rdo_item list[$]);
    tb_rdo.u_env.host.send(list);
    tb_rdo.u_env.host.drain();
  endtask

  // each error case, then a clean decision whose results must equal the model's
  task automatic with_clean(slp_std_e standard, slp_rdo_item list[$]);
    clean_decision(standard, list);
    send_and_drain(list);
  endtask

  task automatic start(slp_std_e standard);
    tb_rdo.u_env.host.load_tables();
    setup(standard);
  endtask

  // last candidate result the model expects, for checks of the test's own construction
  function automatic slp_rdo_code_e model_status(int unsigned back);
    int unsigned n;
    n = tb_rdo.u_env.model.expected.size();
    if (n <= back) return RdoCodeOk;
    return tb_rdo.u_env.model.expected[n-1-back].status;
  endfunction

  // a set in memory against the model's memory at that address
  task automatic check_saved(longint unsigned addr, string what);
    byte unsigned bytes[$];
    slp_bank_t want;
    tb_rdo.u_env.model.set_bytes(addr, bytes);
    foreach (bytes[c]) want[c] = StateW'(bytes[c]);
    tb_rdo.u_env.host.check_set(addr, want, what);
  endtask

  // stray items outside decisions, outside candidates and with op codes 12 to 15
  task automatic stray_items();
    slp_rdo_item list[$];
    int unsigned inside_ops[$];
    slp_std_e standard;

    for (int unsigned round = 0; round < 2; round++) begin
      standard = (round == 0) ? StdHevc : StdAvc;
      if (round == 0) start(standard);
      else setup(standard);

      // outside a decision
      for (int unsigned op = RdoOpCandBegin; op <= 15; op++) begin
        list.delete();
        list.push_back(any_item(op));
        with_clean(standard, list);
      end

      // inside a decision and outside a candidate, between two clean candidates
      inside_ops = '{RdoOpRegular, RdoOpBypass, RdoOpTerminate, RdoOpUnit, RdoOpResidual,
                     RdoOpRecord, RdoOpCandEnd, 12, 13, 14, 15};
      foreach (inside_ops[k]) begin
        list.delete();
        list.push_back(dec_begin());
        whole_candidate(standard, list);
        list.push_back(any_item(inside_ops[k]));
        whole_candidate(standard, list);
        list.push_back(slp_rdo_item::dec_end());
        with_clean(standard, list);
      end

      // a stray item keeps an earlier status: a decision closed after a stray, and a
      // stray after a closed candidate
      list.delete();
      list.push_back(dec_begin());
      whole_candidate(standard, list);
      list.push_back(any_item(RdoOpTerminate));
      open_candidate(standard, list);
      list.push_back(dec_begin());
      whole_candidate(standard, list);
      open_candidate(standard, list);
      list.push_back(slp_rdo_item::dec_end());
      list.push_back(any_item(RdoOpCandEnd));
      with_clean(standard, list);

      // right after the decision begin, and just before its end
      list.delete();
      list.push_back(dec_begin());
      list.push_back(any_item(RdoOpRegular));
      whole_candidate(standard, list);
      list.push_back(any_item(RdoOpBypass));
      list.push_back(slp_rdo_item::dec_end());
      with_clean(standard, list);

      // op codes 12 to 15 inside a candidate are dropped, and the candidate goes on
      for (int unsigned op = 12; op <= 15; op++) begin
        list.delete();
        list.push_back(dec_begin());
        open_candidate(standard, list);
        list.push_back(any_item(op));
        list.push_back(slp_rdo_item::regular(gen().below(HevcNumCtx), gen().chance(50)));
        list.push_back(slp_rdo_item::cand_end());
        whole_candidate(standard, list);
        list.push_back(slp_rdo_item::dec_end());
        with_clean(standard, list);
      end
    end
    tb_rdo.u_env.host.check_registers("stray items");
  endtask

  // missing and misplaced begins and ends, and the 257th candidate
  task automatic framing();
    slp_rdo_item list[$];
    slp_std_e standard;
    longint unsigned addr;

    for (int unsigned round = 0; round < 2; round++) begin
      standard = (round == 0) ? StdHevc : StdAvc;
      if (round == 0) start(standard);
      else setup(standard);

      // a missing candidate end: the next candidate begin closes it
      note($sformatf("%s: missing candidate ends", standard.name()));
      list.delete();
      list.push_back(dec_begin());
      open_candidate(standard, list);
      whole_candidate(standard, list);
      open_candidate(standard, list);
      open_candidate(standard, list);
      list.push_back(slp_rdo_item::cand_end());
      list.push_back(slp_rdo_item::dec_end());
      with_clean(standard, list);

      // a missing decision end, found by a decision begin, a setup and a save
      for (int unsigned closer = 0; closer < 3; closer++) begin
        note($sformatf("%s: decision closed by item %0d", standard.name(), closer));
        list.delete();
        list.push_back(dec_begin());
        whole_candidate(standard, list);
        whole_candidate(standard, list);
        case (closer)
          0: ;
          1: list.push_back(setup_item(standard));
          default: begin
            addr = tb_rdo.u_env.host.take_set();
            list.push_back(slp_rdo_item::save(addr));
          end
        endcase
        with_clean(standard, list);
        if (closer == 2) check_saved(addr, "save that closed a decision");
      end

      // a decision end inside a candidate
      note($sformatf("%s: decision end inside a candidate", standard.name()));
      list.delete();
      list.push_back(dec_begin());
      whole_candidate(standard, list);
      open_candidate(standard, list);
      list.push_back(slp_rdo_item::dec_end());
      with_clean(standard, list);

      // a setup, a save and a decision begin inside an open candidate
      for (int unsigned closer = 0; closer < 3; closer++) begin
        note($sformatf("%s: open candidate closed by item %0d", standard.name(), closer));
        list.delete();
        list.push_back(dec_begin());
        whole_candidate(standard, list);
        open_candidate(standard, list);
        case (closer)
          0: list.push_back(setup_item(standard));
          1: list.push_back(slp_rdo_item::save(tb_rdo.u_env.host.take_set()));
          default: ;
        endcase
        with_clean(standard, list);
      end
    end

    // the 257th candidate begin, after a closed 256th and while the 256th is open
    for (int unsigned open = 0; open < 2; open++) begin
      note($sformatf("257th candidate, the 256th open %0d", open));
      list.delete();
      list.push_back(dec_begin());
      for (int unsigned c = 0; c < MaxCandidates; c++) begin
        list.push_back(slp_rdo_item::cand_begin(gen().below(1000)));
        list.push_back(slp_rdo_item::regular(gen().below(slp_rdo_pkg::AvcNumCtx), gen().chance(50)));
        if (c != MaxCandidates - 1 || !open) list.push_back(slp_rdo_item::cand_end());
      end
      list.push_back(slp_rdo_item::cand_begin(0));
      list.push_back(slp_rdo_item::regular(gen().below(slp_rdo_pkg::AvcNumCtx), 0));
      list.push_back(slp_rdo_item::cand_end());
      list.push_back(slp_rdo_item::dec_end());
      with_clean(StdAvc, list);
    end
    tb_rdo.u_env.host.check_registers("framing");
  endtask

  // a residual item of a given shape with its good records
  function automatic void block(input slp_block blk, ref slp_rdo_item list[$]);
    slp_rdo_item::block_items(blk, list);
  endfunction

  // the candidate errors other than records
  task automatic candidate_errors();
    slp_rdo_item list[$];
    slp_resid_t resid;
    slp_block blk;
    int unsigned bad_counts[$];

    // a decision and a setup before any table load, then a decision before any setup;
    // a stray item inside keeps the decision's status
    list.delete();
    list.push_back(setup_item(StdHevc));
    list.push_back(dec_begin());
    whole_candidate(StdHevc, list);
    list.push_back(any_item(14));
    whole_candidate(StdHevc, list);
    list.push_back(slp_rdo_item::dec_end());
    send_and_drain(list);
    tb_rdo.u_env.host.load_tables();
    list.delete();
    list.push_back(dec_begin());
    whole_candidate(StdHevc, list);
    open_candidate(StdHevc, list);
    list.push_back(slp_rdo_item::cand_end());
    list.push_back(slp_rdo_item::dec_end());
    send_and_drain(list);
    setup(StdHevc);

    // contexts outside the map of each standard, with the last good one beside them
    for (int unsigned round = 0; round < 2; round++) begin
      list.delete();
      if (round == 1) list.push_back(setup_item(StdAvc));
      list.push_back(dec_begin());
      for (int unsigned k = 0; k < 3; k++) begin
        list.push_back(slp_rdo_item::cand_begin(gen().below(1000)));
        list.push_back(slp_rdo_item::regular(gen().below(40), 1));
        case (k)
          0: list.push_back(slp_rdo_item::regular((round == 0) ? HevcNumCtx : slp_rdo_pkg::AvcNumCtx, 0));
          1: list.push_back(slp_rdo_item::regular(NumCtx - 1, 1));
          default: list.push_back(slp_rdo_item::regular((round == 0) ? HevcNumCtx - 1 :
                                                                      slp_rdo_pkg::AvcNumCtx - 1, 0));
        endcase
        list.push_back(slp_rdo_item::regular(gen().below(40), 0));
        list.push_back(slp_rdo_item::cand_end());
      end
      list.push_back(slp_rdo_item::dec_end());
      with_clean((round == 0) ? StdHevc : StdAvc, list);
    end

    // decisions without a valid candidate: none at all, and only failed ones
    setup(StdHevc);
    list.delete();
    list.push_back(dec_begin());
    list.push_back(slp_rdo_item::dec_end());
    list.push_back(dec_begin());
    for (int unsigned k = 0; k < 2; k++) begin
      list.push_back(slp_rdo_item::cand_begin(gen().below(1000)));
      list.push_back(slp_rdo_item::regular(HevcNumCtx + k, 1));
      list.push_back(slp_rdo_item::cand_end());
    end
    list.push_back(slp_rdo_item::dec_end());
    tb_rdo.u_env.host.send(list);
    check(model_status(0) == RdoCodeNoValid && model_status(3) == RdoCodeNoValid, $sformatf(
          "test construction: decisions without a valid candidate give %s and %s",
          model_status(3).name(), model_status(0).name()));
    list.delete();
    with_clean(StdHevc, list);

    // bypass counts of 0 and above 16, then items that must be dropped up to the end
    bad_counts = '{0, 17, 31};
    foreach (bad_counts[i]) begin
      list.delete();
      list.push_back(dec_begin());
      open_candidate(StdHevc, list);
      list.push_back(slp_rdo_item::bypass(bad_counts[i], gen().next()));
      list.push_back(slp_rdo_item::regular(gen().below(HevcNumCtx), 1));
      block(gen().hevc_block(2, 0, 0, 0, 1), list);
      list.push_back(slp_rdo_item::cand_end());
      whole_candidate(StdHevc, list);
      list.push_back(slp_rdo_item::dec_end());
      with_clean(StdHevc, list);
    end

    // H.265 residual fields out of range: size, component and scan
    for (int unsigned k = 0; k < 6; k++) begin
      resid = '0;
      resid.log2_size = 3;
      resid.blk_tag = 16'(k);
      case (k)
        0: resid.log2_size = 1;
        1: resid.log2_size = 6;
        2: resid.log2_size = 0;
        3: resid.c_idx = 3;
        4: resid.scan_idx = 3;
        default: resid.log2_size = 7;
      endcase
      list.delete();
      list.push_back(dec_begin());
      list.push_back(slp_rdo_item::cand_begin(gen().below(1000)));
      list.push_back(slp_rdo_item::regular(HevcCbfLuma, 1));
      list.push_back(slp_rdo_item::residual(resid));
      list.push_back(slp_rdo_item::regular(gen().below(HevcNumCtx), 1));
      list.push_back(slp_rdo_item::cand_end());
      whole_candidate(StdHevc, list);
      list.push_back(slp_rdo_item::dec_end());
      tb_rdo.u_env.host.send(list);
      check(model_status(2) == RdoCodeField, $sformatf(
            "test construction: H.265 residual case %0d gives %s", k, model_status(2).name()));
      list.delete();
      with_clean(StdHevc, list);
    end

    // a unit item inside an H.265 candidate is ignored
    list.delete();
    list.push_back(dec_begin());
    list.push_back(slp_rdo_item::cand_begin(gen().below(1000)));
    list.push_back(slp_rdo_item::regular(HevcCbfLuma, 1));
    list.push_back(any_item(RdoOpUnit));
    block(gen().hevc_block(3, 0, 1, 0, 1), list);
    list.push_back(slp_rdo_item::cand_end());
    list.push_back(slp_rdo_item::dec_end());
    with_clean(StdHevc, list);

    // H.264: a residual before the candidate's unit, and categories and indices out of range
    setup(StdAvc);
    for (int unsigned k = 0; k < 5; k++) begin
      list.delete();
      list.push_back(dec_begin());

      // the unit of an earlier candidate does not serve this one
      if (k == 0) whole_candidate(StdAvc, list);
      list.push_back(slp_rdo_item::cand_begin(gen().below(1000)));
      resid = '0;
      resid.cat = 2;
      resid.blk_idx = 4'(gen().below(16));
      case (k)
        0: ;
        1: resid.cat = 5;
        2: resid.cat = 7;
        3: begin
          resid.cat = 3;
          resid.c_idx = 0;
        end
        default: begin
          resid.cat = 4;
          resid.c_idx = 1;
          resid.blk_idx = 4;
        end
      endcase
      if (k != 0)
        list.push_back(slp_rdo_item::unit_item(tb_rdo.u_env.stim.avc_unit(AvcInit), '0, '0));
      list.push_back(slp_rdo_item::residual(resid));
      list.push_back(slp_rdo_item::cand_end());
      whole_candidate(StdAvc, list);
      list.push_back(slp_rdo_item::dec_end());
      tb_rdo.u_env.host.send(list);
      check(model_status(2) == RdoCodeField, $sformatf(
            "test construction: H.264 residual case %0d gives %s", k, model_status(2).name()));
      list.delete();
      with_clean(StdAvc, list);
    end
    tb_rdo.u_env.host.check_registers("candidate errors");
  endtask

  // a decision whose first candidate carries a damaged block, then a clean candidate
  task automatic record_case(input slp_std_e standard, input string what, input slp_rdo_code_e want,
                             input slp_rdo_item damaged[$], input bit ended = 0);
    slp_rdo_item list[$];
    list.push_back(dec_begin());
    note($sformatf("decision %0d: %s", list[0].tag, what));
    list.push_back(slp_rdo_item::cand_begin(gen().below(1000)));
    if (standard == StdAvc)
      list.push_back(slp_rdo_item::unit_item(tb_rdo.u_env.stim.avc_unit(AvcInit), '0, '0));
    list.push_back(slp_rdo_item::regular(gen().below(40), 1));
    foreach (damaged[i]) list.push_back(damaged[i]);
    if (!ended) begin
      list.push_back(slp_rdo_item::regular(gen().below(40), 0));
      list.push_back(slp_rdo_item::cand_end());
    end
    whole_candidate(standard, list);
    list.push_back(slp_rdo_item::dec_end());
    tb_rdo.u_env.host.send(list);
    check(model_status(2) == want, $sformatf(
          "test construction: %s gives %s, expected %s (%s)", what, model_status(2).name(), want.name(),
          rdo_result_image(tb_rdo.u_env.model.expected[tb_rdo.u_env.model.expected.size()-3])));
    list.delete();
    with_clean(standard, list);
  endtask

  // a dense H.265 block of the given size, whose records list every sub-block
  function automatic slp_block dense_block(int unsigned log2_size, int unsigned tag);
    slp_block blk;
    blk = slp_block::hevc(log2_size, 0, 0, 0, tag);
    for (int unsigned y = 0; y < blk.side(); y++)
    for (int unsigned x = 0; x < blk.side(); x++) blk.set(x, y, gen().chance(50) ? 1 : -2);
    hevc_apply_sign_hiding(blk);
    return blk;
  endfunction

  task automatic record_errors();
    slp_rdo_item items[$];
    slp_block blk;
    slp_beat_t beats[$];
    slp_rec_hdr_t hdr;

    start(StdHevc);

    // a bin before the last record of a block, and a candidate end before it
    for (int unsigned k = 0; k < 2; k++) begin
      blk = dense_block(3, 10 + k);
      beats.delete();
      blk.records(beats);
      items.delete();
      items.push_back(slp_rdo_item::residual(blk.resid()));
      for (int unsigned b = 0; b < beats.size() - 2; b++)
        items.push_back(slp_rdo_item::record_beat(beats[b]));
      if (k == 0) begin
        record_case(StdHevc, "a bin inside the records", RdoCodeRecordOrder, items);
      end else begin
        items.push_back(slp_rdo_item::cand_end());
        record_case(StdHevc, "a candidate end inside the records", RdoCodeRecordOrder, items, 1);
      end
    end

    // a record that no residual item expects, alone and right after a whole block
    blk = dense_block(2, 12);
    beats.delete();
    blk.records(beats);
    items.delete();
    items.push_back(slp_rdo_item::record_beat(beats[0]));
    record_case(StdHevc, "a record without a residual item", RdoCodeRecordOrder, items);
    items.delete();
    block(blk, items);
    items.push_back(slp_rdo_item::record_beat(beats[1]));
    record_case(StdHevc, "a record after the block's last", RdoCodeRecordOrder, items);

    // header fields that disagree: magic, tag, standard, size, scan, bypass, an uncoded
    // block, and a listed sub-block outside an 8x8 block with its count raised to match
    for (int unsigned k = 0; k < 9; k++) begin
      blk = dense_block(3, 20 + k);
      beats.delete();
      blk.records(beats);
      hdr = slp_rec_hdr_t'(beats[0]);
      case (k)
        0: hdr.magic = 4'h5;
        1: hdr.blk_tag = hdr.blk_tag + 1;
        2: hdr.standard = 1'b0;
        3: hdr.size_or_cat = 3'd4;
        4: hdr.scan_idx = 2'd1;
        5: hdr.tq_bypass = 1'b1;
        6, 8: begin
          hdr.cbf = 1'b0;
          hdr.sb_count = '0;
          hdr.bitmap = '0;
        end
        default: begin
          hdr.bitmap[5] = 1'b1;
          hdr.sb_count = hdr.sb_count + 1;
        end
      endcase
      beats[0] = slp_beat_t'(hdr);
      if (k == 8) beats = beats[0:0];
      items.delete();
      items.push_back(slp_rdo_item::residual(blk.resid()));
      foreach (beats[b]) items.push_back(slp_rdo_item::record_beat(beats[b]));
      record_case(StdHevc, $sformatf("header case %0d", k), RdoCodeRecordField, items);
    end

    // a listed sub-block without a nonzero coefficient
    blk = dense_block(3, 30);
    beats.delete();
    blk.records(beats);
    beats[3] = '0;
    beats[4] = '0;
    items.delete();
    items.push_back(slp_rdo_item::residual(blk.resid()));
    foreach (beats[b]) items.push_back(slp_rdo_item::record_beat(beats[b]));
    record_case(StdHevc, "an empty listed sub-block", RdoCodeRecordEmpty, items);

    // sign hiding parity: all sixteen levels 1, sum even, and the hidden sign negative
    blk = slp_block::hevc(2, 0, 0, 0, 31);
    for (int unsigned y = 0; y < 4; y++) for (int unsigned x = 0; x < 4; x++) blk.set(x, y, 1);
    blk.set(0, 0, -1);
    items.delete();
    items.push_back(slp_rdo_item::regular(HevcCbfLuma, 1));
    block(blk, items);
    record_case(StdHevc, "a sign hiding parity violation", RdoCodeSignParity, items);

    // H.264 blocks: a coefficient in the unused slot of an AC block and of a chroma DC
    // block, a listed block without a nonzero coefficient, and cbf 0 with a listed block
    setup(StdAvc);
    for (int unsigned k = 0; k < 4; k++) begin
      case (k)
        0: begin
          blk = slp_block::avc(1, 3, 0, 41 + k);
          blk.coef[5] = 2;
          blk.coef[0] = 1;
        end
        1: begin
          blk = slp_block::avc(3, 0, 2, 41 + k);
          blk.coef[1] = -1;
          blk.coef[6] = 1;
        end
        default: begin
          blk = slp_block::avc(2, 9, 0, 41 + k);
          blk.coef[4] = 3;
        end
      endcase
      beats.delete();
      blk.records(beats);
      hdr = slp_rec_hdr_t'(beats[0]);
      if (k == 2) begin
        beats[1] = '0;
        beats[2] = '0;
      end
      if (k == 3) begin
        hdr.cbf = 1'b0;
        beats[0] = slp_beat_t'(hdr);
      end
      items.delete();
      items.push_back(slp_rdo_item::residual(blk.resid()));
      foreach (beats[b]) items.push_back(slp_rdo_item::record_beat(beats[b]));
      record_case(StdAvc, $sformatf("H.264 block case %0d", k), (k == 2) ? RdoCodeRecordEmpty :
                                                                      RdoCodeRecordField, items);
    end

    // H.264 header that disagrees with its residual item
    blk = gen().avc_block(2, 5, 0, 40);
    blk.coef[1] = 3;
    beats.delete();
    blk.records(beats);
    hdr = slp_rec_hdr_t'(beats[0]);
    hdr.blk_idx = 4'd6;
    beats[0] = slp_beat_t'(hdr);
    items.delete();
    items.push_back(slp_rdo_item::residual(blk.resid()));
    foreach (beats[b]) items.push_back(slp_rdo_item::record_beat(beats[b]));
    record_case(StdAvc, "an H.264 header of another block", RdoCodeRecordField, items);
    tb_rdo.u_env.host.check_registers("record errors");
  endtask

  // table load of the test's own, with the interrupt and status it must leave
  task automatic table_load(input bit want_ok, input string what);
    logic [ApbDataW-1:0] irq;
    logic [ApbDataW-1:0] status;
    int unsigned waited;
    tb_rdo.u_mem.write_bytes(RdoTableAddr, tb_rdo.u_env.image);
    tb_rdo.u_env.host.reg_write(RdoRegTableBaseLo, RdoTableAddr[31:0]);
    tb_rdo.u_env.host.reg_write(RdoRegTableBaseHi, 32'(RdoTableAddr[39:32]));
    tb_rdo.u_env.host.reg_write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
    waited = 0;
    forever begin
      tb_rdo.u_env.host.reg_read(RdoRegIrqStatus, irq);
      if (irq[RdoIrqTableDone] || irq[RdoIrqTableError] || waited > 50_000) break;
      tb_rdo.u_env.host.cycles(8);
      waited += 8;
    end
    tb_rdo.u_env.host.reg_read(RdoRegStatus, status);
    if (want_ok)
      check(irq[RdoIrqTableDone] && !irq[RdoIrqTableError] && status[RdoStatusTablesValid],
            $sformatf("%s: IRQ_STATUS %h STATUS %h after a good load", what, irq, status));
    else
      check(!irq[RdoIrqTableDone] && irq[RdoIrqTableError] && !status[RdoStatusTablesValid] &&
            !status[RdoStatusTableLoading], $sformatf(
            "%s: IRQ_STATUS %h STATUS %h after a failed load", what, irq, status));
  endtask

  // setup fields, alignment, check order and sets that fail to load
  task automatic setup_errors();
    slp_rdo_item list[$];
    longint unsigned addr;
    byte unsigned kept[$];
    byte unsigned seen[$];

    // before any table load: check order of alignment and tables, a save without a base
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_mem.fill(addr, NumCtx, 8'h5A);
    tb_rdo.u_mem.read_bytes(addr, NumCtx, kept);
    list.push_back(slp_rdo_item::setup(StdHevc, 0, 52, RdoSrcSaved, addr + 16));
    list.push_back(slp_rdo_item::setup(StdHevc, 0, 20, RdoSrcSaved, addr + 256));
    list.push_back(slp_rdo_item::setup(StdHevc, 0, 20, RdoSrcSaved, addr));
    list.push_back(slp_rdo_item::setup(StdAvc, 0, 20, RdoSrcKeep));
    send_and_drain(list);
    tb_rdo.u_env.host.load_tables();
    list.delete();
    list.push_back(slp_rdo_item::save(addr));
    list.push_back(slp_rdo_item::setup(StdAvc, 1, 20, RdoSrcKeep));
    list.push_back(slp_rdo_item::save(addr));
    send_and_drain(list);
    tb_rdo.u_mem.read_bytes(addr, NumCtx, seen);
    check(seen == kept, "a save without a valid base wrote memory");

    // a base to keep, then every field out of range
    start(StdHevc);
    list.delete();
    clean_decision(StdHevc, list);
    send_and_drain(list);
    list.delete();
    list.push_back(slp_rdo_item::setup(2, 0, 20));
    list.push_back(slp_rdo_item::setup(3, 0, 20));
    list.push_back(slp_rdo_item::setup(StdHevc, 0, 52));
    list.push_back(slp_rdo_item::setup(StdAvc, 0, 63));
    list.push_back(slp_rdo_item::setup(StdHevc, 3, 20));
    list.push_back(slp_rdo_item::setup(StdAvc, 1, 20, 3));
    list.push_back(slp_rdo_item::setup(StdHevc, 1, 20, RdoSrcInit, 0, 0, 1));
    list.push_back(slp_rdo_item::setup(StdAvc, 1, 20, RdoSrcInit, 0, 1, 0));
    list.push_back(slp_rdo_item::setup(StdAvc, 3, 20, 3, addr + 1));
    with_clean(StdHevc, list);

    // alignment of saved-set setups and saves; an initial-state setup ignores the address
    list.delete();
    list.push_back(slp_rdo_item::setup(StdHevc, 1, 20, RdoSrcSaved, addr + 16, 1));
    list.push_back(slp_rdo_item::setup(StdHevc, 1, 20, RdoSrcSaved, addr + 511, 1));
    list.push_back(slp_rdo_item::save(addr + 32));
    list.push_back(slp_rdo_item::save(addr + 256));
    with_clean(StdHevc, list);
    list.delete();
    list.push_back(slp_rdo_item::setup(StdHevc, HevcInit, HevcQp, RdoSrcInit, addr + 48, 1));
    with_clean(StdHevc, list);

    // a failed setup leaves the standard and base of the one before
    list.delete();
    list.push_back(setup_item(StdAvc));
    clean_decision(StdAvc, list);
    list.push_back(slp_rdo_item::setup(StdHevc, 1, 20, RdoSrcInit, 0, 0, 1));
    with_clean(StdAvc, list);
    tb_rdo.u_env.host.check_registers("setup errors");
  endtask

  // AXI error responses on set reads, save writes and table loads
  task automatic axi_errors();
    slp_rdo_item list[$];
    longint unsigned addr;
    longint unsigned init_addr;
    longint unsigned save_addr;
    logic [ApbDataW-1:0] value;
    logic [1:0] resp;

    start(StdHevc);
    list.delete();
    clean_decision(StdHevc, list);
    send_and_drain(list);
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_env.host.save(addr);
    tb_rdo.u_env.host.drain();

    for (int unsigned k = 0; k < 2; k++) begin
      resp = (k == 0) ? AxiRespSlvErr : AxiRespDecErr;

      // a saved set read fails: the base is invalid until the next good setup
      tb_rdo.u_mem.add_fault(addr + 256 * k, addr + 256 * k + 15, 0, resp, 1);
      tb_rdo.u_env.model.next_read_outcome = RdoCodeAxiRead;
      list.delete();
      list.push_back(slp_rdo_item::setup(StdHevc, 0, 0, RdoSrcSaved, addr, 1));
      list.push_back(dec_begin());
      whole_candidate(StdHevc, list);
      list.push_back(slp_rdo_item::dec_end());
      list.push_back(slp_rdo_item::save(tb_rdo.u_env.host.take_set()));
      send_and_drain(list);
      tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
      check(!value[RdoStatusBaseValid], $sformatf("STATUS %h after a failed set read", value));

      // an initial-state block read fails the same way
      init_addr = RdoTableAddr + init_block_offset(StdAvc, AvcInit, AvcQp);
      tb_rdo.u_mem.add_fault(init_addr + 400, init_addr + 415, 0, resp, 1);
      tb_rdo.u_env.model.next_read_outcome = RdoCodeAxiRead;
      list.delete();
      list.push_back(setup_item(StdAvc));
      list.push_back(dec_begin());
      whole_candidate(StdAvc, list);
      list.push_back(slp_rdo_item::dec_end());
      send_and_drain(list);

      // a save write fails: the base stays, and the next save writes it whole
      setup(StdHevc);
      list.delete();
      clean_decision(StdHevc, list);
      send_and_drain(list);
      save_addr = tb_rdo.u_env.host.take_set();
      tb_rdo.u_mem.add_fault(save_addr + 256 * (1 - k), save_addr + 256 * (1 - k) + 255, 1, resp,
                             1);
      tb_rdo.u_env.model.next_write_outcome = RdoCodeAxiWrite;
      tb_rdo.u_env.host.save(save_addr);
      list.delete();
      clean_decision(StdHevc, list);
      send_and_drain(list);
      tb_rdo.u_env.host.save(save_addr);
      tb_rdo.u_env.host.drain();
      check_saved(save_addr, "save after a write error");
      tb_rdo.u_mem.clear_faults();
    end

    // a table load that fails, then requests against invalid tables
    tb_rdo.u_mem.add_fault(RdoTableAddr + 384, RdoTableAddr + 399, 0, AxiRespSlvErr, 1);
    table_load(0, "table load with a read error");
    tb_rdo.u_env.model.table_load(0);
    list.delete();
    list.push_back(setup_item(StdHevc));
    list.push_back(dec_begin());
    whole_candidate(StdHevc, list);
    list.push_back(slp_rdo_item::dec_end());
    send_and_drain(list);
    tb_rdo.u_env.host.check_registers("table load error");
    tb_rdo.u_env.host.reg_write(RdoRegIrqStatus, 32'(1) << RdoIrqTableError);
    tb_rdo.u_env.model.irq_table_error = 0;
    tb_rdo.u_env.host.load_tables();
    setup(StdHevc);

    // a table load while results are held is rejected, and the tables stay valid
    channel_hold[StretchRsp] = 1;
    list.delete();
    clean_decision(StdHevc, list);
    tb_rdo.u_env.host.send(list);
    tb_rdo.u_env.host.cycles(200);
    tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
    check(value[RdoStatusBusy], $sformatf("STATUS %h with results held", value));
    tb_rdo.u_env.host.reg_write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
    tb_rdo.u_env.model.table_load_rejected();
    tb_rdo.u_env.host.cycles(20);
    tb_rdo.u_env.host.reg_read(RdoRegIrqStatus, value);
    check(value[RdoIrqTableError] && !value[RdoIrqTableDone], $sformatf(
          "IRQ_STATUS %h after a table load while busy", value));
    tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
    check(value[RdoStatusTablesValid] && !value[RdoStatusTableLoading], $sformatf(
          "STATUS %h after a rejected table load", value));
    channel_hold[StretchRsp] = 0;
    tb_rdo.u_env.host.drain();
    list.delete();
    with_clean(StdHevc, list);
    tb_rdo.u_env.host.check_registers("axi errors");
  endtask

  // the pin reset of the block, the memory and both streams, and of the model
  task automatic pin_reset_all();
    tb_rdo.u_mem.clear_faults();
    tb_rdo.pin_reset();
    tb_rdo.u_env.model.reset();
    tb_rdo.u_env.host.cycles(4);
  endtask

  // a save write, a set read and a table load that memory never answers
  task automatic bus_timeout();
    slp_rdo_item list[$];
    longint unsigned addr;
    longint unsigned reads;
    longint unsigned writes;
    logic [ApbDataW-1:0] value;

    // with BUS_TIMEOUT at 0 a set read that takes 1,500 cycles is waited for
    tb_rdo.u_env.host.reg_write(RdoRegBusTimeout, 0);
    start(StdHevc);
    list.delete();
    clean_decision(StdHevc, list);
    send_and_drain(list);
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_env.host.put_set(addr, tb_rdo.u_env.model.base);
    tb_rdo.u_mem.add_fault(addr, addr + NumCtx - 1, 0, AxiRespOkay, 2, 0, 1500);
    list.delete();
    list.push_back(slp_rdo_item::setup(StdHevc, 0, 0, RdoSrcSaved, addr, 1));
    clean_decision(StdHevc, list);
    send_and_drain(list);
    tb_rdo.u_env.host.check_registers("slow read without a bus timeout");
    pin_reset_all();

    for (int unsigned phase = 0; phase < 3; phase++) begin
      tb_rdo.u_env.host.reg_write(RdoRegBusTimeout, ShortTimeout);
      tb_rdo.u_env.host.reg_write(RdoRegIrqEnable, 32'(1) << RdoIrqBusHang);
      if (phase != 2) begin
        start(StdHevc);
        list.delete();
        clean_decision(StdHevc, list);
        send_and_drain(list);
      end
      addr = tb_rdo.u_env.host.take_set();
      case (phase)
        0: begin
          tb_rdo.u_mem.add_fault(addr, addr + NumCtx - 1, 1, AxiRespOkay, -1, 1);
          tb_rdo.u_env.model.next_write_outcome = RdoCodeBusTimeout;
          tb_rdo.u_env.host.save(addr);
        end
        1: begin
          tb_rdo.u_env.host.put_set(addr, tb_rdo.u_env.model.base);
          tb_rdo.u_mem.add_fault(addr, addr + NumCtx - 1, 0, AxiRespOkay, -1, 1);
          tb_rdo.u_env.model.next_read_outcome = RdoCodeBusTimeout;
          tb_rdo.u_env.host.setup_saved(StdHevc, addr, 1);
        end
        default: begin
          tb_rdo.u_mem.add_fault(RdoTableAddr + 256, RdoTableAddr + 643, 0, AxiRespOkay, -1, 1);
          table_load(0, "table load timed out");
          tb_rdo.u_env.model.table_load(0, 1);
        end
      endcase
      tb_rdo.u_env.host.drain();
      tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
      check(value[RdoStatusBusHang], $sformatf("phase %0d: STATUS %h after the time-out", phase,
                                                value));
      tb_rdo.u_env.host.cycles(4);
      check(tb_rdo.irq === 1'b1, $sformatf("phase %0d: irq low with BUS_HANG enabled", phase));

      // hung: setups that read and saves answer without a bus access, loads are rejected
      reads = tb_rdo.u_mem.read_bursts;
      writes = tb_rdo.u_mem.write_bursts;
      list.delete();
      list.push_back(setup_item(StdHevc));
      // A save is sent only while the base is valid, because the specification gives a save
      // with an invalid base after a hang both RdoErrBase and RdoErrBusTimeout.
      if (phase == 0) list.push_back(slp_rdo_item::save(tb_rdo.u_env.host.take_set()));
      list.push_back(slp_rdo_item::setup(StdHevc, HevcInit, HevcQp, RdoSrcKeep, 0, 1));
      list.push_back(dec_begin());
      whole_candidate(StdHevc, list);
      whole_candidate(StdHevc, list);
      list.push_back(slp_rdo_item::dec_end());
      list.push_back(slp_rdo_item::setup(StdHevc, 0, 0, RdoSrcSaved, addr, 1));
      send_and_drain(list);
      tb_rdo.u_env.host.reg_write(RdoRegIrqStatus, 32'(1) << RdoIrqTableError);
      tb_rdo.u_env.host.reg_write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
      tb_rdo.u_env.model.table_load_rejected();
      tb_rdo.u_env.host.cycles(50);
      tb_rdo.u_env.host.reg_read(RdoRegIrqStatus, value);
      check(value[RdoIrqTableError] && !value[RdoIrqTableDone], $sformatf(
            "phase %0d: IRQ_STATUS %h after a table load on a hung bus", phase, value));
      check(tb_rdo.u_mem.read_bursts == reads && tb_rdo.u_mem.write_bursts == writes, $sformatf(
            "phase %0d: %0d reads and %0d writes issued after the bus hung", phase,
            tb_rdo.u_mem.read_bursts - reads, tb_rdo.u_mem.write_bursts - writes));
      tb_rdo.u_env.host.check_registers($sformatf("bus hang phase %0d", phase));

      // only the pin reset clears it
      pin_reset_all();
      tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
      check(value == 0, $sformatf("phase %0d: STATUS %h after the pin reset", phase, value));
      start(StdHevc);
      list.delete();
      clean_decision(StdHevc, list);
      send_and_drain(list);
      tb_rdo.u_env.host.check_registers($sformatf("after the bus hang of phase %0d", phase));
      pin_reset_all();
    end
  endtask

  // FIRST_ERROR capture, its clear, the counters and their clear
  task automatic counters();
    slp_rdo_item list[$];
    logic [ApbDataW-1:0] value;

    start(StdHevc);
    list.push_back(any_item(RdoOpRegular));
    clean_decision(StdHevc, list);
    list.push_back(dec_begin());
    open_candidate(StdHevc, list);
    list.push_back(slp_rdo_item::regular(HevcNumCtx + 3, 1));
    list.push_back(slp_rdo_item::cand_end());
    list.push_back(slp_rdo_item::dec_end());
    send_and_drain(list);
    tb_rdo.u_env.host.check_registers("first error outside a decision");

    // the interrupt line follows IRQ_STATUS and IRQ_ENABLE
    check(tb_rdo.irq === 1'b0, "irq high with IRQ_ENABLE at 0");
    tb_rdo.u_env.host.reg_write(RdoRegIrqEnable, 32'(1) << RdoIrqError);
    tb_rdo.u_env.host.cycles(2);
    check(tb_rdo.irq === 1'b1, "irq low with ERROR set and enabled");

    // clear the capture and the interrupt, then an error inside a decision
    tb_rdo.u_env.host.reg_write(RdoRegFirstError, 32'(1) << RdoFirstErrorValid);
    tb_rdo.u_env.model.first_valid = 0;
    tb_rdo.u_env.host.reg_write(RdoRegIrqStatus, 32'(1) << RdoIrqError);
    tb_rdo.u_env.model.irq_error = 0;
    tb_rdo.u_env.host.cycles(2);
    check(tb_rdo.irq === 1'b0, "irq high after ERROR was cleared");
    tb_rdo.u_env.host.check_registers("first error cleared");
    list.delete();
    clean_decision(StdHevc, list);
    send_and_drain(list);
    tb_rdo.u_env.host.reg_read(RdoRegFirstError, value);
    check(value == 0, $sformatf("FIRST_ERROR %h after clean decisions", value));
    list.delete();
    list.push_back(dec_begin());
    whole_candidate(StdHevc, list);
    list.push_back(any_item(13));
    list.push_back(slp_rdo_item::bypass(0, 0));
    open_candidate(StdHevc, list);
    list.push_back(slp_rdo_item::dec_end());
    send_and_drain(list);
    check(tb_rdo.irq === 1'b1, "irq low after a new error");
    tb_rdo.u_env.host.check_registers("first error inside a decision");

    // the counters restart from zero, and the capture is kept
    tb_rdo.u_env.host.reg_write(RdoRegCtrl, 32'(1) << RdoCtrlCountClear);
    tb_rdo.u_env.model.clear_counts();
    tb_rdo.u_env.host.check_registers("counters cleared");
    tb_rdo.u_env.host.reg_read(RdoRegCtrl, value);
    check(value == 0, $sformatf("CTRL reads %h", value));
    for (int unsigned d = 0; d < 4; d++) begin
      list.delete();
      if (d == 2) list.push_back(setup_item(StdAvc));
      clean_decision((d >= 2) ? StdAvc : StdHevc, list);
      if (d == 1) list.push_back(slp_rdo_item::cand_end());
      send_and_drain(list);
    end
    tb_rdo.u_env.host.check_registers("counters after the clear");
  endtask

  // results held until the request stream stops, then taken in stretches
  task automatic result_hold();
    slp_rdo_item list[$];
    longint unsigned addr;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned accepted;
    longint unsigned waited;
    logic [ApbDataW-1:0] value;

    start(StdHevc);

    // a save and a setup behind results that are not taken issue no burst
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_env.host.save(addr);
    tb_rdo.u_env.host.drain();
    channel_hold[StretchRsp] = 1;
    reads = tb_rdo.u_mem.read_bursts;
    writes = tb_rdo.u_mem.write_bursts;
    list.delete();
    clean_decision(StdHevc, list);
    list.push_back(slp_rdo_item::save(addr + NumCtx));
    list.push_back(slp_rdo_item::setup(StdHevc, 0, 0, RdoSrcSaved, addr, 1));
    tb_rdo.u_env.host.send(list);
    tb_rdo.u_env.host.cycles(1500);
    check(tb_rdo.u_mem.read_bursts == reads && tb_rdo.u_mem.write_bursts == writes, $sformatf(
          "%0d reads and %0d writes issued while earlier results were not taken",
          tb_rdo.u_mem.read_bursts - reads, tb_rdo.u_mem.write_bursts - writes));
    channel_hold[StretchRsp] = 0;
    tb_rdo.u_env.host.drain();
    check_saved(addr + NumCtx, "save behind held results");

    channel_hold[StretchRsp] = 1;
    req_cfg.gap_pct = 0;
    for (int unsigned d = 0; d < 40; d++) begin
      list.delete();
      list.push_back(dec_begin(d % 2));
      for (int unsigned c = 0; c < 6; c++) begin
        list.push_back(slp_rdo_item::cand_begin(gen().below(3000)));
        list.push_back(slp_rdo_item::regular(gen().below(HevcNumCtx), gen().chance(50)));
        list.push_back(slp_rdo_item::cand_end());
      end
      list.push_back(slp_rdo_item::dec_end());
      tb_rdo.u_env.host.send(list);
    end

    // the stream must stop with items left and nothing may be lost
    waited = 0;
    do begin
      accepted = tb_rdo.u_req.accepted;
      tb_rdo.u_env.host.cycles(300);
      waited += 300;
    end while (tb_rdo.u_req.accepted != accepted && waited < 100_000);
    check(tb_rdo.u_req.accepted == accepted && tb_rdo.u_req.queue.size() != 0, $sformatf(
          "request stream still taking items with every result held (%0d left)",
          tb_rdo.u_req.queue.size()));
    check(tb_rdo.req_ready === 1'b0 && tb_rdo.rsp_valid === 1'b1, $sformatf(
          "with the result queue full: request ready %b, result valid %b", tb_rdo.req_ready,
          tb_rdo.rsp_valid));
    tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
    check(value[RdoStatusBusy], $sformatf("STATUS %h with results held", value));
    note($sformatf("request stream stopped after %0d items with %0d results owed", accepted,
                   tb_rdo.u_env.model.expected.size()));

    // release in stretches
    channel_hold[StretchRsp] = 0;
    rsp_cfg.ready_pct = 40;
    stretch_cfg[StretchRsp] = '{30, 50, 400};
    tb_rdo.u_env.host.drain();
    stretches_off();
    rsp_cfg.ready_pct = 70;
    req_cfg.gap_pct = 20;
    tb_rdo.u_env.host.check_registers("result hold");
  endtask

  // a save and a setup from the same address, with the save's write responses held back
  task automatic save_setup();
    slp_rdo_item list[$];
    longint unsigned addr;

    mem_cfg = '{20, 60, 20, 60, 100, 100, 100, 0, 0, 0};
    start(StdHevc);
    addr = tb_rdo.u_env.host.take_set();
    tb_rdo.u_env.host.save(addr);
    tb_rdo.u_env.host.drain();
    for (int unsigned round = 0; round < 4; round++) begin
      list.delete();
      clean_decision(StdHevc, list);
      send_and_drain(list);

      // memory takes the set only with its B responses, which wait 2,000 cycles
      tb_rdo.u_mem.commit_at_b[RdoIdWrite] = 1;
      tb_rdo.u_mem.hold_b[RdoIdWrite] = 1;
      list.delete();
      list.push_back(slp_rdo_item::save(addr));
      list.push_back(slp_rdo_item::setup(StdHevc, 0, 0, RdoSrcSaved, addr, 1));
      list.push_back(dec_begin(round % 2));
      whole_candidate(StdHevc, list);
      whole_candidate(StdHevc, list);
      list.push_back(slp_rdo_item::dec_end());
      tb_rdo.u_env.host.send(list);
      tb_rdo.u_env.host.cycles(2000);
      check(tb_rdo.u_env.model.expected.size() == 5, $sformatf(
            "round %0d: %0d results owed while the save's responses are held", round,
            tb_rdo.u_env.model.expected.size()));
      tb_rdo.u_mem.hold_b[RdoIdWrite] = 0;
      tb_rdo.u_env.host.drain();
      tb_rdo.u_mem.commit_at_b[RdoIdWrite] = 0;
      check_saved(addr, $sformatf("round %0d", round));
    end

    // decisions after a save run while its write responses are held
    tb_rdo.u_mem.hold_b[RdoIdWrite] = 1;
    list.delete();
    list.push_back(slp_rdo_item::save(addr));
    list.push_back(dec_begin(0));
    whole_candidate(StdHevc, list);
    list.push_back(slp_rdo_item::dec_end());
    tb_rdo.u_env.host.send(list);
    tb_rdo.u_env.host.cycles(2000);
    check(tb_rdo.u_req.queue.size() == 0 && tb_rdo.u_env.model.expected.size() == 3, $sformatf(
          "with the save's responses held: %0d items not taken, %0d results owed",
          tb_rdo.u_req.queue.size(), tb_rdo.u_env.model.expected.size()));
    tb_rdo.u_mem.hold_b[RdoIdWrite] = 0;
    tb_rdo.u_env.host.drain();
    check_saved(addr, "save with a decision behind it");

    mem_cfg = '{1, 40, 1, 40, 70, 70, 75, 20, 20, 50};
    tb_rdo.u_env.host.check_registers("save then setup");
  endtask

  // R and J at and beyond their 32 bits, and a tie
  task automatic saturate();
    slp_rdo_item list[$];
    longint unsigned items;

    start(StdHevc);
    list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), (1 << LambdaW) - 1, 1));

    // J: a distortion at the top, then lambda times 65,536 bypass bins, just below 2^32,
    // and 65,537, just above
    list.push_back(slp_rdo_item::cand_begin(32'hFFFF_FF00));
    list.push_back(slp_rdo_item::regular(7, 1));
    list.push_back(slp_rdo_item::cand_end());
    for (int unsigned k = 0; k < 2; k++) begin
      list.push_back(slp_rdo_item::cand_begin(0));
      for (int unsigned i = 0; i < 4095 + k; i++) list.push_back(slp_rdo_item::bypass(16, i));
      list.push_back(slp_rdo_item::bypass((k == 0) ? 16 : 1, 3));
      list.push_back(slp_rdo_item::cand_end());
    end

    // R: 2^20 bypass bins cost exactly 2^32, one bin fewer does not saturate; lambda is
    // the smallest step, so J stays below its limit
    list.push_back(slp_rdo_item::dec_end());
    list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 1, 1));
    for (int unsigned k = 0; k < 2; k++) begin
      list.push_back(slp_rdo_item::cand_begin(5));
      items = (1 << 16) - 1;
      for (longint unsigned i = 0; i < items; i++) list.push_back(slp_rdo_item::bypass(16, 32'(i)));
      list.push_back(slp_rdo_item::bypass(15 + k, 1));
      list.push_back(slp_rdo_item::cand_end());
    end
    list.push_back(slp_rdo_item::dec_end());
    tb_rdo.u_env.host.drain();
    tb_rdo.u_env.host.send(list);
    for (int unsigned k = 0; k < 7; k++)
      check(tb_rdo.u_env.model.expected[k].saturated == (k inside {0, 2, 5}), $sformatf(
            "test construction: result %0d saturated %0d", k,
            tb_rdo.u_env.model.expected[k].saturated));
    tb_rdo.u_env.host.drain();

    // two candidates of equal cost: the earlier one wins
    list.delete();
    list.push_back(slp_rdo_item::dec_begin(tb_rdo.u_env.host.take_tag(), 256, 1));
    for (int unsigned k = 0; k < 3; k++) begin
      list.push_back(slp_rdo_item::cand_begin((k == 2) ? 4096 : 0));
      if (k != 2) list.push_back(slp_rdo_item::bypass(16, k));
      list.push_back(slp_rdo_item::cand_end());
    end
    list.push_back(slp_rdo_item::dec_end());
    send_and_drain(list);
    list.delete();
    with_clean(StdHevc, list);
    tb_rdo.u_env.host.check_registers("saturation");
  endtask

  // TABLE_BASE written while a load runs, and between a load and an initial-state setup
  task automatic table_base();
    slp_rdo_item list[$];
    byte unsigned other[];
    longint unsigned other_addr;
    logic [ApbDataW-1:0] value;
    int unsigned offset;

    // a second image whose costs and initial states differ from the first
    other_addr = RdoTableAddr + 40'h100_0000;
    other = tb_rdo.u_env.image;
    for (int unsigned i = CostTableOffset; i < TermCostOffset + 4; i += 2) other[i] = other[i] ^ 8'h15;
    offset = init_block_offset(StdHevc, HevcInit, HevcQp);
    for (int unsigned c = 0; c < HevcNumCtx; c++) other[offset+c] = 8'(gen().below(128));
    tb_rdo.u_mem.write_bytes(other_addr, other);

    // the running load keeps the base it started with
    mem_cfg = '{80, 120, 80, 120, 100, 100, 100, 0, 0, 0};
    tb_rdo.u_mem.write_bytes(RdoTableAddr, tb_rdo.u_env.image);
    tb_rdo.u_env.host.reg_write(RdoRegTableBaseLo, RdoTableAddr[31:0]);
    tb_rdo.u_env.host.reg_write(RdoRegTableBaseHi, 32'(RdoTableAddr[39:32]));
    tb_rdo.u_env.host.reg_write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
    tb_rdo.u_env.host.cycles(10);
    tb_rdo.u_env.host.reg_write(RdoRegTableBaseLo, other_addr[31:0]);
    tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
    check(value[RdoStatusTableLoading], $sformatf("STATUS %h: the load ended before the write", value));
    do begin
      tb_rdo.u_env.host.cycles(16);
      tb_rdo.u_env.host.reg_read(RdoRegIrqStatus, value);
    end while (!value[RdoIrqTableDone] && !value[RdoIrqTableError]);
    check(value[RdoIrqTableDone] && !value[RdoIrqTableError], $sformatf(
          "IRQ_STATUS %h after a load whose base was written", value));
    tb_rdo.u_env.model.table_load();
    mem_cfg = '{1, 40, 1, 40, 70, 70, 75, 20, 20, 50};

    // an initial-state setup reads the blocks at the TABLE_BASE of its time
    tb_rdo.u_env.model.set_image(other);
    setup(StdHevc);
    tb_rdo.u_env.model.set_image(tb_rdo.u_env.image);
    list.delete();
    clean_decision(StdHevc, list);
    send_and_drain(list);
    tb_rdo.u_env.host.reg_write(RdoRegTableBaseLo, RdoTableAddr[31:0]);
    list.delete();
    list.push_back(setup_item(StdHevc));
    clean_decision(StdHevc, list);
    send_and_drain(list);
    tb_rdo.u_env.host.check_registers("table base");
    load_meets_item();
  endtask

  slp_rdo_req_t met_item;

  // A table load command whose access phase ends in the cycle that the idle block takes
  // a decision begin is rejected. The design may instead hold the item back in that
  // cycle, and then the load runs first. The item is forced onto the stream from the
  // access phase until it is taken.
  task automatic load_meets_item();
    slp_rdo_item list[$];
    slp_rdo_item item;
    logic [ApbDataW-1:0] value;
    longint unsigned taken;
    bit rejected;

    tb_rdo.u_env.host.reg_write(RdoRegIrqStatus, '1);
    tb_rdo.u_env.model.irq_error = 0;
    tb_rdo.u_env.model.irq_table_error = 0;
    tb_rdo.u_env.host.cycles(4);
    item = dec_begin();
    met_item = to_req(item, tb_rdo.u_env.rng);
    tb_rdo.u_apb.idle_pct = 0;
    @(posedge tb_rdo.clk_i);
    fork
      tb_rdo.u_apb.write(RdoRegCtrl, 32'(1) << RdoCtrlTableLoad);
      begin
        // forced between edges, so the block first sees the item at the write's edge
        @(posedge tb_rdo.clk_i);
        @(negedge tb_rdo.clk_i);
        force tb_rdo.req = met_item;
        force tb_rdo.req_valid = 1'b1;
        do @(posedge tb_rdo.clk_i); while (tb_rdo.req_ready !== 1'b1);
        taken = cycle;
        @(negedge tb_rdo.clk_i);
        force tb_rdo.req_valid = 1'b0;
        @(negedge tb_rdo.clk_i);
        release tb_rdo.req_valid;
        release tb_rdo.req;
      end
    join
    rejected = taken == tb_rdo.u_apb.last_done_cycle;
    note($sformatf("decision begin taken %0d cycles after the CTRL write",
                   taken - tb_rdo.u_apb.last_done_cycle));
    if (rejected) tb_rdo.u_env.model.table_load_rejected();
    else tb_rdo.u_env.model.table_load();
    tb_rdo.u_env.model.item(item);
    tb_rdo.u_env.host.cycles(20);
    tb_rdo.u_env.host.reg_read(RdoRegIrqStatus, value);
    check(value[RdoIrqTableError] == rejected && value[RdoIrqTableDone] == !rejected, $sformatf(
          "IRQ_STATUS %h after a table load with an item taken %0d cycles after it", value,
          taken - tb_rdo.u_apb.last_done_cycle));
    tb_rdo.u_env.host.reg_read(RdoRegStatus, value);
    check(value[RdoStatusTablesValid] && !value[RdoStatusTableLoading], $sformatf(
          "STATUS %h after a table load with an item taken at its write", value));
    tb_rdo.u_env.host.reg_write(RdoRegIrqStatus, 32'(1) << RdoIrqTableDone);
    tb_rdo.u_env.model.irq_table_done = 0;

    // the decision goes on from the item that was taken
    list.delete();
    whole_candidate(StdHevc, list);
    whole_candidate(StdHevc, list);
    list.push_back(slp_rdo_item::dec_end());
    send_and_drain(list);
    tb_rdo.u_env.host.check_registers("table load in the cycle of an item");
  endtask

endmodule

bind tb_rdo slp_rdo_test_err u_slp_rdo_test_err ();
