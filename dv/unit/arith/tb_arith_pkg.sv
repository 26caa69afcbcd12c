package tb_arith_pkg;

  import slp_pkg::*;

  // rangeTabLPS of the two standards (H.264 Table 9-44), entry pStateIdx * 4 + qRangeIdx
  // verilog_format: off
  localparam byte unsigned LpsRange[256] = '{
      128, 176, 208, 240, 128, 167, 197, 227, 128, 158, 187, 216, 123, 150, 178, 205,
      116, 142, 169, 195, 111, 135, 160, 185, 105, 128, 152, 175, 100, 122, 144, 166,
      95, 116, 137, 158, 90, 110, 130, 150, 85, 104, 123, 142, 81, 99, 117, 135,
      77, 94, 111, 128, 73, 89, 105, 122, 69, 85, 100, 116, 66, 80, 95, 110,
      62, 76, 90, 104, 59, 72, 86, 99, 56, 69, 81, 94, 53, 65, 77, 89,
      51, 62, 73, 85, 48, 59, 69, 80, 46, 56, 66, 76, 43, 53, 63, 72,
      41, 50, 59, 69, 39, 48, 56, 65, 37, 45, 54, 62, 35, 43, 51, 59,
      33, 41, 48, 56, 32, 39, 46, 53, 30, 37, 43, 50, 29, 35, 41, 48,
      27, 33, 39, 45, 26, 31, 37, 43, 24, 30, 35, 41, 23, 28, 33, 39,
      22, 27, 32, 37, 21, 26, 30, 35, 20, 24, 29, 33, 19, 23, 27, 31,
      18, 22, 26, 30, 17, 21, 25, 28, 16, 20, 23, 27, 15, 19, 22, 25,
      14, 18, 21, 24, 14, 17, 20, 23, 13, 16, 19, 22, 12, 15, 18, 21,
      12, 14, 17, 20, 11, 14, 16, 19, 11, 13, 15, 18, 10, 12, 15, 17,
      10, 12, 14, 16, 9, 11, 13, 15, 9, 11, 12, 14, 8, 10, 12, 14,
      8, 9, 11, 13, 7, 9, 11, 12, 7, 9, 10, 12, 7, 8, 10, 11,
      6, 8, 9, 11, 6, 7, 9, 10, 6, 7, 8, 9, 2, 2, 2, 2
  };

  // transIdxLPS (H.264 Table 9-45)
  localparam byte unsigned TransLps[64] = '{
      0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12,
      13, 13, 15, 15, 16, 16, 18, 18, 19, 19, 21, 21, 22, 22, 23, 24,
      24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33,
      33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63
  };
  // verilog_format: on

  function automatic int unsigned trans_mps(int unsigned p);
    return (p >= 62) ? p : p + 1;
  endfunction

  // header byte of the table image
  function automatic byte unsigned image_byte(int unsigned index);
    if (index < 256) return LpsRange[index];
    if (index < 320) return byte'(trans_mps(index - 256));
    if (index < 384) return TransLps[index-320];
    return 8'h00;
  endfunction

  function automatic logic [AxiDataW-1:0] image_beat(int unsigned beat);
    logic [AxiDataW-1:0] data;
    for (int i = 0; i < BeatBytes; i++) begin
      data[8*i+:8] = image_byte(BeatBytes * beat + i);
    end
    return data;
  endfunction

  // probability-like LPS chance per 1024 for a state, so that streams look coded
  function automatic int unsigned lps_chance(int unsigned p);
    return (p > 60) ? 40 : 520 - 8 * p;
  endfunction

  // arithmetic encoder of H.264 clause 9.3.4 and H.265 clause 9.3.4.4
  class enc_model;
    int unsigned low;
    int unsigned range;
    int unsigned outstanding;
    bit first;
    bit bits[$];

    function void init();
      low = 0;
      range = 510;
      outstanding = 0;
      first = 1;
    endfunction

    function void put_bit(bit b);
      if (first) first = 0;
      else bits.push_back(b);
      while (outstanding > 0) begin
        bits.push_back(!b);
        outstanding--;
      end
    endfunction

    function void renorm();
      while (range < 256) begin
        if (low < 256) put_bit(0);
        else if (low >= 512) begin
          low -= 512;
          put_bit(1);
        end else begin
          low -= 256;
          outstanding++;
        end
        range <<= 1;
        low <<= 1;
      end
    endfunction

    function void decision(ref logic [StateW-1:0] state, input bit bin);
      int unsigned p = state[5:0];
      bit mps = state[6];
      int unsigned lps = LpsRange[4*p+((range>>6)&3)];
      range -= lps;
      if (bin != mps) begin
        low += range;
        range = lps;
        if (p == 0) mps = !mps;
        p = TransLps[p];
      end else begin
        p = trans_mps(p);
      end
      state = {mps, 6'(p)};
      renorm();
    endfunction

    function void bypass(bit bin);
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
      end
    endfunction

    function void terminate(bit bin);
      range -= 2;
      if (bin) begin
        low += range;
        range = 2;
        renorm();
        put_bit((low >> 9) & 1);
        bits.push_back((low >> 8) & 1);
        bits.push_back(1'b1);
      end else begin
        renorm();
      end
    endfunction

    function void align_zero();
      while (bits.size() % 8 != 0) bits.push_back(1'b0);
    endfunction

    function void raw(int unsigned value, int unsigned count);
      for (int i = count - 1; i >= 0; i--) bits.push_back((value >> i) & 1);
    endfunction
  endclass

  // arithmetic decoder of H.264 clause 9.3.3.2; reading past the end sets under
  class dec_model;
    bit bits[$];
    int unsigned total;
    int unsigned pos;
    int unsigned range;
    int unsigned offset;
    bit under;

    function bit read_bit();
      bit b = 0;
      if (pos >= total) under = 1;
      else b = bits[pos];
      pos++;
      return b;
    endfunction

    function int unsigned read_bits(int unsigned count);
      int unsigned value = 0;
      for (int i = 0; i < count; i++) value = (value << 1) | read_bit();
      return value;
    endfunction

    function void init();
      range  = 510;
      offset = read_bits(9);
    endfunction

    function bit decision(ref logic [StateW-1:0] state);
      int unsigned p = state[5:0];
      bit mps = state[6];
      bit bin;
      int unsigned lps = LpsRange[4*p+((range>>6)&3)];
      range -= lps;
      if (offset >= range) begin
        bin = !mps;
        offset -= range;
        range = lps;
        if (p == 0) mps = !mps;
        p = TransLps[p];
      end else begin
        bin = mps;
        p   = trans_mps(p);
      end
      state = {mps, 6'(p)};
      while (range < 256) begin
        range <<= 1;
        offset = (offset << 1) | read_bit();
      end
      return bin;
    endfunction

    function bit bypass();
      offset = (offset << 1) | read_bit();
      if (offset >= range) begin
        offset -= range;
        return 1;
      end
      return 0;
    endfunction

    function bit terminate();
      range -= 2;
      if (offset >= range) return 1;
      if (range < 256) begin
        range <<= 1;
        offset = (offset << 1) | read_bit();
      end
      return 0;
    endfunction

    function void align();
      while (pos % 8 != 0) void'(read_bit());
    endfunction
  endclass

endpackage
