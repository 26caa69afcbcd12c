// one syntax port request; blk is set for SynResidual only
class slp_item;
  slp_syn_req_t req;
  slp_block blk;

  function new(slp_syn_req_t request, slp_block block = null);
    req = request;
    blk = block;
  endfunction
endclass

// A job script: the descriptor fields and the ordered syntax port requests.
// Values in the requests and the blocks' coefficients are inputs of the encoder
// direction and are ignored by the decoder direction.
class slp_job;
  slp_std_e standard;
  int unsigned init_type;
  int unsigned slice_qp;
  bit field_pic;
  bit sign_hiding;
  bit init_saved;
  int unsigned zero_prefix;
  int unsigned tag;
  bit save_wpp;
  bit save_dep;
  longint unsigned init_addr;
  longint unsigned wpp_addr;
  longint unsigned dep_addr;
  int unsigned slice_capacity;
  int unsigned record_capacity;
  // Ends the job where its script stops: ErrRequest stands for the next job's
  // begin, ErrHostAbort for CTRL.ABORT. ErrNone leaves the job waiting.
  slp_err_e cut_code;
  slp_item items[$];

  function new(slp_std_e kind = StdHevc, int unsigned init = 0, int unsigned qp = 26,
               int unsigned job_tag = 0);
    standard = kind;
    init_type = init;
    slice_qp = qp;
    tag = job_tag;
    cut_code = ErrNone;
  endfunction

  function slp_syn_req_t blank(slp_syn_op_e op);
    slp_syn_req_t req;
    req = '0;
    req.op = op;
    req.tag = 16'(tag);
    return req;
  endfunction

  function void add(slp_syn_req_t req, slp_block blk = null);
    slp_item item;
    item = new(req, blk);
    items.push_back(item);
  endfunction

  function void add_begin();
    add(blank(SynBegin));
  endfunction

  function void add_regular(int unsigned ctx, bit value = 0);
    slp_syn_req_t req;
    req = blank(SynRegular);
    req.ctx = CtxW'(ctx);
    req.value = 16'(value);
    add(req);
  endfunction

  // count bins 1 to 16, bin j in value[j]
  function void add_bypass(int unsigned count, int unsigned value = 0);
    slp_syn_req_t req;
    req = blank(SynBypass);
    req.count = 5'(count);
    req.value = 16'(value);
    add(req);
  endfunction

  function void add_terminate(slp_term_e kind, bit value = 0, bit save_end = 0);
    slp_syn_req_t req;
    req = blank(SynTerminate);
    req.term = kind;
    req.value = 16'(value);
    req.save_end = save_end;
    add(req);
  endfunction

  function void add_unit(slp_unit_t unit);
    slp_syn_req_t req;
    req = blank(SynUnit);
    req.unit = unit;
    add(req);
  endfunction

  function void add_residual(slp_block blk);
    slp_syn_req_t req;
    req = blank(SynResidual);
    req.resid = blk.resid();
    add(req, blk);
  endfunction

  // count raw bits 0 to 16, the first bit in value[count-1]
  function void add_raw(int unsigned count, int unsigned value, bit align = 0, bit reinit = 0);
    slp_syn_req_t req;
    req = blank(SynRaw);
    req.count = 5'(count);
    req.value = 16'(value);
    req.align = align;
    req.reinit = reinit;
    add(req);
  endfunction

  function void add_snapshot(slp_snap_e kind = SnapWpp);
    slp_syn_req_t req;
    req = blank(SynSnapshot);
    req.snap = kind;
    add(req);
  endfunction

  function void add_abort(slp_err_e code);
    slp_syn_req_t req;
    req = blank(SynAbort);
    req.abort_code = code;
    add(req);
  endfunction

  function slp_desc_ctrl_t ctrl();
    slp_desc_ctrl_t value;
    value = '0;
    value.standard = 2'(standard);
    value.init_type = 2'(init_type);
    value.slice_qp = QpW'(slice_qp);
    value.field_pic = field_pic;
    value.sign_hiding = sign_hiding;
    value.init_saved = init_saved;
    value.zero_prefix = 2'(zero_prefix);
    value.tag = JobTagW'(tag);
    return value;
  endfunction

  function bit save_enabled(slp_snap_e kind);
    return (kind == SnapWpp) ? save_wpp : save_dep;
  endfunction

  function longint unsigned save_addr(slp_snap_e kind);
    return (kind == SnapWpp) ? wpp_addr : dep_addr;
  endfunction

  // descriptor words 7 to 13
  function void saved_words(ref slp_desc_t desc);
    desc.init_addr_lo = init_addr[31:0];
    desc.init_addr_hi = init_addr[39:32];
    desc.wpp_addr_lo = wpp_addr[31:0];
    desc.wpp_addr_hi = wpp_addr[39:32];
    desc.dep_addr_lo = dep_addr[31:0];
    desc.dep_addr_hi = dep_addr[39:32];
    desc.save_wpp = save_wpp;
    desc.save_dep = save_dep;
  endfunction

  // the encoder's input record stream
  function void records(output slp_beat_t beats[$]);
    beats.delete();
    foreach (items[i]) if (items[i].req.op == SynResidual) items[i].blk.records(beats);
  endfunction

  function int unsigned block_count();
    int unsigned count;
    count = 0;
    foreach (items[i]) if (items[i].req.op == SynResidual) count++;
    return count;
  endfunction

  // index of the request of residual block number block, or items.size() when the job
  // has fewer blocks
  function int unsigned residual_item(int unsigned block);
    int unsigned seen;
    seen = 0;
    foreach (items[i]) begin
      if (items[i].req.op != SynResidual) continue;
      if (seen == block) return i;
      seen++;
    end
    return items.size();
  endfunction

  function slp_job copy();
    slp_job job;
    job = new(standard, init_type, slice_qp, tag);
    job.field_pic = field_pic;
    job.sign_hiding = sign_hiding;
    job.init_saved = init_saved;
    job.zero_prefix = zero_prefix;
    job.save_wpp = save_wpp;
    job.save_dep = save_dep;
    job.init_addr = init_addr;
    job.wpp_addr = wpp_addr;
    job.dep_addr = dep_addr;
    job.slice_capacity = slice_capacity;
    job.record_capacity = record_capacity;
    job.cut_code = cut_code;
    foreach (items[i]) job.add(items[i].req, (items[i].blk == null) ? null : items[i].blk.copy());
    return job;
  endfunction

  // a copy of the job with its first count requests
  function slp_job first_items(int unsigned count);
    slp_job head;
    head = copy();
    while (head.items.size() > count) void'(head.items.pop_back());
    return head;
  endfunction
