module slp_test_repair_order;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  localparam int unsigned MemLatency = 3;
  localparam int unsigned RandomJobs = 24;

  // one coefficient at every third scan position of a 32x32 block
  localparam int unsigned LargeLog2 = 5;
  localparam int unsigned CoefStride = 3;

  typedef enum int {
    FaultBypassCount,
    FaultRawCount,
    FaultTermKind,
    FaultResidField,
    FaultUnitFirst,
    FaultOpCode,
    FaultBegin,
    FaultNextBegin,
    FaultMarker,
    FaultUnderrun,
    FaultEmpty,
    FaultParity,
    FaultKinds
  } fault_e;

  // the request kinds are errors of both builds, the record kinds of the encoder
  localparam int unsigned RequestFaults = int'(FaultMarker);

  // A failing job and the bounds of its bin and record counts. A request error is
  // found before any bin of its own, so both bounds are the model's counts. A record
  // error can be found before the first bin of its block or after some of them, so
  // its counts lie between the clean script coded up to the block and through it.
  class order_case;
    string name;
    slp_tb_job job;
    slp_job_stats_t low;
    slp_job_stats_t high;
  endclass

  order_case cases[$];
  int unsigned job_count;
  int unsigned fault_seen[FaultKinds];

  task automatic run(input string name, output bit found);
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 0;
    found = 1;
    case (name)
      "order_request_cut": order_request_cut();
      "order_block_cut": order_block_cut();
      "order_record_cut": order_record_cut();
      "order_record_count": order_record_count();
      "order_random": order_random();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  // memory latency of 3 cycles, requests back to back, responses taken at once
  task automatic stream_start();
    cases.delete();
    foreach (fault_seen[k]) fault_seen[k] = 0;
    mem_fixed_latency(MemLatency);
    syn_cfg = '{gap_pct: 0, gap_max: 0, rsp_ready_pct: 100};
    tb_top.u_env.start();
  endtask

  task automatic require_encoder(output bit ok);
    ok = Encoder;
    if (!ok) fail("this test runs on the encoder build only");
  endtask

  // script builders
  function automatic slp_job lead_script();
    slp_job script;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
    script.add_begin();
    script.add_regular(HevcSplitCu, gen().chance(50));
    script.add_bypass(3, gen().below(8));
    script.add_regular(HevcSplitCu + 1, gen().chance(50));
    return script;
  endfunction

  function automatic void add_tail(slp_job script);
    script.add_regular(HevcSplitCu + 2, gen().chance(50));
    script.add_terminate(TermMustEnd, 1);
  endfunction

  function automatic slp_block every_third_block(int unsigned blk_tag);
    slp_block blk;
    int unsigned sb_scan[$];
    int unsigned in_scan[$];
    int unsigned sb_side;
    int unsigned sb;
    int unsigned p;
    int level;

    blk = slp_block::hevc(LargeLog2, 0, 0, 0, blk_tag);
    sb_side = blk.side() / 4;
    hevc_scan(LargeLog2 - 2, 0, sb_scan);
    hevc_scan(2, 0, in_scan);
    for (int unsigned n = 0; n < blk.coef.size(); n += CoefStride) begin
      sb = n / 16;
      p = n % 16;
      level = int'(gen().range(1, 12));
      blk.set((sb_scan[sb] % sb_side) * 4 + in_scan[p] % 4,
              (sb_scan[sb] / sb_side) * 4 + in_scan[p] / 4, gen().chance(50) ? -level : level);
    end
    return blk;
  endfunction

  // a request that ends the running job with ErrRequest
  function automatic slp_syn_req_t bad_request(slp_job script, fault_e kind);
    slp_syn_req_t req;
    slp_resid_t   resid;
    case (kind)
      FaultBypassCount: begin
        req = script.blank(SynBypass);
        req.count = gen().chance(50) ? 5'd0 : 5'(gen().range(17, 31));
        req.value = 16'(gen().next());
      end
      FaultRawCount: begin
        req = script.blank(SynRaw);
        req.count = 5'(gen().range(17, 31));
        req.value = 16'(gen().next());
      end
      FaultTermKind: begin
        req = script.blank(SynTerminate);
        req.term = slp_term_e'(2'd3);
        req.value = 16'(gen().below(2));
      end
      FaultResidField: begin
        req = script.blank(SynResidual);
        resid = '0;
        resid.blk_tag = BlkTagW'(gen().next());
        if (script.standard == StdHevc) begin
          resid.log2_size = Log2SizeW'(gen().range(2, 5));
          resid.c_idx = 2'(gen().below(3));
          resid.scan_idx = 2'(gen().below(3));
          case (gen().below(
              3
          ))
            0:
            resid.log2_size = gen().chance(50) ? Log2SizeW'(gen().below(2)) :
                Log2SizeW'(gen().range(6, 7));
            1: resid.c_idx = 2'd3;
            default: resid.scan_idx = 2'd3;
          endcase
        end else begin
          case (gen().below(
              3
          ))
            0: resid.cat = 3'(gen().range(5, 7));
            1: begin
              resid.cat   = 3'(gen().range(3, 4));
              resid.c_idx = gen().chance(50) ? 2'd0 : 2'd3;
            end
            default: begin
              resid.cat = 3'd4;
              resid.c_idx = 2'(gen().range(1, 2));
              resid.blk_idx = 4'(gen().range(4, 15));
            end
          endcase
        end
        req.resid = resid;
      end
      FaultUnitFirst: begin
        req = script.blank(SynResidual);
        resid = '0;
        resid.cat = 3'd2;
        resid.blk_idx = 4'(gen().below(16));
        req.resid = resid;
      end
      FaultOpCode: req = script.blank(slp_syn_op_e'(4'(gen().range(9, 15))));
      default: req = script.blank(SynBegin);
    endcase
    return req;
  endfunction

  // a copy of the script with the request at index at, or cut there when the next
  // job's begin stands for it
  function automatic slp_job insert_fault(slp_job whole, int unsigned at, fault_e kind);
    slp_job cut;
    cut = whole.copy();
    cut.items.delete();
    foreach (whole.items[i]) begin
      if (i == at) begin
        if (kind == FaultNextBegin) break;
        cut.add(bad_request(whole, kind));
      end
      cut.add(whole.items[i].req, (whole.items[i].blk == null) ? null : whole.items[i].blk.copy());
    end
    if (kind == FaultNextBegin) cut.cut_code = ErrRequest;
    return cut;
  endfunction

  // Room for every byte of the clean script, so that an encoder job never overflows
  // by the bytes its pipeline holds when the error is found.
  function automatic void set_capacity(slp_job whole, slp_job cut);
    byte unsigned bytes[$];
    if (!Encoder) return;
    tb_top.u_env.bytes_of(whole, bytes);
    cut.slice_capacity = bytes.size() + 64;
  endfunction

  function automatic void prepare(order_case c);
    slp_result res;
    res = c.job.model_result;
    check(res.err != ErrNone && !res.not_run, $sformatf(
          "test construction: %s job %0d does not fail in the model (%s)",
          c.name,
          c.job.tag(),
          err_name(
              res.err
          )
          ));
    c.job.check_mode = JobCode;
    c.job.expect_code = res.err;
    c.job.play = 0;
    c.low = res.stats();
    c.high = c.low;
  endfunction

  // whole is tagged and placed; cut is a copy of it with one bad request
  function automatic order_case request_case(string name, slp_job whole, slp_job cut);
    order_case c;
    slp_beat_t beats[$];
    c = new();
    c.name = name;
    set_capacity(whole, cut);
    if (Encoder) begin
      whole.records(beats);
      c.job = tb_top.u_env.enc_job_records(cut, beats);
    end else begin
      c.job = tb_top.u_env.make_cut_job(whole, cut);
    end
    prepare(c);
    return c;
  endfunction

  // the clean script coded up to its residual request number block, without or with it
  function automatic slp_job_stats_t coded_to(slp_job whole, int unsigned block, bit with_block);
    slp_job prefix;
    slp_model bound;
    slp_result res;
    prefix = whole.first_items(whole.residual_item(block) + with_block);
    prefix.cut_code = ErrNone;
    prefix.slice_capacity = 0;
    bound = new();
    res   = bound.encode(prefix);
    return res.stats();
  endfunction

  // the model's own counts must lie between the bounds
  function automatic void check_model_within(order_case c);
    slp_job_stats_t res;
    res = c.job.model_result.stats();
    check(
        res.regular_bins >= c.low.regular_bins && res.regular_bins <= c.high.regular_bins &&
          res.bypass_bins >= c.low.bypass_bins && res.bypass_bins <= c.high.bypass_bins &&
          res.record_bytes >= c.low.record_bytes && res.record_bytes <= c.high.record_bytes,
        $sformatf("test construction: %s job %0d counts outside the bounds", c.name, c.job.tag()));
  endfunction

  // an encoder job whose record of residual request number block fails
  function automatic order_case record_case(string name, slp_job whole, slp_job cut,
                                            slp_beat_t beats[$], int unsigned block);
    order_case c;
    c = new();
    c.name = name;
    set_capacity(whole, cut);
    c.job = tb_top.u_env.enc_job_records(cut, beats);
    prepare(c);
    check(c.job.model_result.block_count == block + 1, $sformatf(
          "test construction: %s job %0d fails in block count %0d, not %0d",
          c.name,
          c.job.tag(),
          c.job.model_result.block_count,
          block + 1
          ));
    c.low  = coded_to(whole, block, 0);
    c.high = coded_to(whole, block, 1);

    // after a record error word 3 may include beats of later blocks read ahead
    // (interface specification, Completion record)
    c.high.record_bytes = BeatBytes * beats.size();
    check_model_within(c);
    return c;
  endfunction

  // the failing job with every response checked, then a clean job
  task automatic submit_case(order_case c);
    tb_top.u_env.submit(c.job);
    tb_top.u_env.play_checked(c.job, c.job.model_result.rsp);
    cases.push_back(c);
    tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
  endtask

  function automatic void check_case(order_case c);
    slp_tb_job job;
    slp_cmpl_t got;
    slp_cmpl_t exp;
    string where;

    job   = c.job;
    where = $sformatf("%s job %0d", c.name, job.tag());
    if (!job.done) begin
      fail($sformatf("%s: no completion record", where));
      return;
    end
    got = job.got;
    exp = job.model_result.cmpl(job.tag());
    if (got.code != exp.code || got.flags[4:0] != exp.flags[4:0]) begin
      fail($sformatf("%s: %s, expected %s", where, cmpl_image(got), cmpl_image(exp)));
      return;
    end
    tb_top.u_env.check_count(where, "blocks", got.blocks, exp.blocks);
    tb_top.u_env.check_count(where, "terminate bins", got.term_bins, exp.term_bins);
    tb_top.u_env.check_within(where, "regular bins", got.regular_bins, c.low.regular_bins, c.high.regular_bins);
    tb_top.u_env.check_within(where, "bypass bins", got.bypass_bins, c.low.bypass_bins, c.high.bypass_bins);
    tb_top.u_env.check_within(where, "record bytes", got.record_bytes, c.low.record_bytes, c.high.record_bytes);
    check(got.cycles != 0, $sformatf("%s: a job that ran reports 0 cycles", where));

    // encoder words 1 and 2 trail the coded bins by the pipeline and are not judged
    if (!Encoder) begin
      tb_top.u_env.check_count(where, "error position", got.err_pos, exp.err_pos);
      tb_top.u_env.check_count(where, "stream bytes", got.stream_bytes, exp.stream_bytes);
      tb_top.u_env.check_records(job, job.model_result.records);
    end
    tb_top.u_env.host.check_sets(job, exp);
  endfunction

  task automatic finish();
    tb_top.u_env.finish_all();
    foreach (cases[i]) check_case(cases[i]);
    note($sformatf("checked: %0d failing jobs", cases.size()));
  endtask

  // expected statuses of the case text, checked in the model's answers
  function automatic void expect_status(order_case c, int unsigned index, slp_rsp_status_e status);
    slp_result res;
    res = c.job.model_result;
    check(index < res.rsp.size() && res.rsp[index].status == status, $sformatf(
          "test construction: the model answers %s request %0d with %s, not %s",
          c.name,
          index,
          (index < res.rsp.size()) ? res.rsp[index].status.name() : "nothing",
          status.name()
          ));
  endfunction

  // the model answers the requests before first RspOk and every later one RspAborted
  function automatic void expect_cut_at(order_case c, int unsigned first, int unsigned count);
    for (int unsigned i = 0; i < count; i++)
    expect_status(c, i, (i < first) ? RspOk : RspAborted);
  endfunction

  // H.265: begin, regular, bypass of 3, regular, then a bad request or the next begin
  task automatic order_request_cut();
    fault_e kinds[4] = '{FaultBypassCount, FaultTermKind, FaultOpCode, FaultNextBegin};
    slp_job whole;
    slp_job cut;
    order_case c;

    stream_start();
    foreach (kinds[k]) begin
      whole = lead_script();
      add_tail(whole);
      tb_top.u_env.tag_script(whole);
      cut = insert_fault(whole, 4, kinds[k]);
      if (kinds[k] == FaultBypassCount) cut.items[4].req.count = 5'd0;
      if (kinds[k] == FaultOpCode) cut.items[4].req.op = slp_syn_op_e'(4'd12);
      c = request_case(kinds[k].name(), whole, cut);
      check(c.job.model_result.err == ErrRequest && c.job.model_result.block_count == 0, $sformatf(
            "test construction: %s gives %s", c.name, err_name(c.job.model_result.err)));
      expect_cut_at(c, 4, cut.items.size());
      submit_case(c);
    end
    finish();
  endtask

  // H.265: begin, regular, bypass of 3, regular, a 32x32 block, bypass of 0
  task automatic order_block_cut();
    slp_job whole;
    slp_job cut;
    order_case c;

    stream_start();
    for (int rep = 0; rep < 2; rep++) begin
      whole = lead_script();
      whole.add_residual(every_third_block(0));
      add_tail(whole);
      tb_top.u_env.tag_script(whole);
      cut = insert_fault(whole, 5, FaultBypassCount);
      cut.items[5].req.count = 5'd0;
      c = request_case($sformatf("block then bypass of 0 (%0d)", rep), whole, cut);
      check(c.job.model_result.err == ErrRequest && c.job.model_result.block_count == 1, $sformatf(
            "test construction: %s gives %s in block count %0d",
            c.name,
            err_name(
                c.job.model_result.err
            ),
            c.job.model_result.block_count
            ));
      expect_cut_at(c, 5, cut.items.size());
      submit_case(c);
    end
    finish();
  endtask

  // H.265 job of large blocks, or six 4x4 blocks, ending at end_of_slice_segment_flag
  function automatic slp_job block_script(int unsigned count, bit big_blocks);
    slp_job   script;
    slp_block blk;
    script = new(StdHevc, gen().range(0, 2), gen().range(20, 40));
    script.add_begin();
    for (int unsigned b = 0; b < count; b++) begin
      if (big_blocks) blk = every_third_block(b);
      else blk = gen().hevc_block(2, 0, gen().below(3), 0, 0, 22, b);
      script.add_residual(blk);
    end
    script.add_terminate(TermEndOfSlice, 1);
    tb_top.u_env.tag_script(script);
    return script;
  endfunction

  // four 32x32 blocks; the fourth record has a bad marker or is missing
  task automatic order_record_cut();
    slp_job whole;
    slp_job cut;
    slp_beat_t beats[$];
    int unsigned at[$];
    slp_rec_hdr_t hdr;
    order_case c;
    bit ok;

    require_encoder(ok);
    if (!ok) return;
    stream_start();
    for (int variant = 0; variant < 2; variant++) begin
      whole = block_script(4, 1);
      cut   = whole.copy();
      whole.records(beats);
      record_headers(beats, at);
      if (variant == 0) begin
        hdr = slp_rec_hdr_t'(beats[at[3]]);
        hdr.magic = 4'hC;
        beats[at[3]] = slp_beat_t'(hdr);
      end else begin
        while (beats.size() > at[3]) void'(beats.pop_back());
      end
      c = record_case(variant == 0 ? "fourth marker 0xC" : "records of three blocks", whole, cut,
                      beats, 3);
      check(c.job.model_result.err == (variant == 0 ? ErrRecordField : ErrRecordUnderrun),
            $sformatf("test construction: %s gives %s", c.name, err_name(c.job.model_result.err)));
      expect_cut_at(c, 4, cut.items.size());
      submit_case(c);
    end
    finish();
  endtask

  // six 4x4 blocks; the listed sub-block of the third holds only zeros
  task automatic order_record_count();
    slp_job whole;
    slp_job cut;
    slp_beat_t beats[$];
    int unsigned at[$];
    order_case c;
    bit ok;

    require_encoder(ok);
    if (!ok) return;
    stream_start();
    for (int rep = 0; rep < 2; rep++) begin
      whole = block_script(6, 0);
      cut   = whole.copy();
      whole.records(beats);
      record_headers(beats, at);
      beats[at[2]+1] = '0;
      beats[at[2]+2] = '0;
      c = record_case($sformatf("third sub-block empty (%0d)", rep), whole, cut, beats, 2);
      check(c.job.model_result.err == ErrRecordEmpty && c.job.model_result.block_count == 3,
            $sformatf(
            "test construction: %s gives %s in block count %0d",
            c.name,
            err_name(
                c.job.model_result.err
            ),
            c.job.model_result.block_count
            ));
      expect_cut_at(c, 3, cut.items.size());
      submit_case(c);
    end
    finish();
  endtask

  // the first significant coefficient of every sub-block whose sign is hidden, as
  // raster positions, leaving out -32768, whose negation does not fit a record
  function automatic void hidden_signs(slp_block blk, output int unsigned where[$]);
    int unsigned sb_scan[$];
    int unsigned in_scan[$];
    int unsigned sb_side;
    int unsigned pos;
    int first_p;
    int last_p;
    int unsigned first_pos;

    where.delete();
    if (blk.standard != StdHevc || blk.tq_bypass) return;
    sb_side = blk.side() / 4;
    hevc_scan(blk.log2_size - 2, blk.scan_idx, sb_scan);
    hevc_scan(2, blk.scan_idx, in_scan);
    foreach (sb_scan[s]) begin
      first_p = -1;
      last_p = -1;
      first_pos = 0;
      for (int p = 0; p < 16; p++) begin
        pos = ((sb_scan[s] / sb_side) * 4 + in_scan[p] / 4) * blk.side() +
            (sb_scan[s] % sb_side) * 4 + in_scan[p] % 4;
        if (blk.coef[pos] == 0) continue;
        if (first_p < 0) begin
          first_p   = p;
          first_pos = pos;
        end
        last_p = p;
      end
      if (first_p >= 0 && last_p - first_p > 3 && blk.coef[first_pos] != -32768)
        where.push_back(first_pos);
    end
  endfunction

  // a record fault in a random job; null when the job has no record it applies to
  function automatic order_case random_record_case(fault_e kind);
    slp_job whole;
    slp_job cut;
    slp_beat_t beats[$];
    int unsigned at[$];
    int unsigned blocks[$];
    int unsigned positions[$];
    int unsigned length;
    int unsigned block;
    int unsigned pos;
    int unsigned first;
    slp_rec_hdr_t hdr;
    slp_block blk;

    if (kind == FaultParity) begin
      whole = gen().hevc_job();
      whole.sign_hiding = 1;
      foreach (whole.items[i])
      if (whole.items[i].blk != null) hevc_apply_sign_hiding(whole.items[i].blk);
    end else begin
      whole = gen().random_job();
    end
    tb_top.u_env.tag_script(whole);
    whole.records(beats);
    record_headers(beats, at);

    // blocks the fault can apply to
    foreach (at[b]) begin
      hdr = slp_rec_hdr_t'(beats[at[b]]);
      length = 1 + SbBeats * hdr.sb_count;
      case (kind)
        FaultUnderrun: if (at[b] + length > 1) blocks.push_back(b);
        FaultEmpty: if (hdr.sb_count != 0) blocks.push_back(b);
        FaultParity: begin
          hidden_signs(whole.items[whole.residual_item(b)].blk, positions);
          if (positions.size() != 0) blocks.push_back(b);
        end
        default: blocks.push_back(b);
      endcase
    end
    if (blocks.size() == 0) return null;
    block = blocks[gen().below(blocks.size())];
    hdr = slp_rec_hdr_t'(beats[at[block]]);
    length = 1 + SbBeats * hdr.sb_count;
    cut = whole.copy();

    case (kind)
      FaultMarker: begin
        hdr.magic = 4'(gen().below(15));
        if (hdr.magic == RecordMagic) hdr.magic = 4'hF;
        beats[at[block]] = slp_beat_t'(hdr);
      end
      FaultUnderrun: begin
        first = (at[block] == 0) ? 1 : at[block];
        first = gen().chance(50) ? first : gen().range(first, at[block] + length - 1);
        while (beats.size() > first) void'(beats.pop_back());
      end
      FaultEmpty: begin
        pos = at[block] + 1 + SbBeats * gen().below(hdr.sb_count);
        beats[pos] = '0;
        beats[pos+1] = '0;
      end
      default: begin
        blk = cut.items[cut.residual_item(block)].blk;
        hidden_signs(blk, positions);
        pos = positions[gen().below(positions.size())];
        blk.coef[pos] = -blk.coef[pos];
        cut.records(beats);
      end
    endcase
    return record_case(kind.name(), whole, cut, beats, block);
  endfunction

  // a bad request at a random place of a random job
  function automatic order_case random_request_case(fault_e kind);
    slp_job whole;
    int unsigned at;
    whole = gen().random_job();
    if (kind == FaultUnitFirst && whole.standard != StdAvc) kind = FaultResidField;
    tb_top.u_env.tag_script(whole);
    at = (kind == FaultUnitFirst) ? 1 : gen().range(1, whole.items.size() - 1);
    return request_case(
        $sformatf("%s at request %0d", kind.name(), at), whole, insert_fault(whole, at, kind)
    );
  endfunction

  // Random jobs of both standards, each with one fault at a random place and followed
  // by a clean job. Every kind comes in turn.
  task automatic order_random();
    int unsigned count;
    int unsigned kinds;
    fault_e kind;
    order_case c;

    stream_start();
    count = (job_count != 0) ? job_count : RandomJobs;
    kinds = Encoder ? int'(FaultKinds) : RequestFaults;
    for (int unsigned j = 0; j < count; j++) begin
      kind = fault_e'(j % kinds);
      if (kind >= FaultMarker) begin
        c = null;
        for (int tries = 0; tries < 40 && c == null; tries++) c = random_record_case(kind);
        if (c == null) begin
          fail($sformatf("test construction: no job for %s in 40 tries", kind.name()));
          continue;
        end
      end else begin
        c = random_request_case(kind);
      end
      fault_seen[kind]++;
      submit_case(c);
    end
    finish();
    for (int k = 0; k < int'(kinds); k++) begin
      kind = fault_e'(k);
      check(fault_seen[k] != 0, $sformatf("cover: no job with %s", kind.name()));
    end
  endtask

endmodule
