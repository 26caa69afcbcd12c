module slp_arith_out_enc
  import slp_pkg::*;
#(
    localparam int unsigned SymN = 8,
    localparam int unsigned RunW = LenW + 3
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      job_start_i,
    input  logic                      abort_i,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  logic      [SymN-1:0][1:0] a_symbols_i,
    input  logic      [     3:0]      a_symbol_len_i,
    input  logic      [SymN-1:0][1:0] b_symbols_i,
    input  logic      [     3:0]      b_symbol_len_i,
    input  logic      [    15:0]      literal_i,
    input  logic      [     4:0]      literal_len_i,
    input  logic                      align_first_i,
    input  logic                      last_i,
    input  logic                      reinit_i,
    output slp_pack_t                 pack_o,
    output logic                      pack_valid_o,
    input  logic                      pack_ready_i,
    output logic                      stall_run_o,
    output logic                      idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned SeqN = 2 * SymN;
  localparam int unsigned WordW = $clog2(PackW);
  localparam int unsigned RunHighW = RunW - WordW;
  localparam logic [RunW-1:0] RunMax = '1;

  // item held for packing
  logic item_valid_q;
  logic [SeqN-1:0][1:0] seq_q;
  logic [4:0] seq_len_q;
  logic [15:0] literal_q;
  logic [4:0] literal_len_q;
  logic align_first_q;
  logic last_q;
  logic reinit_q;

  // coder output state
  logic [RunW-1:0] run_q;
  logic first_bit_q;
  logic started_q;
  logic aligned_q;
  logic pack_valid_q;
  slp_pack_t pack_q;

  logic out_free;
  logic fire;
  logic done;

  // symbols of both bins as one sequence
  logic [2*SeqN-1:0] seq_in;
  logic [2*SeqN-1:0] a_symbols_masked;
  logic [2*SeqN-1:0] b_symbols_masked;

  always_comb begin
    a_symbols_masked = '0;
    b_symbols_masked = '0;
    for (int k = 0; k < SymN; k++) begin
      if (4'(k) < a_symbol_len_i) a_symbols_masked[2*k+:2] = a_symbols_i[k];
      if (4'(k) < b_symbol_len_i) b_symbols_masked[2*k+:2] = b_symbols_i[k];
    end
    seq_in = a_symbols_masked | (b_symbols_masked << (2 * a_symbol_len_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
    end else if (job_start_i || abort_i) begin
      item_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      item_valid_q <= 1'b1;
    end else if (done) begin
      item_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      seq_q <= seq_in;
      seq_len_q <= 5'(a_symbol_len_i) + 5'(b_symbol_len_i);
      literal_q <= literal_i;
      literal_len_q <= literal_len_i;
      align_first_q <= align_first_i;
      last_q <= last_i;
      reinit_q <= reinit_i;
    end
  end

  // resolved symbols and the value each position takes
  logic [SeqN-1:0] resolved;
  logic [SeqN-1:0] value;
  logic [SeqN:0] next_value;
  logic [SeqN-1:0] bits;
  logic any_resolved;
  logic first_value;
  logic [4:0] tail_len;

  always_comb begin
    for (int k = 0; k < SeqN; k++) begin
      resolved[k] = seq_q[k][1] && (5'(k) < seq_len_q);
      value[k] = seq_q[k][0];
    end
    any_resolved = |resolved;

    // A position takes the value of the next resolved symbol, inverted when an
    // outstanding symbol precedes it; the run before the first one counts as such.
    next_value[SeqN] = 1'b0;
    for (int k = SeqN - 1; k >= 0; k--) begin
      next_value[k] = resolved[k] ? value[k] : next_value[k+1];
    end
    bits[SeqN-1] = next_value[0] ^ ((run_q != '0) || started_q);
    for (int k = 1; k < SeqN; k++) begin
      bits[SeqN-1-k] = next_value[k] ^ !resolved[k-1];
    end
    first_value = next_value[0];

    tail_len = '0;
    for (int k = 0; k < SeqN; k++) begin
      if (resolved[k]) tail_len = 5'(k + 1);
    end
  end

  // word assembly
  logic [6:0] run_take;
  logic chunk;
  logic [PackW-1:0] run_bits;
  logic [PackW-1:0] tail_bits;
  logic [PackW-1:0] literal_bits;
  logic [PackW-1:0] word;
  logic [7:0] word_len;
  logic suppress;
  logic align_phase;
  logic emit;
  logic run_past_word;
  logic [RunHighW-1:0] run_high;
  logic [RunHighW-1:0] run_high_up;
  logic [RunHighW-1:0] run_high_down;
  logic [WordW:0] run_low_sum;
  logic [RunW-1:0] run_less_word;
  logic [RunW-1:0] run_plus_len;
  logic [RunW-1:0] run_d;

  assign align_phase = align_first_q && !aligned_q;

  // run counter in whole words and the bits below a word
  // The word count steps by one at most, so its increment and decrement are written as
  // prefix terms of the register alone. Written as adders, they are shared with the low
  // sum in synthesis and put a 35-bit ripple chain behind the symbol decode.
  assign run_high = run_q[RunW-1:WordW];
  for (genvar i = 0; i < RunHighW; i++) begin : g_run_high
    if (i == 0) begin : g_first
      assign run_high_up[i]   = !run_high[i];
      assign run_high_down[i] = !run_high[i];
    end else begin : g_rest
      assign run_high_up[i]   = run_high[i] ^ (&run_high[i-1:0]);
      assign run_high_down[i] = run_high[i] ^ !(|run_high[i-1:0]);
    end
  end

  assign run_past_word = (|run_q[RunW-1:WordW+1]) || (run_q[WordW] && (|run_q[WordW-1:0]));
  assign run_less_word = {run_high_down, run_q[WordW-1:0]};
  assign run_low_sum = (WordW + 1)'(run_q[WordW-1:0]) + (WordW + 1)'(seq_len_q);
  assign run_plus_len = {run_low_sum[WordW] ? run_high_up : run_high, run_low_sum[WordW-1:0]};
  assign chunk = any_resolved && !align_phase &&
      (run_past_word || (7'(run_q) + 7'(tail_len) + 7'(literal_len_q) > 7'(PackW)));
  assign run_take = any_resolved ? (run_past_word ? 7'(PackW) : 7'(run_q)) : 7'd0;

  always_comb begin
    // the run is the first resolved value followed by its inverse
    run_bits = (!first_value) ? ~({PackW{1'b1}} >> run_take) : '0;
    if (!started_q && (run_take != '0)) begin
      run_bits[PackW-1] = first_value;
    end
    tail_bits = PackW'({bits & ~({SeqN{1'b1}} >> tail_len), {(PackW - SeqN) {1'b0}}}) >> run_take;
    literal_bits = PackW'({literal_q & ~(16'hFFFF >> literal_len_q), {(PackW - 16) {1'b0}}}) >>
        (run_take + 7'(tail_len));
    suppress = first_bit_q && any_resolved && !align_phase;
    if (chunk) begin
      word = run_bits;
      word_len = 8'(run_take);
    end else if (any_resolved) begin
      word = run_bits | tail_bits | literal_bits;
      word_len = 8'(run_take) + 8'(tail_len) + 8'(literal_len_q);
    end else begin
      word = literal_bits;
      word_len = 8'(literal_len_q);
    end
    if (align_phase) begin
      word = '0;
      word_len = '0;
    end
    if (suppress) begin
      word = word << 1;
      word_len = word_len - 8'd1;
    end
  end

  assign out_free = !pack_valid_q || pack_ready_i;
  assign fire = item_valid_q && out_free;
  assign done = fire && !align_phase && !chunk;
  assign emit = (word_len != '0) || align_phase || (last_q && done);
  assign in_ready_o = !item_valid_q || done;

  always_comb begin
    // a chunk takes a whole word or the whole run, so the subtract is by a constant
    if (chunk) begin
      run_d = run_past_word ? run_less_word : '0;
    end else if (reinit_q) begin
      run_d = '0;
    end else if (any_resolved) begin
      run_d = RunW'(seq_len_q - tail_len);
    end else begin
      run_d = run_plus_len;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      first_bit_q <= 1'b1;
      started_q <= 1'b0;
      aligned_q <= 1'b0;
      pack_valid_q <= 1'b0;
    end else if (job_start_i || abort_i) begin
      run_q <= '0;
      first_bit_q <= 1'b1;
      started_q <= 1'b0;
      aligned_q <= 1'b0;
      pack_valid_q <= 1'b0;
    end else begin
      if (fire) begin
        if (align_phase) begin
          aligned_q <= 1'b1;
        end else begin
          run_q <= run_d;
          started_q <= chunk;
          if (suppress) first_bit_q <= 1'b0;
          if (done) begin
            aligned_q <= 1'b0;
            if (reinit_q) first_bit_q <= 1'b1;
          end
        end
      end
      if (fire && emit) begin
        pack_valid_q <= 1'b1;
      end else if (pack_ready_i) begin
        pack_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire && emit) begin
      pack_q.data  <= word;
      pack_q.count <= PackCountW'(word_len);
      pack_q.align <= align_phase || (done && last_q);
      pack_q.last  <= done && last_q;
    end
  end

  assign pack_o = pack_q;
  assign pack_valid_o = pack_valid_q;
  assign stall_run_o = fire && chunk;
  assign idle_o = !item_valid_q && !pack_valid_q;

  `SLP_ASSERT_HANDSHAKE(pack, pack_valid_o, pack_ready_i, pack_o)
  `SLP_ASSERT(run_no_wrap, fire && !any_resolved |-> run_q <= RunMax - RunW'(seq_len_q))
  `SLP_ASSERT(pack_count_bound, fire && emit |-> word_len <= 8'(PackW))
  `SLP_ASSERT(literals_after_run, fire && (literal_len_q != '0) && !any_resolved |-> run_q == '0)

  // events a test should show
  `SLP_COVER(cover_run_past_word, run_q > RunW'(PackW))
  `SLP_COVER(cover_carry_long_run, fire && any_resolved && first_value && (run_q > RunW'(PackW)))

endmodule