endclass

// one saved context set as the job writes it
class slp_saved_set;
  slp_snap_e kind;
  longint unsigned addr;
  slp_bank_t bank;

  function new(slp_snap_e kind, longint unsigned addr, slp_bank_t bank);
    this.kind = kind;
    this.addr = addr;
    this.bank = bank;
  endfunction

  // the 512 bytes that memory holds, bit 7 clear
  function void image(output byte unsigned bytes[$]);
    bytes.delete();
    for (int unsigned c = 0; c < NumCtx; c++) bytes.push_back(8'(bank[c]));
  endfunction
endclass

// Everything one direction of the model produces for a job.
class slp_result;
  slp_err_e err;
  int unsigned err_pos;
  int unsigned err_bit;
  int err_item;
  int err_block;
  bit not_run;
  bit unfinished;
  bit overflow;
  int unsigned bytes_needed;

  byte unsigned bytes[$];
  int unsigned stream_bytes;
  slp_syn_rsp_t rsp[$];
  slp_block blocks[$];
  slp_beat_t records[$];
  int unsigned record_bytes;

  int unsigned regular_bins;
  int unsigned bypass_bins;
  int unsigned term_bins;
  int unsigned block_count;

  slp_bank_t ctx_init;
  slp_bank_t ctx_after_block[$];
  slp_bank_t ctx_final;
  slp_saved_set saved[$];
  bit wpp_written;
  bit dep_written;
  slp_bin_t bin_trace[$];

  function new();
    err = ErrNone;
    err_item = -1;
    err_block = -1;
  endfunction

  function bit ok();
    return err == ErrNone;
  endfunction

  // The host sees an error response to a saved-set write of this kind. The job's
  // first error keeps its code, and the kind loses its completion flag.
  function void saved_write_error(slp_snap_e kind);
    if (kind == SnapWpp) wpp_written = 0;
    else dep_written = 0;
    if (err == ErrNone) err = ErrAxiWrite;
  endfunction

  // the last set written to each address, as memory holds it after the job
  function void saved_by_addr(output slp_saved_set last[longint unsigned]);
    last.delete();
    foreach (saved[i]) last[saved[i].addr] = saved[i];
  endfunction

  static function logic [15:0] saturate16(int unsigned count);
    return (count > 65535) ? 16'hFFFF : 16'(count);
  endfunction

  function slp_job_stats_t stats();
    slp_job_stats_t value;
    value.regular_bins = regular_bins;
    value.bypass_bins = bypass_bins;
    value.term_bins = saturate16(term_bins);
    value.blocks = saturate16(block_count);
    value.stream_bytes = stream_bytes;
    value.record_bytes = record_bytes;
    return value;
  endfunction

  // the completion record without the cycle count
  function slp_cmpl_t cmpl(int unsigned tag);
    slp_cmpl_t value;
    value = '0;
    value.tag = JobTagW'(tag);
    value.code = err;
    value.flags[CmplFlagError] = (err != ErrNone);
    value.flags[CmplFlagOverflow] = overflow;
    value.flags[CmplFlagNotRun] = not_run;
    value.flags[CmplFlagWppSaved] = wpp_written;
    value.flags[CmplFlagDepSaved] = dep_written;
    value.err_pos = err_pos;
    value.stream_bytes = (overflow && err == ErrStreamOverflow) ? bytes_needed : stream_bytes;
    value.record_bytes = record_bytes;
    value.regular_bins = regular_bins;
    value.bypass_bins = bypass_bins;
    value.term_bins = saturate16(term_bins);
    value.blocks = saturate16(block_count);
    return value;
  endfunction
endclass
