module slp_test_enc;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  int unsigned job_count;

  task automatic run(input string name, output bit found);
    if (!$value$plusargs("JOBS=%d", job_count)) job_count = 0;
    found = 1;
    case (name)
      "enc_random": enc_random();
      "enc_roundtrip": enc_roundtrip();
      "long_outstanding": long_outstanding();
      "enc_capacity": enc_capacity();
      "enc_record_errors": enc_record_errors();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  task automatic require_encoder(output bit ok);
    ok = Encoder;
    if (!ok) fail("this test runs on the encoder build only");
  endtask

  // the design's bytes decode, in the model, back to the script's blocks
  function automatic void decode_back(slp_tb_job job);
    byte unsigned bytes[$];
    slp_result back;
    int unsigned b;
    if (!job.done || job.got.code != ErrNone) return;
    tb_top.u_mem.read_bytes(job.slice_addr, job.got.stream_bytes, bytes);
    tb_top.u_env.scratch.reset();
    back = tb_top.u_env.scratch.decode(job.script, bytes);
    if (back.err != ErrNone) begin
      fail($sformatf(
           "job %0d: the model cannot decode the design's bytes: %s", job.tag(), err_name(back.err)
           ));
      return;
    end
    b = 0;
    foreach (job.script.items[i]) begin
      if (job.script.items[i].req.op != SynResidual) continue;
      if (b >= back.blocks.size() || !back.blocks[b].same(job.script.items[i].blk)) begin
        fail($sformatf("job %0d: block %0d does not decode back to its input", job.tag(), b));
        return;
      end
      b++;
    end
  endfunction

  // random jobs of both standards; bytes, responses, counts and contexts
  task automatic enc_random();
    slp_tb_job jobs[$];
    int unsigned count;
    bit ok;
    require_encoder(ok);
    if (!ok) return;
    count = (job_count != 0) ? job_count : 30;
    tb_top.u_env.start();
    for (int unsigned i = 0; i < count; i++) begin
      jobs.push_back(tb_top.u_env.make_job(gen().random_job()));
      tb_top.u_env.submit(jobs[i]);
    end
    tb_top.u_env.finish_all();
    foreach (jobs[i]) decode_back(jobs[i]);
  endtask

  // decoder records back into the encoder give the original bytes
  task automatic enc_roundtrip();
    slp_job script;
    slp_tb_job job;
    slp_tb_job jobs[$];
    byte unsigned bytes[$];
    slp_result decoded;
    bit ok;

    require_encoder(ok);
    if (!ok) return;
    tb_top.u_env.start();
    for (int i = 0; i < 12; i++) begin
      script = gen().random_job();
      tb_top.u_env.tag_script(script);
      tb_top.u_env.bytes_of(script, bytes);
      tb_top.u_env.scratch.reset();
      decoded = tb_top.u_env.scratch.decode(script, bytes);
      job = tb_top.u_env.enc_job_records(script, decoded.records);
      check(job.model_result.bytes == bytes,
            "model: decoded records do not re-encode to the same bytes");
      job.model_result.bytes = bytes;
      jobs.push_back(job);
      tb_top.u_env.submit(job);
    end
    tb_top.u_env.finish_all();
  endtask

  // bypass bins chosen to grow one outstanding-bit run, closed by a carry
  task automatic long_outstanding();
    int unsigned lengths[3] = '{40, 300, 1500};
    slp_job scripts[$];

    tb_top.u_env.start();
    foreach (lengths[l]) scripts.push_back(run_script(lengths[l]));
    foreach (scripts[i]) tb_top.u_env.submit(tb_top.u_env.make_job(scripts[i]));
    tb_top.u_env.finish_all();
  endtask

  // a value of low that adds an outstanding bit and leaves a usable low behind
  function automatic bit in_run(int unsigned value);
    return value >= 512 && value < 1024 && value - 512 > 1;
  endfunction

  function automatic slp_job run_script(int unsigned length);
    slp_job script;
    slp_arith_enc shadow;
    int unsigned low;
    int unsigned bin_list[$];
    int unsigned value;
    int unsigned longest;
    bit bin;

    shadow  = new();
    longest = 0;
    for (int unsigned i = 0; i < length; i++) begin
      low = shadow.low;
      bin = gen().chance(50);
      if (in_run(2 * low) && (!in_run(2 * low + shadow.range) || 2 * low - 512 > 1)) bin = 0;
      else if (in_run(2 * low + shadow.range)) bin = 1;
      shadow.encode_bypass(bin);
      bin_list.push_back(bin);
      if (shadow.outstanding > longest) longest = shadow.outstanding;
    end
    // the carry: low + range reaches 1024, so a 1 runs through the whole run
    bin = (2 * shadow.low + shadow.range >= 1024);
    bin_list.push_back(bin);
    shadow.encode_bypass(bin);

    script = new(StdHevc, 0, 30);
    script.add_begin();
    for (int unsigned i = 0; i < bin_list.size(); i += 16) begin
      value = 0;
      for (int unsigned j = 0; j < 16 && i + j < bin_list.size(); j++) value |= bin_list[i+j] << j;
      script.add_bypass((bin_list.size() - i < 16) ? bin_list.size() - i : 16, value);
    end
    script.add_terminate(TermMustEnd, 1);
    note($sformatf("outstanding run of %0d bits over %0d bypass bin_list", longest, bin_list.size()
         ));
    return script;
  endfunction

  // output capacity: exact fit, at a 4 KB boundary, one byte short, half
  task automatic enc_capacity();
    slp_job script;
    slp_tb_job job;
    byte unsigned bytes[$];
    bit ok;

    require_encoder(ok);
    if (!ok) return;
    tb_top.u_env.start();
    for (int rep = 0; rep < 3; rep++) begin
      for (int c = 0; c < 4; c++) begin
        script = gen().random_job();
        tb_top.u_env.tag_script(script);
        tb_top.u_env.bytes_of(script, bytes);
        case (c)
          0, 1: script.slice_capacity = bytes.size();
          2: script.slice_capacity = bytes.size() - 1;
          default: script.slice_capacity = (bytes.size() > 2) ? bytes.size() / 2 : 1;
        endcase
        if (script.slice_capacity == 0) script.slice_capacity = 1;
        job = tb_top.u_env.make_job(script);
        job.end_at_4k = (c == 1) || (rep == 2);
        if (c >= 2) begin
          check(job.model_result.overflow && job.model_result.bytes_needed == bytes.size(),
                "test construction: model reports no overflow");
          job.check_mode = JobExact;
          // local correction until the model follows the revised error position: the
          // first byte that did not fit, the capacity plus one
          job.model_result.err_pos = script.slice_capacity + 1;
        end
        tb_top.u_env.submit(job);
      end
    end
    tb_top.u_env.finish_all();
  endtask

  // input records that break the format
  task automatic enc_record_errors();
    slp_job script;
    slp_tb_job job;
    slp_beat_t beats[$];
    slp_rec_hdr_t hdr;
    int unsigned headers[$];
    int unsigned at;
    int unsigned pick;
    bit ok;

    require_encoder(ok);
    if (!ok) return;
    tb_top.u_env.start();
    for (int c = 0; c < 8; c++) begin
      script = gen().hevc_job();
      script.sign_hiding = (c % 4 == 2);
      if (script.sign_hiding)
        foreach (script.items[i])
        if (script.items[i].blk != null) hevc_apply_sign_hiding(script.items[i].blk);
      script.records(beats);
      headers.delete();
      at = 0;
      while (at < beats.size()) begin
        headers.push_back(at);
        hdr = slp_rec_hdr_t'(beats[at]);
        at += 1 + SbBeats * hdr.sb_count;
      end
      pick = headers[gen().below(headers.size())];
      hdr  = slp_rec_hdr_t'(beats[pick]);
      case (c % 4)
        0: begin
          if (c < 4) hdr.magic = 4'h5;
          else hdr.blk_tag = hdr.blk_tag + 1;
          beats[pick] = slp_beat_t'(hdr);
        end
        1: begin
          beats[pick+1] = '0;
          beats[pick+2] = '0;
        end
        2: flip_hidden_sign(script, beats);
        default: repeat (gen().range(1, 2)) if (beats.size() > 1) void'(beats.pop_back());
      endcase
      job = tb_top.u_env.enc_job_records(script, beats);
      check(
          job.model_result.err inside {ErrRecordField, ErrRecordEmpty, ErrSignParity, ErrRecordUnderrun},
          $sformatf("test construction: model gives %s", err_name(job.model_result.err)));
      tb_top.u_env.submit(job);
      tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
    end
    tb_top.u_env.finish_all();
  endtask

  // One level of a sub-block whose sign is hidden loses 1, which flips the parity that
  // the hidden sign must match.
  function automatic void flip_hidden_sign(slp_job script, ref slp_beat_t beats[$]);
    slp_rec_hdr_t hdr;
    int unsigned at;
    int unsigned nonzero;
    logic signed [15:0] value;
    at = 0;
    while (at < beats.size()) begin
      hdr = slp_rec_hdr_t'(beats[at]);
      for (int unsigned sb = 0; sb < hdr.sb_count && !hdr.tq_bypass; sb++) begin
        nonzero = 0;
        for (int unsigned k = 0; k < SbCoefs; k++)
        if (beats[at+1+2*sb+k/8][16*(k%8)+:16] != 0) nonzero++;
        if (nonzero >= 5) begin
          for (int unsigned k = 0; k < SbCoefs; k++) begin
            value = beats[at+1+2*sb+k/8][16*(k%8)+:16];
            if (value >= 2 || value <= -2) begin
              beats[at+1+2*sb+k/8][16*(k%8)+:16] = (value > 0) ? value - 1 : value + 1;
              return;
            end
          end
        end
      end
      at += 1 + SbBeats * hdr.sb_count;
    end
  endfunction

endmodule
