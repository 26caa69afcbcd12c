// Job-level model of both variants. Saved context sets live in a memory of each
// direction, which holds every set that earlier jobs wrote.
class slp_model;
  bit keep_trace;
  byte unsigned enc_sets[longint unsigned];
  byte unsigned dec_sets[longint unsigned];

  // forgets every saved set, unlike a reset of the engine
  function void reset();
    enc_sets.delete();
    dec_sets.delete();
  endfunction

  // memory content that jobs of both directions will find, bytes never written read 0
  function void preload_set(longint unsigned addr, byte unsigned bytes[$]);
    foreach (bytes[i]) begin
      enc_sets[addr+i] = bytes[i];
      dec_sets[addr+i] = bytes[i];
    end
  endfunction

  function byte unsigned set_byte(bit encoder, longint unsigned addr);
    if (encoder) return enc_sets.exists(addr) ? enc_sets[addr] : 8'h00;
    return dec_sets.exists(addr) ? dec_sets[addr] : 8'h00;
  endfunction

  // a set read through the initialization path: bit 7 of every byte is dropped
  function slp_bank_t read_set(bit encoder, longint unsigned addr);
    slp_bank_t bank;
    for (int unsigned c = 0; c < NumCtx; c++) bank[c] = StateW'(set_byte(encoder, addr + c));
    return bank;
  endfunction

  function void write_set(bit encoder, slp_saved_set set);
    byte unsigned bytes[$];
    set.image(bytes);
    foreach (bytes[i]) begin
      if (encoder) enc_sets[set.addr+i] = bytes[i];
      else dec_sets[set.addr+i] = bytes[i];
    end
  endfunction

  function slp_result encode(slp_job job);
    slp_beat_t records[$];
    byte unsigned none[$];
    job.records(records);
    return run(job, 1, records, none);
  endfunction

  function slp_result encode_records(slp_job job, slp_beat_t records[$]);
    byte unsigned none[$];
    return run(job, 1, records, none);
  endfunction

  function slp_result decode(slp_job job, byte unsigned bytes[$]);
    slp_beat_t none[$];
    return run(job, 0, none, bytes);
  endfunction

  static function bit aligned(longint unsigned addr);
    return addr % (1 << SavedAlignBits) == 0;
  endfunction

  static function slp_err_e check_desc(slp_job job, bit encoder, int unsigned slice_len);
    if (job.standard != StdAvc && job.standard != StdHevc) return ErrDesc;
    if (job.standard == StdHevc && (job.init_type > 2 || job.field_pic)) return ErrDesc;
    if (job.standard == StdAvc && job.sign_hiding) return ErrDesc;
    if (job.init_type > 3 || job.slice_qp > QpMax || job.zero_prefix > 2) return ErrDesc;
    if (!encoder && slice_len == 0) return ErrDesc;
    if (job.init_saved && !aligned(job.init_addr)) return ErrDesc;
    if (job.save_wpp && !aligned(job.wpp_addr)) return ErrDesc;
    if (job.save_dep && !aligned(job.dep_addr)) return ErrDesc;
    return ErrNone;
  endfunction

  // a residual request as the engine uses it: fields of the other standard are cleared
  static function slp_resid_t normalize(slp_std_e standard, slp_resid_t req);
    slp_resid_t value;
    value = '0;
    value.blk_tag = req.blk_tag;
    if (standard == StdAvc) begin
      value.cat = req.cat;
      value.blk_idx = (req.cat == 1 || req.cat == 2 || req.cat == 4) ? req.blk_idx : '0;
      value.c_idx = (req.cat >= 3) ? req.c_idx : '0;
    end else begin
      value.log2_size = req.log2_size;
      value.c_idx = req.c_idx;
      value.scan_idx = req.scan_idx;
      value.tq_bypass = req.tq_bypass;
    end
    return value;
  endfunction

  // escaped slice bytes that hold the first bits rbsp bits
  static function int unsigned consumed(int unsigned bits, ref int unsigned nal_index[$],
                                        input int unsigned nal_size);
    if (bits == 0) return 0;
    if ((bits - 1) / 8 >= nal_index.size()) return nal_size;
    return nal_index[(bits-1)/8] + 1;
  endfunction

  static function bit resid_ok(slp_std_e standard, slp_resid_t req);
    if (standard == StdAvc) begin
      if (req.cat > 4) return 0;
      if (req.cat >= 3 && (req.c_idx == 0 || req.c_idx == 3)) return 0;
      if (req.cat == 4 && req.blk_idx > 3) return 0;
      return 1;
    end
    return req.log2_size >= 2 && req.log2_size <= 5 && req.c_idx <= 2 && req.scan_idx <= 2;
  endfunction

  static function int unsigned popcount(logic [63:0] value);
    int unsigned count;
    count = 0;
    foreach (value[i]) count += value[i];
    return count;
  endfunction

  // one coefficient record of the encoder's input, checked against its request
  static function slp_block read_record(slp_std_e standard, slp_resid_t req,
                                        ref slp_beat_t records[$], ref int unsigned rp,
                                        output slp_err_e err);
    slp_block blk;
    slp_rec_hdr_t hdr;
    int unsigned scan[$];
    int unsigned width;
    int unsigned xs;
    int unsigned ys;
    int value;
    bit nonzero;

    err = ErrNone;
    blk = slp_block::from_resid(standard, req);
    if (rp >= records.size()) begin
      err = ErrRecordUnderrun;
      return null;
    end
    hdr = slp_rec_hdr_t'(records[rp]);
    rp++;

    // header fields
    if (hdr.magic != RecordMagic || hdr.standard != (standard == StdHevc)
          || hdr.blk_tag != req.blk_tag || hdr.c_idx != req.c_idx
          || 32'(hdr.sb_count) != popcount(
            hdr.bitmap
        ))
      err = ErrRecordField;
    if (standard == StdAvc) begin
      if (hdr.size_or_cat != req.cat || hdr.blk_idx != req.blk_idx) err = ErrRecordField;
      if (hdr.cbf ? (hdr.bitmap != 64'd1) : (hdr.bitmap != 64'd0)) err = ErrRecordField;
    end else begin
      width = 1 << (req.log2_size - 2);
      if (hdr.size_or_cat != req.log2_size || hdr.scan_idx != req.scan_idx
            || hdr.tq_bypass != req.tq_bypass || !hdr.cbf || hdr.sb_count == 0)
        err = ErrRecordField;
      if (width < 8 && (hdr.bitmap >> (width * width)) != 0) err = ErrRecordField;
    end
    if (err != ErrNone) return null;

    // sub-blocks in decoding order
    if (standard == StdAvc) begin
      width = 1;
      if (hdr.cbf) scan.push_back(0);
    end else begin
      hevc_scan(32'(req.log2_size) - 2, 32'(req.scan_idx), scan);
      scan.reverse();
      foreach (scan[i]) if (!hdr.bitmap[scan[i]]) scan[i] = 64;
    end
    foreach (scan[i]) begin
      if (scan[i] == 64) continue;
      if (rp + SbBeats > records.size()) begin
        err = ErrRecordUnderrun;
        return null;
      end
      xs = scan[i] % width;
      ys = scan[i] / width;
      nonzero = 0;
      for (int unsigned k = 0; k < SbCoefs; k++) begin
        value = 32'($signed(records[rp+k/8][16*(k%8)+:16]));
        blk.set(xs * 4 + k % 4, ys * 4 + k / 4, value);
        if (value != 0) nonzero = 1;
      end
      rp += SbBeats;
      if (!nonzero) begin
        err = ErrRecordEmpty;
        return null;
      end
    end

    // unused H.264 slots
    if (standard == StdAvc) begin
      if ((req.cat == 1 || req.cat == 4) && blk.coef[0] != 0) err = ErrRecordField;
      if (req.cat == 3) for (int k = 4; k < 16; k++) if (blk.coef[k] != 0) err = ErrRecordField;
    end
    if (err != ErrNone) return null;
    return blk;
  endfunction

  // a request field outside its range; the H.264 residual check also needs a unit request
  static function bit request_ok(slp_std_e standard, slp_syn_req_t req, bit unit_seen);
    if (32'(req.op) > 32'(SynAbort)) return 0;
    case (req.op)
      SynBypass: return req.count != 0 && req.count <= 16;
      SynRaw: return req.count <= 16;
      SynTerminate: return req.term != slp_term_e'(2'd3);
      SynResidual: return standard != StdAvc || unit_seen;
      default: return 1;
    endcase
  endfunction

  // decoder: the stop bit, alignment zeros after it, then cabac_zero_words
  static function bit trailing_ok(slp_arith_dec dec, output int unsigned bad_byte);
    int unsigned pos;
    pos = dec.bit_pos;
    bad_byte = (pos == 0) ? 0 : (pos - 1) / 8;
    if (pos == 0 || !dec.data[(pos-1)/8][7-(pos-1)%8]) return 0;
    bad_byte = pos / 8;
    while (pos % 8 != 0) begin
      if (dec.data[pos/8][7-pos%8]) return 0;
      pos++;
    end
    for (int unsigned i = pos / 8; i < dec.data.size(); i++) begin
      bad_byte = i;
      if (dec.data[i] != 0) return 0;
    end
    return 1;
  endfunction

  // a job that completes NotRun: every request is answered RspAborted
  static function slp_result not_run_result(slp_job job, slp_err_e code);
    slp_result res;
    slp_syn_rsp_t rsp;
    res = new();
    res.err = code;
    res.not_run = 1;
    foreach (job.items[k]) begin
      rsp = '0;
      rsp.op = job.items[k].req.op;
      rsp.status = RspAborted;
      res.rsp.push_back(rsp);
    end
    return res;
  endfunction

  // A job that the model cannot see fail before it runs: a read error, invalid tables
  // or CTRL.ABORT while it waits for its begin. It writes no set.
  function slp_result retire(slp_job job, bit encoder, slp_err_e code = ErrHostAbort);
    return not_run_result(job, code);
  endfunction

  // a snapshot of a kind that the descriptor does not enable ends the job
  static function void save(slp_job job, slp_coder coder, slp_result res, slp_snap_e kind);
    slp_saved_set set;
    if (!job.save_enabled(kind)) begin
      coder.fail(ErrSnapshotInvalid);
      return;
    end
    set = new(kind, job.save_addr(kind), coder.ctx);
    res.saved.push_back(set);
    if (kind == SnapWpp) res.wpp_written = 1;
    else res.dep_written = 1;
  endfunction

  function slp_result run(slp_job job, bit encoder, slp_beat_t records[$], byte unsigned nal[$]);
    slp_result res;
    slp_coder coder;
    slp_avc_walk avc;
    slp_hevc_walk hevc;
    slp_syn_req_t req;
    slp_syn_rsp_t rsp;
    slp_resid_t resid;
    slp_block blk;
    slp_err_e err;
    byte unsigned rbsp[$];
    int unsigned nal_index[$];
    int unsigned rp;
    int unsigned bad_byte;
    int unsigned count;
    bit started;
    bit running;
    bit ended;
    bit unit_seen;
    bit value;

    // a job refused by its descriptor checks never runs
    err = check_desc(job, encoder, nal.size());
    if (err != ErrNone) return not_run_result(job, err);

    res = new();
    coder = new(encoder);
    coder.keep_trace = keep_trace;
    avc = new();
    hevc = new();
    coder.ctx = job.init_saved ? read_set(encoder, job.init_addr) : init_bank(
        job.standard, job.init_type, job.slice_qp
    );
    res.ctx_init = coder.ctx;

    if (!encoder) begin
      ep_remove(nal, job.zero_prefix, rbsp, nal_index);
      coder.dec.load(rbsp);
      res.bytes = nal;
    end

    rp = 0;
    started = 0;
    running = 0;
    ended = 0;
    unit_seen = 0;
    foreach (job.items[k]) begin
      req = job.items[k].req;
      rsp = '0;
      rsp.op = req.op;
      rsp.status = RspOk;

      // outside a running job only a begin with the job's tag does anything
      if (!running || coder.failed) begin
        rsp.status = RspAborted;
        if (req.op == SynBegin && !started && req.tag == JobTagW'(job.tag)) begin
          rsp.status = RspOk;
          started = 1;
          running = 1;
          coder.start();
          if (coder.failed) begin
            rsp.status   = RspAborted;
            res.err_item = k;
          end
        end
        res.rsp.push_back(rsp);
        continue;
      end

      if (!request_ok(job.standard, req, unit_seen)) begin
        if (req.op == SynResidual) res.block_count++;
        coder.fail(ErrRequest);
      end else begin
        case (req.op)
          // The parser has moved on. The job ends, and the begin, handled as one, finds
          // no head job with this job's tag.
          SynBegin: coder.fail(ErrRequest);

          SynRegular: rsp.value = 16'(coder.regular(req.ctx, req.value[0]));

          SynBypass:
          for (int unsigned j = 0; j < req.count; j++) rsp.value[j] = coder.bypass(req.value[j]);

          SynTerminate: begin
            if (encoder && req.term == TermMustEnd && !req.value[0]) begin
              coder.fail(ErrTermValue);
            end else begin
              value = coder.terminate(req.value[0]);
              rsp.value = 16'(value);
              if (!coder.failed && req.term == TermMustEnd && !value) coder.fail(ErrTermValue);
              // the dependent-slice set is saved ahead of the trailing check
              if (!coder.failed && value && req.term == TermEndOfSlice && req.save_end)
                save(job, coder, res, SnapDep);
              if (!coder.failed && value && req.term != TermPcm) begin
                rsp.status = RspEnded;
                running = 0;
                ended = 1;
                if (!encoder && !trailing_ok(coder.dec, bad_byte)) begin
                  coder.fail(ErrTrailing);
                  coder.err_bit = 8 * (bad_byte + 1);
                end
              end
            end
          end

          SynUnit:
          if (job.standard == StdAvc) begin
            avc.unit(req.unit);
            unit_seen = 1;
          end

          SynResidual: begin
            blk = null;
            res.block_count++;
            resid = normalize(job.standard, req.resid);
            if (!resid_ok(job.standard, resid)) begin
              coder.fail(ErrRequest);
            end else if (encoder) begin
              blk = read_record(job.standard, resid, records, rp, err);
              if (err != ErrNone) coder.fail(err);
            end else begin
              blk = slp_block::from_resid(job.standard, resid);
            end

            if (!coder.failed) begin
              if (job.standard == StdAvc) begin
                rsp.cbf = avc.residual(coder, blk, job.field_pic);
              end else begin
                hevc.residual(coder, blk, job.sign_hiding);
                rsp.cbf = 1;
              end
              rsp.sb_count = SbCountW'(popcount(blk.bitmap()));
            end

            if (!coder.failed) begin
              count = res.records.size();
              blk.records(res.records);
              if (!encoder && job.record_capacity != 0
                    && BeatBytes * res.records.size() > job.record_capacity) begin
                while (res.records.size() > count) void'(res.records.pop_back());
                coder.fail(ErrRecordOverflow);
              end else begin
                res.blocks.push_back(blk);
                res.ctx_after_block.push_back(coder.ctx);
              end
            end
          end

          SynRaw: begin
            rsp.value = 16'(coder.raw(req.count, req.value, req.align));
            if (req.reinit) coder.reinit();
          end

          SynSnapshot: save(job, coder, res, req.snap);

          SynAbort: begin
            coder.fail(ErrParserAbort);
            res.rsp.push_back(rsp);
            res.err_item = k;
            continue;
          end

          default: ;
        endcase
      end

      if (coder.failed) begin
        rsp.status   = RspAborted;
        res.err_item = k;
      end
      res.rsp.push_back(rsp);
    end

    // a job that waits for its begin when the host aborts it never runs
    if (!started && job.cut_code == ErrHostAbort) return retire(job, encoder, ErrHostAbort);

    // the script stops while the job runs
    if (running && !coder.failed && job.cut_code != ErrNone) begin
      coder.fail(job.cut_code);
      res.err_item = job.items.size();
    end

    // counts and output
    res.err = coder.err;
    res.unfinished = (running || !started) && !coder.failed;
    if (coder.failed) res.err_block = int'(res.block_count) - 1;
    res.regular_bins = coder.regular_bins;
    res.bypass_bins = coder.bypass_bins;
    res.term_bins = coder.term_bins;
    res.record_bytes = BeatBytes * res.records.size();
    res.ctx_final = coder.ctx;
    res.bin_trace = coder.bin_trace;
    if (encoder) begin
      coder.enc.align_zero();
      ep_insert(coder.enc.data, job.zero_prefix, res.bytes);
      res.stream_bytes = res.bytes.size();

      // an error stops the count at the bytes completed before it
      if (coder.failed) begin
        while (rbsp.size() < coder.err_bytes) rbsp.push_back(coder.enc.data[rbsp.size()]);
        ep_insert(rbsp, job.zero_prefix, rbsp);
        res.err_pos = rbsp.size();
        res.stream_bytes = res.err_pos;
      end

      // An overflow does not end the job. A later error takes the code, and word 2 then
      // holds the bytes counted up to it.
      if (job.slice_capacity != 0 && res.stream_bytes > job.slice_capacity) begin
        res.overflow = 1;
        if (!coder.failed) begin
          res.err = ErrStreamOverflow;
          res.bytes_needed = res.stream_bytes;
          res.err_pos = job.slice_capacity;
          res.stream_bytes = job.slice_capacity;
        end
        while (res.bytes.size() > job.slice_capacity) void'(res.bytes.pop_back());
      end
    end else begin
      if (coder.failed) begin
        res.err_bit = coder.err_bit;
        res.err_pos = consumed(coder.err_bit, nal_index, nal.size());
        res.stream_bytes = res.err_pos;
      end else begin
        res.stream_bytes = ended ? nal.size() : consumed(coder.dec.bit_pos, nal_index, nal.size());
      end
    end

    // every set taken is written, also when an error ends the job later
    foreach (res.saved[i]) write_set(encoder, res.saved[i]);
    return res;
  endfunction
endclass
