// arithmetic encoder of both standards (H.264 9.3.4, H.265 9.3.5)
class slp_arith_enc;
  int unsigned low;
  int unsigned range;
  int unsigned outstanding;
  bit first_bit;
  byte unsigned data[$];
  int unsigned partial;
  int unsigned partial_bits;
  int unsigned bit_count;
  int unsigned max_outstanding;

  function new();
    data.delete();
    partial = 0;
    partial_bits = 0;
    bit_count = 0;
    max_outstanding = 0;
    init();
  endfunction

  function void init();
    low = 0;
    range = 510;
    outstanding = 0;
    first_bit = 1;
  endfunction

  function void write_bit(bit value);
    partial = (partial << 1) | 32'(value);
    partial_bits++;
    bit_count++;
    if (partial_bits == 8) begin
      data.push_back(8'(partial));
      partial = 0;
      partial_bits = 0;
    end
  endfunction

  function void put_bit(bit value);
    if (first_bit) first_bit = 0;
    else write_bit(value);
    while (outstanding > 0) begin
      write_bit(!value);
      outstanding--;
    end
  endfunction

  function void renorm();
    while (range < 256) begin
      if (low < 256) begin
        put_bit(0);
      end else if (low >= 512) begin
        low -= 512;
        put_bit(1);
      end else begin
        low -= 256;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      range <<= 1;
      low <<= 1;
    end
  endfunction

  function void encode_decision(ref logic [StateW-1:0] state, input bit bin);
    int unsigned p_state;
    bit mps;
    int unsigned lps;

    p_state = 32'(state[5:0]);
    mps = state[6];
    lps = lps_range(p_state, (range >> 6) & 3);
    range -= lps;
    if (bin != mps) begin
      low += range;
      range = lps;
      if (p_state == 0) mps = !mps;
      p_state = trans_lps(p_state);
    end else begin
      p_state = trans_mps(p_state);
    end
    state = {mps, 6'(p_state)};
    renorm();
  endfunction

  function void encode_bypass(bit bin);
    low <<= 1;
    if (bin) low += range;
    if (low >= 1024) begin
      put_bit(1);
      low -= 1024;
    end else if (low < 512) begin
      put_bit(0);
    end else begin
      low -= 512;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
    end
  endfunction

  function void encode_terminate(bit bin);
    range -= 2;
    if (bin) begin
      low += range;
      flush();
    end else begin
      renorm();
    end
  endfunction

  // the last bit written is 1: the stop bit at the end of a slice
  function void flush();
    range = 2;
    renorm();
    put_bit(low[9]);
    write_bit(low[8]);
    write_bit(1);
  endfunction

  function void align_zero();
    while (partial_bits != 0) write_bit(0);
  endfunction

  function void put_raw(int unsigned value, int unsigned count);
    for (int i = int'(count) - 1; i >= 0; i--) write_bit(value[i]);
  endfunction
endclass

// arithmetic decoder of both standards (H.264 9.3.3.2, H.265 9.3.4.3)
class slp_arith_dec;
  int unsigned range;
  int unsigned offset;
  byte unsigned data[$];
  int unsigned total_bits;
  int unsigned bit_pos;
  bit underrun;

  function new();
    data.delete();
    total_bits = 0;
    bit_pos = 0;
    underrun = 0;
    range = 510;
    offset = 0;
  endfunction

  function void load(byte unsigned rbsp[$]);
    data = rbsp;
    total_bits = 8 * rbsp.size();
    bit_pos = 0;
    underrun = 0;
  endfunction

  function bit read_bit();
    bit value;
    if (bit_pos >= total_bits) begin
      underrun = 1;
      return 0;
    end
    value = data[bit_pos>>3][7-(bit_pos&7)];
    bit_pos++;
    return value;
  endfunction

  function int unsigned read_bits(int unsigned count);
    int unsigned value;
    value = 0;
    for (int unsigned i = 0; i < count; i++) value = (value << 1) | 32'(read_bit());
    return value;
  endfunction

  function void init();
    range  = 510;
    offset = read_bits(9);
  endfunction

  function bit range_ok();
    return range >= 256 && range <= 510 && offset < range;
  endfunction

  function void renorm();
    while (range < 256) begin
      range <<= 1;
      offset = (offset << 1) | 32'(read_bit());
    end
  endfunction

  function bit decode_decision(ref logic [StateW-1:0] state);
    int unsigned p_state;
    bit mps;
    int unsigned lps;
    bit bin;

    p_state = 32'(state[5:0]);
    mps = state[6];
    lps = lps_range(p_state, (range >> 6) & 3);
    range -= lps;
    if (offset >= range) begin
      bin = !mps;
      offset -= range;
      range = lps;
      if (p_state == 0) mps = !mps;
      p_state = trans_lps(p_state);
    end else begin
      bin = mps;
      p_state = trans_mps(p_state);
    end
    state = {mps, 6'(p_state)};
    renorm();
    return bin;
  endfunction

  function bit decode_bypass();
    offset = (offset << 1) | 32'(read_bit());
    if (offset >= range) begin
      offset -= range;
      return 1;
    end
    return 0;
  endfunction

  // a 1 leaves the bit pointer just after the stop bit, with no renormalization
  function bit decode_terminate();
    range -= 2;
    if (offset >= range) return 1;
    renorm();
    return 0;
  endfunction

  function void skip_to_byte();
    while ((bit_pos & 7) != 0 && bit_pos < total_bits) bit_pos++;
  endfunction
endclass

// Bin coding shared by both directions. Each call takes the bin value in the
// encoder and returns the decoded bin in the decoder, so one walk serves both.
// After the first error every call returns 0 and codes nothing.
class slp_coder;
  bit encode;
  slp_arith_enc enc;
  slp_arith_dec dec;
  slp_bank_t ctx;
  int unsigned regular_bins;
  int unsigned bypass_bins;
  int unsigned term_bins;
  bit keep_trace;
  slp_bin_t bin_trace[$];
  bit failed;
  slp_err_e err;
  int unsigned err_bit;
  int unsigned err_bytes;

  function new(bit encoder);
    encode = encoder;
    enc = new();
    dec = new();
    failed = 0;
    err = ErrNone;
  endfunction

  function void fail(slp_err_e code);
    if (failed) return;
    failed = 1;
    err = code;
    err_bit = dec.bit_pos;
    err_bytes = enc.data.size();
  endfunction

  // decoder checks after every step
  function bit checked();
    if (encode || failed) return !failed;
    if (dec.underrun) fail(ErrSliceUnderrun);
    else if (!dec.range_ok()) fail(ErrArithRange);
    return !failed;
  endfunction

  function void trace(slp_bin_kind_e kind, int unsigned ctx_idx, bit value);
    slp_bin_t bin;
    if (!keep_trace) return;
    bin.kind  = kind;
    bin.ctx   = CtxW'(ctx_idx);
    bin.value = value;
    bin_trace.push_back(bin);
  endfunction

  function void start();
    if (encode) begin
      enc.init();
    end else begin
      dec.init();
      void'(checked());
    end
  endfunction

  function bit regular(int unsigned ctx_idx, bit value);
    logic [StateW-1:0] state;

    if (failed) return 0;
    state = ctx[ctx_idx];
    if (encode) enc.encode_decision(state, value);
    else value = dec.decode_decision(state);
    if (!checked()) return 0;
    ctx[ctx_idx] = state;
    regular_bins++;
    trace(BinRegular, ctx_idx, value);
    return value;
  endfunction

  function bit bypass(bit value);
    if (failed) return 0;
    if (encode) enc.encode_bypass(value);
    else value = dec.decode_bypass();
    if (!checked()) return 0;
    bypass_bins++;
    trace(BinBypass, 0, value);
    return value;
  endfunction

  // fixed-length bypass bins, most significant first
  function int unsigned bypass_bits(int unsigned count, int unsigned value);
    int unsigned result;
    result = 0;
    for (int i = int'(count) - 1; i >= 0; i--) result = (result << 1) | 32'(bypass(value[i]));
    return result;
  endfunction

  function bit terminate(bit value);
    if (failed) return 0;
    if (encode) begin
      enc.encode_terminate(value);
    end else begin
      value = dec.decode_terminate();
      if (!value && !checked()) return 0;
      if (value && dec.underrun) begin
        fail(ErrSliceUnderrun);
        return 0;
      end
    end
    term_bins++;
    trace(BinTerminate, AvcEndOfSlice, value);
    return value;
  endfunction

  function int unsigned raw(int unsigned count, int unsigned value, bit align);
    if (failed) return 0;
    if (encode) begin
      if (align) enc.align_zero();
      enc.put_raw(value, count);
      return value;
    end
    if (align) dec.skip_to_byte();
    value = dec.read_bits(count);
    if (dec.underrun) begin
      fail(ErrSliceUnderrun);
      return 0;
    end
    return value;
  endfunction

  function void reinit();
    if (failed) return;
    if (encode) enc.init();
    else begin
      dec.init();
      void'(checked());
    end
  endfunction
endclass
