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
    output logic err_last_o,
    output logic checked_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  // rank stage: scan order, significance, levels and signs by rank
  logic rank_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the coefficients are used up in the rank stage, and synthesis drops their copy
  slp_hevc_item_t rank_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] rank_sig_q;
  logic [4:0] rank_sig_count_q;
  logic [3:0] rank_last_pos_q;
  logic [3:0] rank_first_pos_q;
  logic [15:0][15:0] rank_level_q;
  logic [15:0] rank_negative_q;

  logic [15:0] sig;
  logic [4:0] sig_count;
  logic [3:0] last_pos;
  logic [3:0] first_pos;
  logic [15:0][15:0] level;
  logic [15:0] negative;

  // flag stage result
  slp_hevc_prep_t prep_d;
  logic prep_valid_q;
  logic rank_move;
  logic record_bad;
  slp_err_e record_code;
  logic failed_q;

  always_comb begin
    logic [15:0] value;
    logic [ 3:0] rank;
    sig = '0;
    sig_count = '0;
    last_pos = '0;
    first_pos = '0;
    level = '0;
    negative = '0;
    sig = item_i.sig;
    for (int n = 0; n < 16; n++) begin
      value = item_i.coef[raster4(item_i.scan_idx, 4'(n))];
      rank  = '0;
      for (int m = n + 1; m < 16; m++) begin
        rank = rank + 4'(sig[m]);
      end
      if (sig[n]) begin
        level[rank] = value[15] ? 16'(-value) : value;
        negative[rank] = value[15];
        sig_count = sig_count + 5'd1;
        last_pos = 4'(n);
      end
    end
    for (int n = 15; n >= 0; n--) begin
      if (sig[n]) begin
        first_pos = 4'(n);
      end
    end
  end

  assign rank_move = rank_valid_q && (!prep_valid_q || prep_ready_i);
  assign item_ready_o = !halt_i && (!rank_valid_q || rank_move);

  // flag stage: greater1 and greater2 flags, hidden sign, remaining levels, last position
  always_comb begin
    logic hidden;
    logic parity;
    logic seen;
    logic [5:0] sb_pos;
    logic [3:0] raster_pos;
    logic [4:0] last_x;
    logic [4:0] last_y;
    logic [4:0] swap;
    logic [3:0] prefix;

    prep_d = '0;
    swap = '0;
    prefix = '0;
    record_bad = 1'b0;
    record_code = ErrNone;
    prep_d.kind = rank_item_q.kind;
    prep_d.two = rank_item_q.two;
    prep_d.sb = rank_item_q.sb;
    prep_d.has_last = rank_item_q.has_last;
    prep_d.has_csbf = rank_item_q.has_csbf;
    prep_d.blk_end = rank_item_q.blk_end;
    prep_d.log2_size = rank_item_q.log2_size;
    prep_d.c_idx = rank_item_q.c_idx;
    prep_d.scan_idx = rank_item_q.scan_idx;
    prep_d.csbf = rank_item_q.csbf;
    prep_d.sig = rank_sig_q;
    prep_d.sig_count = rank_sig_count_q;
    prep_d.level = rank_level_q;

    // significance flags run from the position after the last one, or from 15
    prep_d.sig_start = rank_item_q.has_last ? rank_last_pos_q - 4'd1 : 4'd15;
    prep_d.sig_none = rank_item_q.has_last && (rank_last_pos_q == 4'd0);
    prep_d.dc_inferred = rank_item_q.has_csbf && (rank_sig_q[15:1] == '0);

    seen = 1'b0;
    for (int k = 0; k < 8; k++) begin
      prep_d.gt1[k] = (5'(k) < rank_sig_count_q) && (rank_level_q[k] > 16'd1);
      if (prep_d.gt1[k] && !seen) begin
        seen = 1'b1;
        prep_d.g2_rank = 3'(k);
      end
    end
    prep_d.gt2 = seen && (rank_level_q[prep_d.g2_rank] > 16'd2);
    for (int k = 0; k < 16; k++) begin
      if (k < 8) begin
        prep_d.need[k] = prep_d.gt1[k] && (3'(k) != prep_d.g2_rank || prep_d.gt2);
      end else begin
        prep_d.need[k] = (5'(k) < rank_sig_count_q);
      end
    end

    hidden = rank_item_q.hiding && (rank_last_pos_q - rank_first_pos_q > 4'd3);
    parity = 1'b0;
    for (int k = 0; k < 16; k++) begin
      parity = parity ^ ((5'(k) < rank_sig_count_q) && rank_level_q[k][0]);
    end
    prep_d.sign = rank_negative_q;
    prep_d.sign_count = rank_sig_count_q - 5'(hidden);

    // last position, swapped for the vertical scan, and its prefix and suffix
    sb_pos = scan_pos(2'(rank_item_q.log2_size - 3'd2), rank_item_q.scan_idx, rank_item_q.sb);
    raster_pos = raster4(rank_item_q.scan_idx, rank_last_pos_q);
    last_x = {sb_pos[2:0], raster_pos[1:0]};
    last_y = {sb_pos[5:3], raster_pos[3:2]};
    if (rank_item_q.scan_idx == 2'd2) begin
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
    if (rank_item_q.kind == ItemSb) begin
      if (rank_sig_count_q == '0) begin
        record_bad  = 1'b1;
        record_code = ErrRecordEmpty;
      end else if (hidden && rank_negative_q[rank_sig_count_q[3:0]-4'd1] != parity) begin
        record_bad  = 1'b1;
        record_code = ErrSignParity;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= 1'b0;
      prep_valid_q <= 1'b0;
      failed_q <= 1'b0;
    end else if (flush_i) begin
      rank_valid_q <= 1'b0;
      prep_valid_q <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      if (item_valid_i && item_ready_o) begin
        rank_valid_q <= 1'b1;
      end else if (rank_move) begin
        rank_valid_q <= 1'b0;
      end
      if (rank_move && !record_bad && !failed_q && !halt_i) begin
        prep_valid_q <= 1'b1;
      end else if (prep_ready_i) begin
        prep_valid_q <= 1'b0;
      end
      if (rank_move && record_bad) begin
        failed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i && item_ready_o) begin
      rank_item_q <= item_i;
      rank_sig_q <= sig;
      rank_sig_count_q <= sig_count;
      rank_last_pos_q <= last_pos;
      rank_first_pos_q <= first_pos;
      rank_level_q <= level;
      rank_negative_q <= negative;
    end
    if (rank_move && !record_bad) begin
      prep_o <= prep_d;
    end
  end

  assign prep_valid_o = prep_valid_q;
  assign err_o.valid = rank_move && record_bad && !failed_q;
  assign err_o.code = record_code;
  assign err_last_o = rank_item_q.blk_end;

  // last item of a block through every record check
  assign checked_o = rank_move && rank_item_q.blk_end && !record_bad && !failed_q && !halt_i &&
      !flush_i;

  assign idle_o = !rank_valid_q && !prep_valid_q;

  `SLP_ASSERT(prep_hold, prep_valid_o && !prep_ready_i && !flush_i |=> prep_valid_o)

endmodule
