package slp_tb_pkg;

  import slp_pkg::*;
  import slp_model_pkg::*;

  // memory map of the testbench
  localparam longint unsigned DescRingAddr = 40'h3A_1000_0000;
  localparam longint unsigned CmplRingAddr = 40'h3A_1000_4000;
  localparam longint unsigned TableAddr = 40'h21_0000_0000;
  localparam longint unsigned BufferBase = 40'h55_0000_0000;
  localparam longint unsigned BufferLimit = 40'h56_0000_0000;
  localparam longint unsigned SetBase = 40'h5C_0000_0000;
  localparam longint unsigned SetLimit = 40'h5D_0000_0000;

  localparam int unsigned ClockPeriodPs = 3000;
  localparam longint unsigned DefaultTestCycles = 4_000_000;

  // deterministic random source, identical in every simulator (xorshift64*)
  class slp_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // test status
  string test_name = "";
  longint unsigned test_seed = 1;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 40) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void check(bit condition, string msg);
    if (!condition) fail(msg);
  endfunction

  // bus model settings, read by the memory model every cycle
  typedef struct {
    int unsigned rd_lat_min;
    int unsigned rd_lat_max;
    int unsigned wr_lat_min;
    int unsigned wr_lat_max;
    int unsigned ar_ready_pct;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned r_gap_pct;
    int unsigned b_gap_pct;
    int unsigned r_switch_pct;
  } slp_mem_cfg_t;

  slp_mem_cfg_t mem_cfg = '{
      rd_lat_min: 1,
      rd_lat_max: 40,
      wr_lat_min: 1,
      wr_lat_max: 40,
      ar_ready_pct: 70,
      aw_ready_pct: 70,
      w_ready_pct: 75,
      r_gap_pct: 20,
      b_gap_pct: 20,
      r_switch_pct: 50
  };

  function automatic void mem_fast();
    mem_cfg = '{1, 1, 1, 1, 100, 100, 100, 0, 0, 0};
  endfunction

  function automatic void mem_fixed_latency(int unsigned latency);
    mem_cfg = '{latency, latency, latency, latency, 100, 100, 100, 0, 0, 0};
  endfunction

  // Long stall stretches per channel, off unless a test sets them. They draw from
  // generators of their own, so the other tests keep their stimulus.
  typedef enum int {
    StretchAr,
    StretchAw,
    StretchW,
    StretchR,
    StretchB,
    StretchReq,
    StretchRsp,
    StretchChannels
  } slp_stretch_e;

  typedef struct {
    int unsigned permille;
    int unsigned min;
    int unsigned max;
  } slp_stretch_t;

  slp_stretch_t stretch_cfg[StretchChannels];
  bit channel_hold[StretchChannels];
  longint unsigned stretch_cycles[StretchChannels];

  function automatic void stretches_off();
    foreach (stretch_cfg[ch]) begin
      stretch_cfg[ch] = '{0, 0, 0};
      channel_hold[ch] = 0;
    end
  endfunction

  // one per model; held() is called once a cycle for each channel it drives, and a
  // stretch in progress ends when its channel's setting is cleared
  class slp_stretcher;
    slp_rng rng;
    int unsigned left[StretchChannels];

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    function bit held(slp_stretch_e ch);
      bit stalled;
      int unsigned length;
      stalled = 1;
      if (stretch_cfg[ch].permille == 0) left[ch] = 0;
      if (left[ch] != 0) begin
        left[ch]--;
      end else if (stretch_cfg[ch].permille != 0 &&
                   rng.below(1000) < stretch_cfg[ch].permille) begin
        length = rng.range(stretch_cfg[ch].min, stretch_cfg[ch].max);
        left[ch] = (length > 0) ? length - 1 : 0;
      end else begin
        stalled = channel_hold[ch];
      end
      if (stalled) stretch_cycles[ch]++;
      return stalled;
    endfunction
  endclass

  // syntax port settings
  typedef struct {
    int unsigned gap_pct;
    int unsigned gap_max;
    int unsigned rsp_ready_pct;
  } slp_syn_cfg_t;

  slp_syn_cfg_t syn_cfg = '{gap_pct: 20, gap_max: 6, rsp_ready_pct: 70};

  // how a response is checked
  typedef enum int {
    RspExact,
    RspLenient,
    RspMustAbort,
    RspPrefix
  } slp_rsp_check_e;

  typedef struct {
    slp_syn_req_t req;
    slp_syn_rsp_t rsp;
    slp_rsp_check_e mode;
    int unsigned job_tag;
    int unsigned index;
  } slp_syn_item_t;

  // how a job's completion is checked
  typedef enum int {
    JobExact,
    JobCode,
    JobAnyError,
    JobLenient
  } slp_job_check_e;

  // one cycle of writes to the active bank
  typedef struct {
    int unsigned count;
    logic [CtxW-1:0] addr0;
    logic [StateW-1:0] state0;
    logic [CtxW-1:0] addr1;
    logic [StateW-1:0] state1;
  } slp_ctx_write_t;

  // context expectations of one job, looked up by tag when the job starts
  class slp_ctx_expect;
    int unsigned tag;
    slp_bank_t init;
    slp_bank_t after_block[$];
    slp_bank_t final_bank;
    bit check_blocks;
    bit log_writes;
    slp_ctx_write_t writes[$];
    bit finished;
  endclass

  slp_ctx_expect ctx_expect[int unsigned];
  int unsigned ctx_jobs_checked = 0;
  int unsigned ctx_blocks_checked = 0;
  int unsigned ctx_reads_checked = 0;

  // cover points of the bank: cycles with two writes, and two writes on one context
  int unsigned ctx_double_writes = 0;
  int unsigned ctx_same_writes = 0;

  // cycles of running jobs by stall cause, from the top-level nets
  longint unsigned stall_cycles[string];

  // one job as the testbench runs and checks it
  class slp_tb_job;
    slp_job script;
    slp_result model_result;
    slp_job_check_e check_mode;
    slp_err_e expect_code;
    bit expect_not_run;
    bit play;
    bit check_ctx;
    bit log_writes;
    bit check_err_pos;
    bit skip_err_pos;
    bit any_tag;
    bit any_not_run;
    bit corrupt;
    int unsigned corrupt_index;

    // placement and inputs
    longint unsigned slice_addr;
    longint unsigned record_addr;
    int unsigned slice_len;
    int unsigned record_len;
    byte unsigned slice_bytes[$];
    slp_beat_t record_beats[$];
    bit raw_desc;
    slp_desc_t desc;
    bit placed;
    bit end_at_4k;

    // outcome
    int unsigned slot;
    slp_cmpl_t got;
    bit done;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;

    function new(slp_job script = null);
      this.script = script;
      check_mode = JobExact;
      expect_code = ErrNone;
      play = 1;
      check_ctx = 1;
    endfunction

    function int unsigned tag();
      if (raw_desc) return desc.ctrl.tag;
      return script.tag;
    endfunction
  endclass

  // Jobs built from scripts through the model, in the direction of the build. Kept in
  // a class rather than in the environment module so that Verilator compiles each
  // method once instead of inlining it at every call.
  class slp_tb_factory;
    bit encoder;
    slp_model model;
    slp_model scratch;
    slp_rng rng;
    int unsigned next_tag;
    longint unsigned next_set;

    // loop bounds as members, so Verilator keeps the image loops as loops
    int unsigned standards = 2;
    int unsigned init_types = 4;
    int unsigned qp_count = QpMax + 1;

    // the model's table image: its header and initial-state blocks
    function void table_image(output byte unsigned image[]);
      byte unsigned header[];
      slp_bank_t bank;
      int unsigned base;
      image = new[table_image_bytes()];
      foreach (image[i]) image[i] = 0;
      table_header(header);
      foreach (header[i]) image[i] = header[i];
      for (int unsigned std = 0; std < standards; std++) begin
        for (int unsigned init_type = 0; init_type < init_types; init_type++) begin
          for (int unsigned qp = 0; qp < qp_count; qp++) begin
            bank = init_bank(slp_std_e'(std), init_type, qp);
            base = init_block_offset(slp_std_e'(std), init_type, qp);
            for (int unsigned ctx = 0; ctx < NumCtx; ctx++) image[base+ctx] = 8'(bank[ctx]);
          end
        end
      end
    endfunction

    function new(bit encoder, longint unsigned seed);
      this.encoder = encoder;
      model = new();
      scratch = new();
      rng = new(seed ^ 64'hE4E4);
      next_tag = 1 + (seed % 1000) * 16;
      next_set = SetBase;
    endfunction

    // a fresh 512-byte saved-set slot; a job that enables a kind without an address gets one
    function longint unsigned take_set();
      longint unsigned addr;
      addr = next_set;
      next_set += SnapBytes;
      if (next_set >= SetLimit) next_set = SetBase;
      return addr;
    endfunction

    function void place_sets(slp_job script);
      if (script.save_wpp && script.wpp_addr == 0) script.wpp_addr = take_set();
      if (script.save_dep && script.dep_addr == 0) script.dep_addr = take_set();
    endfunction

    function int unsigned take_tag();
      next_tag = (next_tag + 1) % (1 << JobTagW);
      if (next_tag == 0) next_tag = 1;
      return next_tag;
    endfunction

    // a fresh tag for a script, also in its begin requests
    function void tag_script(slp_job script);
      if (script.tag == 0) script.tag = take_tag();
      place_sets(script);
      foreach (script.items[i])
      if (script.items[i].req.op == SynBegin) script.items[i].req.tag = 16'(script.tag);
    endfunction

    // a decoder job from a script: the model encodes it, then decodes its bytes
    function slp_tb_job dec_job(slp_job script, int unsigned slack = 64);
      slp_tb_job job;
      slp_result coded;

      job = new(script);
      coded = model.encode(script);
      job.slice_bytes = coded.bytes;
      // a job that never runs still needs slice bytes to pass the descriptor check
      if (coded.not_run) repeat (BeatBytes) job.slice_bytes.push_back(8'(rng.next()));
      job.model_result = model.decode(script, job.slice_bytes);
      job.slice_len = job.slice_bytes.size();
      if (script.record_capacity != 0) job.record_len = script.record_capacity;
      else
        job.record_len = job.model_result.record_bytes + BeatBytes * rng.range(
            0, slack / BeatBytes
        );
      if (job.record_len == 0) job.record_len = BeatBytes;
      if (job.model_result.err != ErrNone && coded.err == ErrNone) begin
        job.check_mode  = JobCode;
        job.expect_code = job.model_result.err;
      end
      if (coded.err != ErrNone && !coded.not_run && coded.err != ErrParserAbort &&
          coded.err != ErrRequest)
        fail($sformatf("model could not encode job %0d: %s", script.tag, err_name(coded.err)));
      mark_not_run(job);
      return job;
    endfunction

    // the model's bytes for a script, leaving the saved sets of the jobs as they are
    function void bytes_of(input slp_job script, output byte unsigned bytes[$]);
      slp_result coded;
      scratch.enc_sets = model.enc_sets;
      scratch.dec_sets = model.dec_sets;
      coded = scratch.encode(script);
      bytes = coded.bytes;
    endfunction

    // a decoder job on given bytes, checked against the model's decode of them
    function slp_tb_job dec_job_bytes(slp_job script, byte unsigned bytes[$]);
      slp_tb_job job;
      job = new(script);
      job.slice_bytes = bytes;
      job.model_result = model.decode(script, bytes);
      job.slice_len = bytes.size();
      // room for a whole 32x32 block past the model's records: a failing block may be
      // written in part before its error is found
      job.record_len = (script.record_capacity != 0) ? script.record_capacity :
          job.model_result.record_bytes + (2 + SbBeats * MaxSubBlocks) * BeatBytes;
      if (job.model_result.err != ErrNone) begin
        job.check_mode  = JobCode;
        job.expect_code = job.model_result.err;
      end
      mark_not_run(job);
      return job;
    endfunction

    function void mark_not_run(slp_tb_job job);
      if (!job.model_result.not_run) return;
      job.check_mode = JobCode;
      job.expect_code = job.model_result.err;
      job.expect_not_run = 1;
    endfunction

    // an encoder job: the records of the script in, the model's bytes expected
    function slp_tb_job enc_job(slp_job script, int unsigned slack = 32);
      slp_tb_job job;
      job = new(script);
      script.records(job.record_beats);
      job.model_result = model.encode_records(script, job.record_beats);
      job.record_len   = BeatBytes * job.record_beats.size();
      if (script.slice_capacity != 0) job.slice_len = script.slice_capacity;
      else job.slice_len = job.model_result.stream_bytes + rng.range(0, slack);
      if (job.slice_len == 0) job.slice_len = 1;
      if (job.model_result.err != ErrNone) begin
        job.check_mode  = JobCode;
        job.expect_code = job.model_result.err;
      end
      mark_not_run(job);
      return job;
    endfunction

    // an encoder job on a given record stream
    function slp_tb_job enc_job_records(slp_job script, slp_beat_t beats[$]);
      slp_tb_job job;
      tag_script(script);
      job = new(script);
      job.record_beats = beats;
      job.model_result = model.encode_records(script, beats);
      job.record_len = BeatBytes * beats.size();
      job.slice_len = (script.slice_capacity != 0) ? script.slice_capacity :
          job.model_result.stream_bytes + rng.range(0, 32);
      if (job.slice_len == 0) job.slice_len = 1;
      if (job.model_result.err != ErrNone) begin
        job.check_mode  = JobCode;
        job.expect_code = job.model_result.err;
      end
      mark_not_run(job);
      return job;
    endfunction

    // a job that plays cut, a script with an abort or a bad request in it; the decoder
    // reads the bytes of the whole clean script so that its data never runs out first
    function slp_tb_job make_cut_job(slp_job whole, slp_job cut);
      slp_tb_job job;
      byte unsigned bytes[$];
      slp_result coded;
      if (encoder) return make_job(cut);
      tag_script(cut);
      coded = model.encode(whole);
      job   = dec_job_bytes(cut, coded.bytes);
      return job;
    endfunction

    // a job of this build's direction
    function slp_tb_job make_job(slp_job script);
      tag_script(script);
      return encoder ? enc_job(script) : dec_job(script);
    endfunction

    function slp_desc_t desc_of(slp_tb_job job);
      slp_desc_t desc;
      if (job.raw_desc) return job.desc;
      desc = '0;
      desc.ctrl = job.script.ctrl();
      desc.slice_addr_lo = job.slice_addr[31:0];
      desc.slice_addr_hi = job.slice_addr[39:32];
      desc.slice_len = job.slice_len;
      desc.record_addr_lo = job.record_addr[31:0];
      desc.record_addr_hi = job.record_addr[39:32];
      desc.record_len = job.record_len;
      job.script.saved_words(desc);
      return desc;
    endfunction
  endclass

  // little-endian helpers
  function automatic logic [31:0] word_of(byte unsigned bytes[$], int unsigned index);
    return {bytes[4*index+3], bytes[4*index+2], bytes[4*index+1], bytes[4*index]};
  endfunction

  function automatic void desc_bytes(input slp_desc_t desc, output byte unsigned bytes[$]);
    logic [DescBytes*8-1:0] flat;
    flat = desc;
    bytes.delete();
    for (int unsigned i = 0; i < DescBytes; i++) bytes.push_back(flat[8*i+:8]);
  endfunction

  function automatic slp_cmpl_t cmpl_of(byte unsigned bytes[$]);
    logic [CmplBytes*8-1:0] flat;
    for (int unsigned i = 0; i < CmplBytes; i++) flat[8*i+:8] = bytes[i];
    return slp_cmpl_t'(flat);
  endfunction

  function automatic string cmpl_image(slp_cmpl_t c);
    return $sformatf(
        "tag %0d code %02h flags %05b pos %0d stream %0d rec %0d reg %0d byp %0d term %0d blk %0d cyc %0d",
        c.tag,
        c.code,
        c.flags[4:0],
        c.err_pos,
        c.stream_bytes,
        c.record_bytes,
        c.regular_bins,
        c.bypass_bins,
        c.term_bins,
        c.blocks,
        c.cycles
    );
  endfunction

  function automatic string err_name(logic [7:0] code);
    slp_err_e value;
    value = slp_err_e'(code);
    return $sformatf("%s(%02h)", value.name(), code);
  endfunction

  // state after one decoded or coded regular bin
  function automatic logic [StateW-1:0] next_state(logic [StateW-1:0] state, bit value);
    int unsigned p_state;
    bit mps;
    p_state = state[5:0];
    mps = state[6];
    if (value == mps) return {mps, 6'(trans_mps(p_state))};
    if (p_state == 0) mps = !mps;
    return {mps, 6'(trans_lps(p_state))};
  endfunction

  // Every context that the design's writes change must be one that the model's bins
  // move. The bank after every block is compared elsewhere. Neither the order of the
  // writes nor every change is checked, because a state forwarded between groups on one
  // context need not be written each time, and a merged pair may end where it began.
  function automatic string ctx_trace_check(slp_bank_t init, slp_bin_t trace[$],
                                            slp_ctx_write_t writes[$]);
    slp_bank_t bank;
    bit model_set[int unsigned];
    bit design_set[int unsigned];
    logic [StateW-1:0] state;

    bank = init;
    foreach (trace[k]) begin
      if (trace[k].kind != BinRegular) continue;
      state = next_state(bank[trace[k].ctx], trace[k].value);
      if (state != bank[trace[k].ctx]) model_set[trace[k].ctx] = 1;
      bank[trace[k].ctx] = state;
    end

    bank = init;
    foreach (writes[w]) begin
      if (writes[w].count >= 1) begin
        if (bank[writes[w].addr0] != writes[w].state0) design_set[writes[w].addr0] = 1;
        bank[writes[w].addr0] = writes[w].state0;
      end
      if (writes[w].count == 2) begin
        if (bank[writes[w].addr1] != writes[w].state1) design_set[writes[w].addr1] = 1;
        bank[writes[w].addr1] = writes[w].state1;
      end
    end

    foreach (design_set[c])
    if (!model_set.exists(c)) return $sformatf("ctx %0d changed, which no bin of the job uses", c);
    return "";
  endfunction

  // Local helper, not part of the model: codes a script straight through the model's
  // coder and walks, so a block may carry levels that no record can hold. Failures are
  // cleared after every request so that the stream is completed anyway.
  function automatic void raw_encode(input slp_job job, output byte unsigned bytes[$]);
    slp_coder coder;
    slp_avc_walk avc;
    slp_hevc_walk hevc;
    slp_syn_req_t req;

    coder = new(1);
    avc = new();
    hevc = new();
    coder.ctx = init_bank(job.standard, job.init_type, job.slice_qp);
    foreach (job.items[k]) begin
      req = job.items[k].req;
      case (req.op)
        SynBegin: coder.start();
        SynRegular: void'(coder.regular(req.ctx, req.value[0]));
        SynBypass: for (int unsigned j = 0; j < req.count; j++) void'(coder.bypass(req.value[j]));
        SynTerminate: void'(coder.terminate(req.value[0]));
        SynUnit: if (job.standard == StdAvc) avc.unit(req.unit);
        SynResidual: begin
          if (job.standard == StdAvc) void'(avc.residual(coder, job.items[k].blk, job.field_pic));
          else hevc.residual(coder, job.items[k].blk, job.sign_hiding);
        end
        SynRaw: begin
          void'(coder.raw(req.count, req.value, req.align));
          if (req.reinit) coder.reinit();
        end
        default: ;
      endcase
      coder.failed = 0;
      coder.err = ErrNone;
    end
    coder.enc.align_zero();
    ep_insert(coder.enc.data, job.zero_prefix, bytes);
  endfunction

  // the beat index of every block header in a record stream
  function automatic void record_headers(slp_beat_t beats[$], output int unsigned at[$]);
    slp_rec_hdr_t hdr;
    int unsigned  p;
    at.delete();
    p = 0;
    while (p < beats.size()) begin
      at.push_back(p);
      hdr = slp_rec_hdr_t'(beats[p]);
      p += 1 + SbBeats * hdr.sb_count;
    end
  endfunction

  // first differing contexts of two banks, for messages
  function automatic string bank_diff(slp_bank_t expected, slp_bank_t seen);
    string text;
    int unsigned shown;
    text  = "";
    shown = 0;
    for (int unsigned c = 0; c < NumCtx && shown < 4; c++) begin
      if (expected[c] !== seen[c]) begin
        text = {text, $sformatf(" ctx %0d exp %02h seen %02h;", c, expected[c], seen[c])};
        shown++;
      end
    end
    return text;
  endfunction

endpackage
