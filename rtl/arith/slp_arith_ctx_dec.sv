module slp_arith_ctx_dec
  import slp_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               regular_i,
    input  slp_ctx_sel_e                                       sel_i,
    input  logic         [          1:0][  CtxW-1:0]           ctx_a_i,
    input  slp_next_e    [          1:0][       1:0]           next_i,
    input  logic         [          1:0][  CtxW-1:0]           ctx_b_i,
    input  logic                                               load_i,
    input  logic                                               last_bin_i,
    input  logic                                               any_one_i,
    output slp_ctx_rd_t  [          3:0]                       ctx_rd_o,
    input  logic         [          3:0][StateW-1:0]           ctx_state_i,
    input  slp_ext_row_t [NumPState-1:0]                       rows_i,
    input  logic                                               held_i,
    input  logic                                               commit_i,
    input  logic                                               a_is_lps_i,
    input  logic                                               b_is_lps_i,
    output slp_ctx_wr_t  [          1:0]                       ctx_wr_o,
    output logic         [          3:0][  LpsW-1:0]           a_lps_ranges_o,
    output logic         [          1:0][       3:0][LpsW-1:0] b_lps_ranges_o,
    output logic         [          1:0]                       has_b_o,
    output logic                                               a_mps_o,
    output logic         [          1:0]                       b_mps_o
);

  `include "slp_assert.svh"

  typedef struct packed {
    logic [PStateW-1:0] next_mps;
    logic [PStateW-1:0] next_lps;
  } next_pair_t;

  // group held for the decode stage: slot A after the summary select, both B slots
  logic [CtxW-1:0] a_ctx_q;
  logic [StateW-1:0] a_state_q;
  slp_ext_row_t a_row_q;
  logic [1:0][CtxW-1:0] b_ctx_q;
  logic [1:0][StateW-1:0] b_state_q;
  logic [1:0][3:0][LpsW-1:0] b_lps_ranges_q;
  next_pair_t [1:0] b_next_q;
  slp_next_e [1:0] next_mode_q;

  // decode side: successors of the held group, per outcome of bin A (0 MPS, 1 LPS)
  logic a_mps;
  logic [PStateW-1:0] a_pstate;
  slp_next_e [1:0] next_mode;
  logic [1:0] same_ctx;
  logic [1:0][PStateW-1:0] a_next_pstate;
  logic [1:0] a_next_mps;
  logic [1:0][PStateW-1:0] b_pstate;
  logic [1:0] b_mps;
  next_pair_t [1:0] b_next;
  slp_ext_row_t [1:0] a_next_row;
  slp_ext_row_t [1:0] b_mps_row;
  slp_ext_row_t [1:0] b_lps_row;
  logic [1:0][StateW-1:0] b_mps_state;
  logic [1:0][StateW-1:0] b_lps_state;

  assign a_mps = a_state_q[StateW-1];
  assign a_pstate = a_state_q[PStateW-1:0];

  for (genvar o = 0; o < 2; o++) begin : g_outcome
    assign next_mode[o] = next_mode_q[a_mps^o[0]];
    assign same_ctx[o] = (next_mode[o] == NextSame);
    assign has_b_o[o] = (next_mode[o] == NextSame) || (next_mode[o] == NextIndex);
    assign a_next_pstate[o] = o[0] ? a_row_q.next_lps : a_row_q.next_mps;
    assign a_next_mps[o] = a_mps ^ (o[0] && (a_pstate == '0));

    // The successor rows are looked up from registered indices, in parallel with the
    // decisions, so forwarding below is a select and never a lookup after a bin.
    assign a_next_row[o] = rows_i[a_next_pstate[o]];
    assign b_pstate[o] = same_ctx[o] ? a_next_pstate[o] : b_state_q[a_mps^o[0]][PStateW-1:0];
    assign b_mps[o] = same_ctx[o] ? a_next_mps[o] : b_state_q[a_mps^o[0]][StateW-1];
    assign b_next[o] = same_ctx[o] ? {a_next_row[o].next_mps, a_next_row[o].next_lps} :
        b_next_q[a_mps^o[0]];
    assign b_mps_row[o] = rows_i[b_next[o].next_mps];
    assign b_lps_row[o] = rows_i[b_next[o].next_lps];
    assign b_mps_state[o] = {b_mps[o], b_next[o].next_mps};
    assign b_lps_state[o] = {b_mps[o] ^ (b_pstate[o] == '0), b_next[o].next_lps};

    assign b_lps_ranges_o[o] = same_ctx[o] ? (o[0] ? a_row_q.lps_lps : a_row_q.lps_mps) :
        b_lps_ranges_q[a_mps^o[0]];
    assign b_mps_o[o] = b_mps[o];
  end

  assign a_lps_ranges_o = a_row_q.lps;
  assign a_mps_o = a_mps;

  // new states selected by the decisions
  logic [StateW-1:0] new_a_state;
  slp_ext_row_t new_a_row;
  logic [StateW-1:0] new_b_state;
  slp_ext_row_t new_b_row;
  logic b_write;
  logic [CtxW-1:0] b_addr;

  always_comb begin
    if (same_ctx[a_is_lps_i]) begin
      new_a_state = b_is_lps_i ? b_lps_state[a_is_lps_i] : b_mps_state[a_is_lps_i];
      new_a_row   = b_is_lps_i ? b_lps_row[a_is_lps_i] : b_mps_row[a_is_lps_i];
    end else begin
      new_a_state = {a_next_mps[a_is_lps_i], a_next_pstate[a_is_lps_i]};
      new_a_row   = a_next_row[a_is_lps_i];
    end
    new_b_state = b_is_lps_i ? b_lps_state[a_is_lps_i] : b_mps_state[a_is_lps_i];
    new_b_row = b_is_lps_i ? b_lps_row[a_is_lps_i] : b_mps_row[a_is_lps_i];
    b_write = (next_mode[a_is_lps_i] == NextIndex);
    b_addr = b_ctx_q[a_mps^a_is_lps_i];
  end

  // A same-context pair leaves one merged state on port 0.
  assign ctx_wr_o[0] = '{valid: commit_i, addr: a_ctx_q, state: new_a_state};
  assign ctx_wr_o[1] = '{valid: commit_i && b_write, addr: b_addr, state: new_b_state};

  // context side: read the store, look up rows, forward the held group's writes
  logic [3:0][CtxW-1:0] rd_addr;
  logic [3:0][StateW-1:0] fwd_state;
  slp_ext_row_t [3:0] fwd_row;
  logic summary;
  logic [1:0] b_same_ctx;

  assign rd_addr = {ctx_b_i[1], ctx_b_i[0], ctx_a_i[1], ctx_a_i[0]};

  for (genvar k = 0; k < 4; k++) begin : g_slot
    logic hit_a;
    logic [1:0] hit_b_ctx;
    logic hit_b;
    slp_ext_row_t store_row;

    assign ctx_rd_o[k] = '{valid: regular_i, addr: rd_addr[k]};
    assign store_row = rows_i[ctx_state_i[k][PStateW-1:0]];
    // A load only happens when the held group completes, so the hit needs no
    // issue condition of its own and stays off the window and error paths.
    assign hit_a = held_i && (rd_addr[k] == a_ctx_q);
    assign hit_b_ctx[0] = (rd_addr[k] == b_ctx_q[0]);
    assign hit_b_ctx[1] = (rd_addr[k] == b_ctx_q[1]);
    assign hit_b = held_i && b_write && hit_b_ctx[a_mps^a_is_lps_i];

    always_comb begin
      if (hit_a) begin
        fwd_state[k] = new_a_state;
        fwd_row[k]   = new_a_row;
      end else if (hit_b) begin
        fwd_state[k] = new_b_state;
        fwd_row[k]   = new_b_row;
      end else begin
        fwd_state[k] = ctx_state_i[k];
        fwd_row[k]   = store_row;
      end
    end
  end

  always_comb begin
    case (sel_i)
      SelLast: summary = last_bin_i;
      SelAny:  summary = any_one_i;
      default: summary = 1'b0;
    endcase
  end

  // a NextIndex on bin A's own context is not allowed but still decodes as a same-context pair
  for (genvar v = 0; v < 2; v++) begin : g_pick
    assign b_same_ctx[v] = ctx_b_i[v] == ctx_a_i[summary];

    `SLP_ASSERT(next_index_distinct,
                load_i && regular_i && (next_i[summary][v] == NextIndex) |-> !b_same_ctx[v])
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      a_ctx_q   <= ctx_a_i[summary];
      a_state_q <= fwd_state[summary];
      a_row_q   <= fwd_row[summary];
      for (int v = 0; v < 2; v++) begin
        b_ctx_q[v] <= ctx_b_i[v];
        b_state_q[v] <= fwd_state[2+v];
        b_lps_ranges_q[v] <= fwd_row[2+v].lps;
        b_next_q[v] <= {fwd_row[2+v].next_mps, fwd_row[2+v].next_lps};
        case (next_i[summary][v])
          NextSame:  next_mode_q[v] <= NextSame;
          NextIndex: next_mode_q[v] <= b_same_ctx[v] ? NextSame : NextIndex;
          default:   next_mode_q[v] <= NextNone;
        endcase
      end
    end
  end

  `SLP_ASSERT(one_write_per_context,
              ctx_wr_o[0].valid && ctx_wr_o[1].valid |-> ctx_wr_o[0].addr != ctx_wr_o[1].addr)
  `SLP_ASSERT(
      next_mode_defined,
      load_i && regular_i |-> (next_i[summary][0] != slp_next_e'(2'd3)) && (next_i[summary][1] != slp_next_e'(2'd3)))

  // events a test should show
  `SLP_COVER(cover_next_same, commit_i && same_ctx[a_is_lps_i])
  `SLP_COVER(cover_forward_one_ctx, load_i && regular_i && held_i && (ctx_a_i[summary] == a_ctx_q))

endmodule
