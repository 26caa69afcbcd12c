module slp_avc_enc
  import slp_pkg::*;
  import slp_avc_pkg::*;
#(
    parameter bit NbrFromUnit = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input slp_job_cfg_t job_cfg_i,
    input logic abort_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    input slp_rd_beat_t rin_i,
    input logic rin_valid_i,
    output logic rin_ready_o,
    output slp_enc_bin_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    output logic done_valid_o,
    output logic done_cbf_o,
    output logic [SbCountW-1:0] done_sb_count_o,
    input slp_unit_t unit_i,
    input logic unit_valid_i,
    output logic unit_ready_o,
    input slp_avc_nbr_t nbr_i,
    output slp_nbr_req_t nbr_req_o,
    input logic nbr_ready_i,
    input logic nbr_rsp_valid_i,
    input logic [NbrFlagsW-1:0] nbr_rsp_i,
    output slp_err_ev_t err_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned StringW = 32;
  localparam int unsigned StringCountW = 6;

  typedef enum logic [3:0] {
    EncIdle,
    EncHeader,
    EncLow,
    EncHigh,
    EncScan,
    EncCbf,
    EncSig,
    EncFetch,
    EncPrefix,
    EncBypass,
    EncFail
  } enc_state_e;

  enc_state_e state_q;
  enc_state_e state_d;
  slp_resid_t block_q;
  logic field_q;
  idx_t last_idx_q;
  logic cbf_q;
  logic [SbCountW-1:0] sb_count_q;
  logic [15:0][CoefW-1:0] coef_q;
  logic [15:0] sig_map_q;
  idx_t last_sig_q;
  logic packet_done_q;
  logic halt_q;
  slp_err_ev_t err_q;

  // significance map position
  idx_t pos_q;
  logic last_half_q;

  // coefficients fetched and binarized ahead of the one being coded
  logic [15:0] fetch_map_q;
  logic fetch_valid_q;
  logic [CoefW-1:0] fetch_value_q;
  logic next_valid_q;
  logic [3:0] next_prefix_len_q;
  logic [3:0] next_prefix_ones_q;
  logic [StringW-1:0] next_string_q;
  logic [StringCountW-1:0] next_string_len_q;
  logic next_level_gt1_q;

  // coefficient being coded
  idx_t level_idx_q;
  logic [3:0] prefix_len_q;
  logic [3:0] prefix_ones_q;
  logic [3:0] prefix_pos_q;
  logic [StringW-1:0] string_q;
  logic [StringCountW-1:0] string_len_q;
  logic [StringCountW-1:0] string_pos_q;
  logic level_gt1_q;
  logic [2:0] eq1_count_q;
  logic [2:0] gt1_count_q;
  logic [CtxW-1:0] sig_base_q;
  logic [CtxW-1:0] last_base_q;
  logic [CtxW-1:0] abs_base_q;

  logic take_block;
  logic take_beat;
  logic beat_missing;
  logic accept;
  logic done;
  logic err_now;
  slp_err_e err_code;
  logic header_bad;
  logic [1:0] cbf_inc;
  logic cbf_ready;
  logic cbf_idle;
  logic store_cbf;
  logic [15:0] levels_left;
  logic [2:0] eq1_inc;
  logic [2:0] gt1_cap;
  logic unused_inputs;
  slp_rec_hdr_t beat_hdr;
  logic prep_escape;
  logic [3:0] prep_prefix_ones;
  logic [3:0] prep_prefix_len;
  logic [StringW-1:0] prep_string;
  logic [StringCountW-1:0] prep_string_len;
  logic prep_abs_one;
  logic [1:0] sig_count;
  logic [1:0][CtxW-1:0] sig_ctx;
  logic [1:0] sig_value;
  idx_t sig_pos_next;
  logic sig_last_half_next;
  logic sig_end;
  logic [15:0] scan_map;
  logic coef_end;
  logic next_take;
  logic prep_load;
  logic fetch_load;

  // coded_block_flag contexts and units
  slp_avc_cbf #(
      .NbrFromUnit(NbrFromUnit)
  ) u_cbf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start_i),
      .abort_i         (abort_i),
      .unit_i          (unit_i),
      .unit_valid_i    (unit_valid_i),
      .unit_ready_o    (unit_ready_o),
      .nbr_i           (nbr_i),
      .between_blocks_i(state_q == EncIdle && !halt_q),
      .nbr_req_o       (nbr_req_o),
      .nbr_ready_i     (nbr_ready_i),
      .nbr_rsp_valid_i (nbr_rsp_valid_i),
      .nbr_rsp_i       (nbr_rsp_i),
      .cat_i           (block_q.cat),
      .blk_idx_i       (block_q.blk_idx),
      .c_idx_i         (block_q.c_idx),
      .ctx_inc_o       (cbf_inc),
      .store_i         (store_cbf),
      .store_cbf_i     (cbf_q),
      .ready_o         (cbf_ready),
      .idle_o          (cbf_idle)
  );

  // record input

  assign take_block = resid_valid_i && resid_ready_o;
  assign resid_ready_o = (state_q == EncIdle) && cbf_ready && !halt_q && !abort_i;

  // the job's packet ended, or ends here without data
  assign beat_missing = packet_done_q || (rin_i.count == '0);

  assign beat_hdr = slp_rec_hdr_t'(rin_i.data);

  // reserved fields, scan index and bypass flag are not checked for H.264
  assign header_bad = (beat_hdr.magic != RecordMagic) || beat_hdr.standard ||
      (beat_hdr.blk_tag != block_q.blk_tag) || (beat_hdr.c_idx != block_q.c_idx) ||
      (beat_hdr.size_or_cat != block_q.cat) || (beat_hdr.blk_idx != block_q.blk_idx) ||
      (beat_hdr.cbf ? (beat_hdr.bitmap != 64'd1 || beat_hdr.sb_count != SbCountW'(1)) :
                      (beat_hdr.bitmap != 64'd0 || beat_hdr.sb_count != SbCountW'(0)));

  // beats carrying an error response are left to the abort that follows
  always_comb begin
    rin_ready_o = 1'b0;
    if (state_q inside {EncHeader, EncLow, EncHigh}) begin
      rin_ready_o = !packet_done_q && !rin_i.err && !halt_q && !abort_i;
    end
  end

  assign take_beat = rin_valid_i && rin_ready_o;

  // checks

  always_comb begin
    logic any_coef;
    logic stray;
    any_coef = 1'b0;
    stray = 1'b0;
    for (int k = 0; k < 16; k++) begin
      any_coef = any_coef || (coef_q[k] != '0);
      if (block_q.cat == 3'd3 && k >= 4) begin
        stray = stray || (coef_q[k] != '0);
      end
    end
    if ((block_q.cat == 3'd1 || block_q.cat == 3'd4) && coef_q[0] != '0) begin
      stray = 1'b1;
    end
    err_now  = 1'b0;
    err_code = ErrNone;
    if (state_q inside {EncHeader, EncLow, EncHigh} && rin_valid_i && !rin_i.err && !halt_q &&
        (beat_missing || (state_q == EncHeader && header_bad))) begin
      err_now  = 1'b1;
      err_code = beat_missing ? ErrRecordUnderrun : ErrRecordField;
    end else if (state_q inside {EncHeader, EncLow, EncHigh} && packet_done_q && !halt_q) begin
      err_now  = 1'b1;
      err_code = ErrRecordUnderrun;
    end else if (state_q == EncScan && (!any_coef || stray)) begin
      err_now  = 1'b1;
      err_code = any_coef ? ErrRecordField : ErrRecordEmpty;
    end
    if (abort_i) begin
      err_now = 1'b0;
    end
  end

  // coefficient preparation

  // UEG0 of one coefficient: prefix length, EG0 suffix and sign as a bypass string
  always_comb begin
    logic [CoefW-1:0] value;
    logic [CoefW:0] abs_minus1;
    logic [CoefW:0] suffix_plus1;
    logic [3:0] suffix_k;
    value = fetch_value_q;

    // |v| - 1 is ~v for a negative v, which keeps a negation off the path
    abs_minus1 = value[CoefW-1] ? {1'b0, ~value} : {1'b0, value - 1'b1};
    suffix_plus1 = abs_minus1 - (CoefW + 1)'(AvcPrefixMax) + 1'b1;
    suffix_k = '0;
    for (int b = 0; b < CoefW; b++) begin
      if (suffix_plus1[b]) begin
        suffix_k = 4'(b);
      end
    end
    prep_escape = (abs_minus1 >= (CoefW + 1)'(AvcPrefixMax));
    prep_prefix_ones = prep_escape ? 4'(AvcPrefixMax) : abs_minus1[3:0];
    prep_prefix_len = prep_escape ? 4'(AvcPrefixMax) : abs_minus1[3:0] + 4'd1;
    prep_string = '0;
    if (prep_escape) begin
      // k ones, a zero, the k bits below the leading one, then the sign
      for (int j = 0; j < 15; j++) begin
        if (j < int'(suffix_k)) begin
          prep_string[j] = 1'b1;
          prep_string[int'(suffix_k)+1+j] = suffix_plus1[int'(suffix_k)-1-j];
        end
      end
      prep_string[2*int'(suffix_k)+1] = value[CoefW-1];
      prep_string_len = StringCountW'(2 * int'(suffix_k) + 2);
    end else begin
      prep_string[0]  = value[CoefW-1];
      prep_string_len = StringCountW'(1);
    end
    prep_abs_one = (abs_minus1 == '0);
  end

  // bin requests

  assign eq1_inc = (gt1_count_q != 3'd0) ? 3'd0 : (eq1_count_q >= 3'd3) ? 3'd4 : eq1_count_q + 3'd1;

  always_comb begin
    logic [2:0] limit;
    limit   = (block_q.cat == 3'd3) ? 3'd3 : 3'd4;
    gt1_cap = (gt1_count_q > limit) ? limit : gt1_count_q;
  end

  assign levels_left = sig_map_q & ((16'd1 << level_idx_q) - 16'd1);

  // two significance map bins per request: sig of pos, then last of pos when it is set
  always_comb begin
    idx_t pos;
    logic last_half;
    logic stop;
    sig_count = 2'd0;
    sig_ctx = '0;
    sig_value = '0;
    pos = pos_q;
    last_half = last_half_q;
    stop = 1'b0;
    sig_pos_next = pos_q;
    sig_last_half_next = last_half_q;
    sig_end = 1'b0;
    for (int n = 0; n < 2; n++) begin
      if (!stop) begin
        sig_count = sig_count + 2'd1;
        if (!last_half) begin
          sig_ctx[n]   = sig_base_q + CtxW'(sig_inc(block_q.cat, pos));
          sig_value[n] = sig_map_q[pos];
          if (sig_map_q[pos]) begin
            last_half = 1'b1;
          end else if (pos + 4'd1 == last_idx_q) begin
            stop = 1'b1;
          end else begin
            pos = pos + 4'd1;
          end
        end else begin
          sig_ctx[n] = last_base_q + CtxW'(sig_inc(block_q.cat, pos));
          sig_value[n] = (pos == last_sig_q);
          last_half = 1'b0;
          if (pos == last_sig_q || pos + 4'd1 == last_idx_q) begin
            stop = 1'b1;
          end else begin
            pos = pos + 4'd1;
          end
        end
      end
    end
    sig_pos_next = pos;
    sig_last_half_next = last_half;
    sig_end = stop;
  end

  always_comb begin
    logic [3:0] prefix_left;
    bin_req_o = '0;
    bin_req_o.kind = BinRegular;
    bin_req_o.count = 5'd1;
    bin_req_o.term = TermEndOfSlice;
    bin_req_valid_o = 1'b0;
    prefix_left = prefix_len_q - prefix_pos_q;
    unique case (state_q)
      EncCbf: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.ctx[0] = CtxW'(AvcCbfOffset) + cbf_offset(block_q.cat) + CtxW'(cbf_inc);
        bin_req_o.ctx[1] = bin_req_o.ctx[0];
        bin_req_o.value[0] = cbf_q;
      end
      EncSig: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.count = 5'(sig_count);
        bin_req_o.ctx = sig_ctx;
        bin_req_o.value[1:0] = sig_value;
        if (sig_count == 2'd1) begin
          bin_req_o.ctx[1] = sig_ctx[0];
        end
      end
      EncPrefix: begin
        // bin 0 on its own context, bins 1 to 13 on one shared context
        bin_req_valid_o = 1'b1;
        bin_req_o.count = (prefix_left >= 4'd2) ? 5'd2 : 5'd1;
        bin_req_o.ctx[0] = abs_base_q +
            ((prefix_pos_q == 4'd0) ? CtxW'(eq1_inc) : CtxW'(5) + CtxW'(gt1_cap));
        bin_req_o.ctx[1] = abs_base_q + CtxW'(5) + CtxW'(gt1_cap);
        bin_req_o.value[0] = (prefix_pos_q < prefix_ones_q);
        bin_req_o.value[1] = (prefix_pos_q + 4'd1 < prefix_ones_q);
      end
      EncBypass: begin
        bin_req_valid_o = 1'b1;
        bin_req_o.kind = BinBypass;
        bin_req_o.count = ((string_len_q - string_pos_q) >= StringCountW'(4)) ? 5'd4 :
            5'(string_len_q - string_pos_q);
        bin_req_o.value[3:0] = 4'(string_q >> string_pos_q);
      end
      default: begin
      end
    endcase
    if (halt_q || abort_i) begin
      bin_req_valid_o = 1'b0;
    end
  end

  assign accept = bin_req_valid_o && bin_req_ready_i;
  assign store_cbf = accept && (state_q == EncCbf);

  // significance map in list order
  always_comb begin
    scan_map = '0;
    for (int i = 0; i < 16; i++) begin
      if (idx_t'(i) <= last_idx_q) begin
        scan_map[i] = (coef_q[coef_slot(block_q.cat, field_q, idx_t'(i))] != '0);
      end
    end
  end

  // coefficient pipeline: fetch in list order, binarize, then code
  assign coef_end = accept && ((state_q == EncSig && sig_end) ||
                               (state_q == EncBypass &&
                                (string_len_q - string_pos_q <= StringCountW'(4)) &&
                                levels_left != '0));
  assign next_take = next_valid_q && (coef_end || state_q == EncFetch);
  assign prep_load = fetch_valid_q && (!next_valid_q || next_take);
  assign fetch_load = (fetch_map_q != '0) && (!fetch_valid_q || prep_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_map_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_value_q <= '0;
      next_valid_q <= 1'b0;
      next_prefix_len_q <= '0;
      next_prefix_ones_q <= '0;
      next_string_q <= '0;
      next_string_len_q <= '0;
      next_level_gt1_q <= 1'b0;
    end else if (job_start_i || take_block || abort_i || halt_q) begin
      fetch_map_q   <= '0;
      fetch_valid_q <= 1'b0;
      next_valid_q  <= 1'b0;
    end else if (state_q == EncScan) begin
      fetch_map_q   <= scan_map;
      fetch_valid_q <= 1'b0;
      next_valid_q  <= 1'b0;
    end else begin
      if (fetch_load) begin
        fetch_value_q <= coef_q[coef_slot(block_q.cat, field_q, top_bit(fetch_map_q))];
        fetch_map_q[top_bit(fetch_map_q)] <= 1'b0;
        fetch_valid_q <= 1'b1;
      end else if (prep_load) begin
        fetch_valid_q <= 1'b0;
      end
      if (prep_load) begin
        next_prefix_len_q <= prep_prefix_len;
        next_prefix_ones_q <= prep_prefix_ones;
        next_string_q <= prep_string;
        next_string_len_q <= prep_string_len;
        next_level_gt1_q <= !prep_abs_one;
        next_valid_q <= 1'b1;
      end else if (next_take) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // sequencing

  always_comb begin
    state_d = state_q;
    done = 1'b0;
    unique case (state_q)
      EncHeader: begin
        if (take_beat) begin
          state_d = beat_hdr.cbf ? EncLow : EncCbf;
        end
      end
      EncLow: begin
        if (take_beat) begin
          state_d = EncHigh;
        end
      end
      EncHigh: begin
        if (take_beat) begin
          state_d = EncScan;
        end
      end
      EncScan: state_d = EncCbf;
      EncCbf: begin
        if (accept) begin
          state_d = cbf_q ? EncSig : EncIdle;
          done = !cbf_q;
        end
      end
      EncSig: begin
        if (coef_end) begin
          state_d = next_valid_q ? EncPrefix : EncFetch;
        end
      end
      EncFetch: begin
        if (next_valid_q) begin
          state_d = EncPrefix;
        end
      end
      EncPrefix: begin
        if (accept && (prefix_len_q - prefix_pos_q <= 4'd2)) begin
          state_d = EncBypass;
        end
      end
      EncBypass: begin
        if (accept && (string_len_q - string_pos_q <= StringCountW'(4))) begin
          if (coef_end) begin
            state_d = next_valid_q ? EncPrefix : EncFetch;
          end else begin
            state_d = EncIdle;
            done = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase
    if (take_block) begin
      state_d = EncHeader;
    end
    if (err_now) begin
      state_d = EncFail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EncIdle;
      block_q <= '0;
      field_q <= 1'b0;
      last_idx_q <= '0;
      cbf_q <= 1'b0;
      sb_count_q <= '0;
      coef_q <= '0;
      sig_map_q <= '0;
      last_sig_q <= '0;
      packet_done_q <= 1'b0;
      halt_q <= 1'b0;
      err_q <= '0;
      pos_q <= '0;
      last_half_q <= 1'b0;
      level_idx_q <= '0;
      prefix_len_q <= '0;
      prefix_ones_q <= '0;
      prefix_pos_q <= '0;
      string_q <= '0;
      string_len_q <= '0;
      string_pos_q <= '0;
      level_gt1_q <= 1'b0;
      eq1_count_q <= '0;
      gt1_count_q <= '0;
      sig_base_q <= '0;
      last_base_q <= '0;
      abs_base_q <= '0;
    end else if (job_start_i) begin
      state_q <= EncIdle;
      packet_done_q <= 1'b0;
      halt_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_q   <= '{valid: err_now, code: err_code};
      state_q <= state_d;

      // the job unit drops the rest of an aborted job's record packet
      if (abort_i || halt_q) begin
        halt_q  <= 1'b1;
        state_q <= EncIdle;
      end
      if (take_beat && rin_i.last) begin
        packet_done_q <= 1'b1;
      end

      if (take_block) begin
        block_q <= resid_i;
        field_q <= job_cfg_i.field_pic;
        last_idx_q <= last_index(resid_i.cat);
        sig_base_q <= CtxW'(job_cfg_i.field_pic ? AvcSigFieldOffset : AvcSigFrameOffset) +
            sig_offset(
            resid_i.cat
        );
        last_base_q <= CtxW'(job_cfg_i.field_pic ? AvcLastFieldOffset : AvcLastFrameOffset) +
            sig_offset(
            resid_i.cat
        );
        abs_base_q <= CtxW'(AvcAbsOffset) + abs_offset(resid_i.cat);
        coef_q <= '0;
      end

      if (take_beat) begin
        unique case (state_q)
          EncHeader: begin
            cbf_q <= beat_hdr.cbf;
            sb_count_q <= beat_hdr.sb_count;
          end
          EncLow:  coef_q[7:0] <= rin_i.data;
          EncHigh: coef_q[15:8] <= rin_i.data;
          default: begin
          end
        endcase
      end

      // significance map in list order
      if (state_q == EncScan) begin
        sig_map_q <= scan_map;
        last_sig_q <= top_bit(scan_map);
        pos_q <= '0;
        last_half_q <= 1'b0;
        eq1_count_q <= '0;
        gt1_count_q <= '0;
      end

      if (accept && state_q == EncSig) begin
        pos_q <= sig_pos_next;
        last_half_q <= sig_last_half_next;
        if (sig_end) begin
          level_idx_q <= last_sig_q;
        end
      end

      if (accept && state_q == EncPrefix) begin
        prefix_pos_q <= prefix_pos_q + 4'(bin_req_o.count);
        if (prefix_len_q - prefix_pos_q <= 4'd2) begin
          if (level_gt1_q) begin
            gt1_count_q <= (gt1_count_q == 3'd4) ? gt1_count_q : gt1_count_q + 3'd1;
          end else begin
            eq1_count_q <= (eq1_count_q == 3'd4) ? eq1_count_q : eq1_count_q + 3'd1;
          end
        end
      end

      if (accept && state_q == EncBypass) begin
        string_pos_q <= string_pos_q + StringCountW'(bin_req_o.count);
        if (string_len_q - string_pos_q <= StringCountW'(4)) begin
          level_idx_q <= top_bit(levels_left);
        end
      end

      if (next_take) begin
        prefix_len_q <= next_prefix_len_q;
        prefix_ones_q <= next_prefix_ones_q;
        prefix_pos_q <= '0;
        string_q <= next_string_q;
        string_len_q <= next_string_len_q;
        string_pos_q <= '0;
        level_gt1_q <= next_level_gt1_q;
      end
    end
  end

  assign unused_inputs = ^{job_cfg_i, block_q.log2_size, block_q.scan_idx, block_q.tq_bypass,
                           rin_i.lo, beat_hdr.reserved48, beat_hdr.reserved31,
                           beat_hdr.reserved19, beat_hdr.scan_idx, beat_hdr.reserved7,
                           beat_hdr.tq_bypass};

  assign done_valid_o = done && !halt_q && !abort_i;
  assign done_cbf_o = cbf_q;
  assign done_sb_count_o = sb_count_q;
  assign err_o = err_q;
  assign idle_o = (state_q == EncIdle) && cbf_idle;

  // checks
  `SLP_ASSERT(
      req_hold,
      bin_req_valid_o && !bin_req_ready_i && !abort_i |=> bin_req_valid_o || abort_i || halt_q)
  `SLP_ASSERT(req_stable, bin_req_valid_o && !bin_req_ready_i && !abort_i |=> $stable(bin_req_o)
                          || abort_i || halt_q)
  `SLP_ASSERT(beats_in_block, take_beat |-> state_q inside {EncHeader, EncLow, EncHigh})
  `SLP_ASSERT(block_in_idle, take_block |-> state_q == EncIdle)
  `SLP_ASSERT(string_fits, prep_load |-> prep_string_len <= StringCountW'(StringW))
  `SLP_ASSERT(coefficient_ahead,
              state_q == EncFetch |-> next_valid_q || fetch_valid_q || fetch_map_q != '0)
  `SLP_ASSERT_KNOWN(req_valid_known, bin_req_valid_o)

endmodule
