module slp_nbr
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic job_end_i,
    input slp_nbr_req_t req_i,
    output logic req_ready_o,
    output logic rsp_valid_o,
    output logic [NbrFlagsW-1:0] rsp_o,
    output logic idle_o
);

  `include "slp_assert.svh"

  localparam int unsigned WordW = 32;
  localparam int unsigned Words = NbrCols / 2;
  localparam int unsigned WordIdxW = $clog2(Words);
  localparam int unsigned HalfW = WordW / 2;

  typedef logic [1:0][NbrFlagsW-1:0] pair_t;

  // the word of columns 2k and 2k+1, held between its read and its single write
  pair_t word_q;
  logic [WordIdxW-1:0] word_idx_q;
  logic held_q;
  logic dirty_q;

  // read of a word that was not held, completed in the next cycle
  logic fill_q;
  logic fill_rd_q;
  logic fill_wr_q;
  logic fill_odd_q;
  logic [NbrFlagsW-1:0] fill_flags_q;
  logic [WordIdxW-1:0] fill_idx_q;

  logic flush_q;
  logic rsp_valid_q;
  logic [NbrFlagsW-1:0] rsp_q;

  logic req_any;
  logic [WordIdxW-1:0] req_idx;
  logic req_odd;
  logic hit;
  logic flush_now;
  logic evict;
  logic accept;
  pair_t fill_word;
  pair_t ram_pair;
  logic unused_rdata;

  logic ram_req;
  logic ram_we;
  logic [WordIdxW-1:0] ram_addr;
  logic [WordW-1:0] ram_wdata;
  logic [WordW-1:0] ram_rdata;

  function automatic pair_t merge(input pair_t word, input logic odd,
                                  input logic [NbrFlagsW-1:0] flags);
    pair_t result;
    result = word;
    result[odd] = flags;
    return result;
  endfunction

  function automatic logic [WordW-1:0] pack(input pair_t word);
    return {(HalfW - NbrFlagsW)'(0), word[1], (HalfW - NbrFlagsW)'(0), word[0]};
  endfunction

  assign req_any = req_i.rd || req_i.wr;
  assign req_idx = req_i.col[8:1];
  assign req_odd = req_i.col[0];
  assign hit = held_q && (word_idx_q == req_idx);

  // a job boundary writes back a dirty word before anything else
  assign flush_now = flush_q && !fill_q && dirty_q;

  // a request for another word writes the held word back first
  assign evict = req_any && !hit && dirty_q && !fill_q && !flush_q;

  assign req_ready_o = !fill_q && !flush_q && !job_start_i && !job_end_i && !(dirty_q && !hit);
  assign accept = req_any && req_ready_o;

  assign ram_pair = {ram_rdata[HalfW+:NbrFlagsW], ram_rdata[0+:NbrFlagsW]};
  assign unused_rdata = ^{ram_rdata[WordW-1:HalfW+NbrFlagsW], ram_rdata[HalfW-1:NbrFlagsW]};
  assign fill_word = fill_wr_q ? merge(ram_pair, fill_odd_q, fill_flags_q) : ram_pair;

  // single port: one access per cycle
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = word_idx_q;
    ram_wdata = pack(word_q);
    if (flush_now || evict) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
    end else if (fill_q) begin
      if (fill_wr_q && fill_odd_q) begin
        ram_req = 1'b1;
        ram_we = 1'b1;
        ram_addr = fill_idx_q;
        ram_wdata = pack(fill_word);
      end
    end else if (accept && !hit) begin
      ram_req  = 1'b1;
      ram_addr = req_idx;
    end else if (accept && req_i.wr && req_odd) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_wdata = pack(merge(word_q, 1'b1, req_i.flags));
    end
  end

  slp_ram_1p #(
      .Width(WordW),
      .Depth(Words)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      word_idx_q <= '0;
      held_q <= 1'b0;
      dirty_q <= 1'b0;
      fill_q <= 1'b0;
      fill_rd_q <= 1'b0;
      fill_wr_q <= 1'b0;
      fill_odd_q <= 1'b0;
      fill_flags_q <= '0;
      fill_idx_q <= '0;
      flush_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= 1'b0;

      if (job_start_i || job_end_i) begin
        flush_q <= 1'b1;
      end else if (flush_q && !fill_q) begin
        flush_q <= 1'b0;
        held_q  <= 1'b0;
      end
      if (flush_now || evict) begin
        dirty_q <= 1'b0;
      end

      if (fill_q) begin
        fill_q <= 1'b0;
        word_q <= fill_word;
        word_idx_q <= fill_idx_q;
        held_q <= 1'b1;
        dirty_q <= fill_wr_q && !fill_odd_q;
      end else if (accept && hit) begin
        if (req_i.rd) begin
          rsp_valid_q <= 1'b1;
          rsp_q <= word_q[req_odd];
        end
        if (req_i.wr) begin
          word_q  <= merge(word_q, req_odd, req_i.flags);
          dirty_q <= !req_odd;
        end
      end else if (accept) begin
        fill_q <= 1'b1;
        fill_rd_q <= req_i.rd;
        fill_wr_q <= req_i.wr;
        fill_odd_q <= req_odd;
        fill_flags_q <= req_i.flags;
        fill_idx_q <= req_idx;
        held_q <= 1'b0;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q || (fill_q && fill_rd_q);
  assign rsp_o = fill_q ? ram_pair[fill_odd_q] : rsp_q;
  assign idle_o = !fill_q && !flush_q && !rsp_valid_q;

  `SLP_ASSERT_HANDSHAKE(req, req_any, req_ready_o, req_i)
  `SLP_ASSERT(one_op, !(req_i.rd && req_i.wr))
  `SLP_ASSERT(no_accept_in_fill, fill_q |-> !accept)
  `SLP_ASSERT(dirty_is_held, dirty_q |-> held_q)
  `SLP_ASSERT(no_access_in_flush_write, flush_now |-> !accept)
  `SLP_ASSERT_KNOWN(ready_known, req_ready_o)
  `SLP_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)

endmodule
