module slp_bits_enc
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input slp_job_cfg_t job_cfg_i,
    input logic abort_i,
    input slp_pack_t pack_i,
    input logic pack_valid_i,
    output logic pack_ready_o,
    output slp_byte_beat_t sout_o,
    output logic sout_valid_o,
    input logic sout_ready_i,
    output logic overflow_o,
    output logic done_o,
    output logic [31:0] stream_bytes_o,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned AccW = 2 * PackW;
  localparam int unsigned AccCountW = $clog2(AccW + 1);
  localparam int unsigned DrainBytes = 4;
  localparam int unsigned DrainW = $clog2(DrainBytes + 1);
  localparam int unsigned EscBytes = DrainBytes + DrainBytes / 2;
  localparam int unsigned EscCountW = $clog2(EscBytes + 1);
  localparam int unsigned AsmBytes = BeatBytes + 8;
  localparam int unsigned AsmCountW = $clog2(AsmBytes + 1);
  localparam int unsigned LowW = 5;

  // job state
  logic running_q;
  logic ending_q;
  logic final_sent_q;
  logic ovf_q;
  logic done_q;
  logic err_q;

  // bit accumulator, first bit at the top
  logic [AccW-1:0] acc_q;
  logic [AccCountW-1:0] acc_count_q;
  logic [1:0] zeros_q;

  // beat assembly and output
  logic [AsmBytes-1:0][7:0] asm_q;
  logic [AsmCountW-1:0] asm_count_q;
  slp_byte_beat_t sout_q;
  logic sout_valid_q;

  // byte accounting
  logic [31:0] bytes_q;
  logic [31-LowW:0] bytes_high_inc_q;
  logic [LenW-1:0] room_q;
  logic [LenW-1-LowW:0] room_high_dec_q;

  logic src_done;
  logic can_move;
  logic move_last;
  logic move_full;
  logic asm_open;
  logic [DrainW-1:0] drain;
  logic [DrainBytes-1:0][7:0] head;
  logic [EscBytes-1:0][7:0] esc;
  logic [EscCountW-1:0] esc_count;
  logic [1:0] zeros_d;
  logic fits;
  logic ovf_now;
  logic [EscCountW-1:0] app_count;
  logic [EscBytes-1:0][7:0] app_bytes;
  logic [AsmBytes-1:0][7:0] asm_base;
  logic [AsmCountW-1:0] asm_base_count;
  logic accept;
  logic [PackW-1:0] word;
  logic [AccCountW-1:0] acc_pos;
  logic [AccCountW:0] acc_fill;
  logic [AccCountW-1:0] acc_count_d;
  logic done_now;
  logic [LowW:0] bytes_low;
  logic [LowW:0] room_low;

  // beat hand-off
  // a beat leaves only from an empty output register, one beat every two cycles, which is
  // above the six bytes per cycle that can arrive.
  assign src_done = ovf_q || (ending_q && (acc_count_q == '0));
  assign can_move = running_q && !sout_valid_q && !final_sent_q;
  assign move_last = can_move && src_done && (asm_count_q <= AsmCountW'(BeatBytes));
  assign move_full = can_move && !move_last && (asm_count_q >= AsmCountW'(BeatBytes));
  assign asm_open = ovf_q || (asm_count_q < AsmCountW'(BeatBytes)) || move_full;

  // drain whole bytes from the accumulator
  assign drain = (running_q && asm_open) ?
      ((acc_count_q >= AccCountW'(8 * DrainBytes)) ? DrainW'(DrainBytes) :
                                                     DrainW'(acc_count_q >> 3)) : '0;

  for (genvar i = 0; i < DrainBytes; i++) begin : g_head
    assign head[i] = acc_q[AccW-1-8*i-:8];
  end

  // emulation-prevention insertion
  always_comb begin
    logic [1:0] zeros;
    zeros = zeros_q;
    esc = '0;
    esc_count = '0;
    for (int i = 0; i < DrainBytes; i++) begin
      if (DrainW'(i) < drain) begin
        if (zeros == 2'd2 && head[i] <= 8'h03) begin
          esc[esc_count] = 8'h03;
          esc_count = esc_count + 1'b1;
          zeros = 2'd0;
        end
        esc[esc_count] = head[i];
        esc_count = esc_count + 1'b1;
        if (head[i] != 8'h00) begin
          zeros = 2'd0;
        end else if (zeros != 2'd2) begin
          zeros = zeros + 1'b1;
        end
      end
    end
    zeros_d = zeros;
  end

  // capacity, checked against the bytes left so no wide compare sits in this path
  assign fits = (room_q[LenW-1:EscCountW] != '0) || (room_q[EscCountW-1:0] >= esc_count);
  assign ovf_now = !ovf_q && !fits;
  assign app_count = ovf_q ? '0 : (fits ? esc_count : room_q[EscCountW-1:0]);

  always_comb begin
    app_bytes = esc;
    for (int j = 0; j < EscBytes; j++) begin
      if (EscCountW'(j) >= app_count) begin
        app_bytes[j] = 8'h00;
      end
    end
  end

  // append behind the bytes left after a hand-off
  assign asm_base = move_full ? (asm_q >> (8 * BeatBytes)) : asm_q;
  assign asm_base_count = move_full ? (asm_count_q - AsmCountW'(BeatBytes)) : asm_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_q <= '0;
      asm_count_q <= '0;
    end else if (job_start_i || abort_i || move_last) begin
      asm_q <= '0;
      asm_count_q <= '0;
    end else begin
      asm_q <= asm_base | ((AsmBytes * 8)'(app_bytes) << (8 * asm_base_count));
      asm_count_q <= asm_base_count + AsmCountW'(app_count);
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sout_valid_q <= 1'b0;
      sout_q <= '0;
    end else if (job_start_i || abort_i) begin
      sout_valid_q <= 1'b0;
    end else if (move_full || move_last) begin
      sout_valid_q <= 1'b1;
      sout_q.data  <= asm_q[BeatBytes-1:0];
      sout_q.count <= move_last ? 5'(asm_count_q) : 5'(BeatBytes);
      sout_q.last  <= move_last;
    end else if (sout_ready_i) begin
      sout_valid_q <= 1'b0;
    end
  end

  // accumulator: drain from the top, append the word behind what is left
  assign pack_ready_o = running_q && !ending_q && (acc_count_q <= AccCountW'(PackW));
  assign accept = pack_valid_i && pack_ready_o;
  assign word = pack_i.data & ~({PackW{1'b1}} >> pack_i.count);
  assign acc_pos = acc_count_q - AccCountW'({drain, 3'b000});
  assign acc_fill = (AccCountW + 1)'(acc_pos) + (accept ? (AccCountW + 1)'(pack_i.count) : '0);

  always_comb begin
    acc_count_d = acc_fill[AccCountW-1:0];
    if (accept && (pack_i.align || pack_i.last)) begin
      acc_count_d = AccCountW'((acc_fill + (AccCountW + 1)'(7)) & ~(AccCountW + 1)'(7));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      acc_count_q <= '0;
      zeros_q <= '0;
    end else if (job_start_i) begin
      acc_q <= '0;
      acc_count_q <= '0;
      zeros_q <= (job_cfg_i.zero_prefix > 2'd2) ? 2'd2 : job_cfg_i.zero_prefix;
    end else if (abort_i) begin
      acc_q <= '0;
      acc_count_q <= '0;
    end else begin
      acc_q <= (acc_q << (8 * drain)) | (accept ? ({word, PackW'(0)} >> acc_pos) : '0);
      acc_count_q <= acc_count_d;
      zeros_q <= zeros_d;
    end
  end

  // byte accounting
  // both counters add a few bytes to their low bits, and the carry or borrow selects high
  // bits held ready in a register of their own, so that synthesis cannot rebuild one long
  // carry chain behind the drain.
  assign bytes_low = (LowW + 1)'(bytes_q[LowW-1:0]) + (LowW + 1)'(esc_count);
  assign room_low  = (LowW + 1)'(room_q[LowW-1:0]) - (LowW + 1)'(app_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bytes_q <= '0;
      bytes_high_inc_q <= 1;
      room_q <= '0;
      room_high_dec_q <= '1;
      ovf_q <= 1'b0;
    end else if (job_start_i) begin
      bytes_q <= '0;
      bytes_high_inc_q <= 1;
      room_q <= job_cfg_i.slice_len;
      room_high_dec_q <= job_cfg_i.slice_len[LenW-1:LowW] - 1'b1;
      ovf_q <= 1'b0;
    end else if (!abort_i) begin
      bytes_q <= {bytes_low[LowW] ? bytes_high_inc_q : bytes_q[31:LowW], bytes_low[LowW-1:0]};
      if (bytes_low[LowW]) begin
        bytes_high_inc_q <= bytes_high_inc_q + 1'b1;
      end
      room_q <= {room_low[LowW] ? room_high_dec_q : room_q[LenW-1:LowW], room_low[LowW-1:0]};
      if (room_low[LowW]) begin
        room_high_dec_q <= room_high_dec_q - 1'b1;
      end
      ovf_q <= ovf_q || ovf_now;
    end
  end

  // job sequencing
  assign done_now = running_q && final_sent_q && !sout_valid_q && ending_q && (acc_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      ending_q <= 1'b0;
      final_sent_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= 1'b0;
    end else if (job_start_i) begin
      running_q <= 1'b1;
      ending_q <= 1'b0;
      final_sent_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= 1'b0;
    end else if (abort_i) begin
      running_q <= 1'b0;
      ending_q <= 1'b0;
      final_sent_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= 1'b0;
    end else begin
      if (accept && pack_i.last) begin
        ending_q <= 1'b1;
      end
      if (move_last) begin
        final_sent_q <= 1'b1;
      end
      if (done_now) begin
        running_q <= 1'b0;
      end
      done_q <= done_now;
      err_q  <= done_now && ovf_q;
    end
  end

  assign sout_o = sout_q;
  assign sout_valid_o = sout_valid_q;
  assign overflow_o = ovf_q;
  assign done_o = done_q;
  assign stream_bytes_o = bytes_q;
  assign err_o.valid = err_q;
  assign err_o.code = err_q ? ErrStreamOverflow : ErrNone;
  assign idle_o = !running_q;

  logic unused_cfg;
  assign unused_cfg = ^job_cfg_i;

  `SLP_ASSERT(pack_width, pack_valid_i |-> (pack_i.count <= PackCountW'(PackW)))
  `SLP_ASSERT(pack_only_in_job, pack_valid_i |-> (running_q && !ending_q) || abort_i)
  `SLP_ASSERT(pack_hold, pack_valid_i && !pack_ready_o && !abort_i |=> pack_valid_i || abort_i)
  `SLP_ASSERT(pack_stable, pack_valid_i && !pack_ready_o && !abort_i |=> $stable(pack_i) || abort_i)
  `SLP_ASSERT(sout_hold, sout_valid_o && !sout_ready_i && !abort_i |=> sout_valid_o || abort_i)
  `SLP_ASSERT(sout_stable, sout_valid_o && !sout_ready_i |=> $stable(sout_o))
  `SLP_ASSERT(sout_full_unless_last, sout_valid_o && !sout_o.last |-> (sout_o.count == 5'd16))
  `SLP_ASSERT(start_when_idle, job_start_i |-> !running_q)
  `SLP_ASSERT(acc_in_range, acc_count_q <= AccCountW'(AccW))
  `SLP_ASSERT(asm_in_range, asm_count_q <= AsmCountW'(BeatBytes + EscBytes - 1))
  `SLP_ASSERT(acc_tail_clear, (acc_q & ({AccW{1'b1}} >> acc_count_q)) == '0)
  `SLP_ASSERT(one_final_beat, sout_valid_o && sout_o.last |-> final_sent_q)
  `SLP_ASSERT_KNOWN(ready_known, pack_ready_o)
  `SLP_ASSERT_KNOWN(sout_valid_known, sout_valid_o)
  `SLP_ASSERT_KNOWN(done_known, done_o)

endmodule
