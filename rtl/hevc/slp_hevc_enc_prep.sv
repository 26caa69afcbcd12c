module slp_hevc_enc_prep
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic halt_i,
    input slp_hevc_item_t item_i,
    input logic item_valid_i,
    output logic item_ready_o,
    output slp_hevc_prep_t prep_o,
    output logic prep_valid_o,
    input logic prep_ready_i,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  // stage 1: scan order, significance, levels and signs by rank
  logic s1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the coefficients are used up in stage 1, and synthesis drops their copy
  slp_hevc_item_t s1_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] s1_sig_q;
  logic [4:0] s1_count_q;
  logic [3:0] s1_high_q;
  logic [3:0] s1_low_q;
  logic [15:0][15:0] s1_level_q;
  logic [15:0] s1_neg_q;

  logic [15:0] sig;
  logic [4:0] count;
  logic [3:0] high;
  logic [3:0] low;
  logic [15:0][15:0] level;
  logic [15:0] neg;

  // stage 2 result
  slp_hevc_prep_t prep_d;
  logic prep_valid_q;
  logic s1_move;
  logic s2_bad;
  slp_err_e s2_code;
  logic err_q;

  always_comb begin
    logic [15:0] value;
    logic [ 3:0] rank;
    sig   = '0;
    count = '0;
    high  = '0;
    low   = '0;
    level = '0;
    neg   = '0;
    sig   = item_i.sig;
    for (int n = 0; n < 16; n++) begin
      value = item_i.coef[raster4(item_i.scan_idx, 4'(n))];
      rank  = '0;
      for (int m = n + 1; m < 16; m++) begin
        rank = rank + 4'(sig[m]);
      end
      if (sig[n]) begin
        level[rank] = value[15] ? 16'(-value) : value;
        neg[rank] = value[15];
        count = count + 5'd1;
        high = 4'(n);
      end
    end
    for (int n = 15; n >= 0; n--) begin
      if (sig[n]) begin
        low = 4'(n);
      end
    end
  end

  assign s1_move = s1_valid_q && (!prep_valid_q || prep_ready_i);
  assign item_ready_o = !halt_i && (!s1_valid_q || s1_move);

  // stage 2: greater1 and greater2 flags, hidden sign, remaining levels, last position
  always_comb begin
    logic hidden;
    logic parity;
    logic seen;
    logic [5:0] pos;
    logic [3:0] rast;
    logic [4:0] last_x;
    logic [4:0] last_y;
    logic [4:0] swap;
    logic [3:0] prefix;

    prep_d = '0;
    swap = '0;
    prefix = '0;
    s2_bad = 1'b0;
    s2_code = ErrNone;
    prep_d.kind = s1_item_q.kind;
    prep_d.two = s1_item_q.two;
    prep_d.sb = s1_item_q.sb;
    prep_d.has_last = s1_item_q.has_last;
    prep_d.has_csbf = s1_item_q.has_csbf;
    prep_d.blk_end = s1_item_q.blk_end;
    prep_d.log2_size = s1_item_q.log2_size;
    prep_d.c_idx = s1_item_q.c_idx;
    prep_d.scan_idx = s1_item_q.scan_idx;
    prep_d.csbf = s1_item_q.csbf;
    prep_d.sig = s1_sig_q;
    prep_d.sig_count = s1_count_q;
    prep_d.level = s1_level_q;

    // significance flags run from the position after the last one, or from 15
    prep_d.sig_start = s1_item_q.has_last ? s1_high_q - 4'd1 : 4'd15;
    prep_d.sig_none = s1_item_q.has_last && (s1_high_q == 4'd0);
    prep_d.dc_inferred = s1_item_q.has_csbf && (s1_sig_q[15:1] == '0);

    seen = 1'b0;
    for (int k = 0; k < 8; k++) begin
      prep_d.gt1[k] = (5'(k) < s1_count_q) && (s1_level_q[k] > 16'd1);
      if (prep_d.gt1[k] && !seen) begin
        seen = 1'b1;
        prep_d.g2_rank = 3'(k);
      end
    end
    prep_d.gt2 = seen && (s1_level_q[prep_d.g2_rank] > 16'd2);
    for (int k = 0; k < 16; k++) begin
      if (k < 8) begin
        prep_d.need[k] = prep_d.gt1[k] && (3'(k) != prep_d.g2_rank || prep_d.gt2);
      end else begin
        prep_d.need[k] = (5'(k) < s1_count_q);
      end
    end

    hidden = s1_item_q.hiding && (s1_high_q - s1_low_q > 4'd3);
    parity = 1'b0;
    for (int k = 0; k < 16; k++) begin
      parity = parity ^ ((5'(k) < s1_count_q) && s1_level_q[k][0]);
    end
    prep_d.sign = s1_neg_q;
    prep_d.sign_count = s1_count_q - 5'(hidden);

    // last position, swapped for the vertical scan, and its prefix and suffix
    pos = scan_pos(2'(s1_item_q.log2_size - 3'd2), s1_item_q.scan_idx, s1_item_q.sb);
    rast = raster4(s1_item_q.scan_idx, s1_high_q);
    last_x = {pos[2:0], rast[1:0]};
    last_y = {pos[5:3], rast[3:2]};
    if (s1_item_q.scan_idx == 2'd2) begin
      swap   = last_x;
      last_x = last_y;
      last_y = swap;
    end
    prefix = last_prefix(last_x);
    prep_d.x_prefix = prefix;
    prep_d.x_sfx_len = (prefix > 4'd3) ? 3'(prefix[3:1] - 3'd1) : 3'd0;
    prep_d.x_sfx = 3'(last_x & ((5'd1 << prep_d.x_sfx_len) - 5'd1));
    prefix = last_prefix(last_y);
    prep_d.y_prefix = prefix;
    prep_d.y_sfx_len = (prefix > 4'd3) ? 3'(prefix[3:1] - 3'd1) : 3'd0;
    prep_d.y_sfx = 3'(last_y & ((5'd1 << prep_d.y_sfx_len) - 5'd1));

    // record checks
    if (s1_item_q.kind == ItemSb) begin
      if (s1_count_q == '0) begin
        s2_bad  = 1'b1;
        s2_code = ErrRecordEmpty;
      end else if (hidden && s1_neg_q[s1_count_q[3:0]-4'd1] != parity) begin
        s2_bad  = 1'b1;
        s2_code = ErrSignParity;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      prep_valid_q <= 1'b0;
      err_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      prep_valid_q <= 1'b0;
      err_q <= 1'b0;
    end else begin
      if (item_valid_i && item_ready_o) begin
        s1_valid_q <= 1'b1;
      end else if (s1_move) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_move && !s2_bad && !err_q && !halt_i) begin
        prep_valid_q <= 1'b1;
      end else if (prep_ready_i) begin
        prep_valid_q <= 1'b0;
      end
      if (s1_move && s2_bad) begin
        err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i && item_ready_o) begin
      s1_item_q  <= item_i;
      s1_sig_q   <= sig;
      s1_count_q <= count;
      s1_high_q  <= high;
      s1_low_q   <= low;
      s1_level_q <= level;
      s1_neg_q   <= neg;
    end
    if (s1_move && !s2_bad) begin
      prep_o <= prep_d;
    end
  end

  assign prep_valid_o = prep_valid_q;
  assign err_o.valid = s1_move && s2_bad && !err_q;
  assign err_o.code = s2_code;
  assign idle_o = !s1_valid_q && !prep_valid_q;

  `SLP_ASSERT(prep_hold, prep_valid_o && !prep_ready_i && !flush_i |=> prep_valid_o)

endmodule
