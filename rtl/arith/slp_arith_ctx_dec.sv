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
    input  logic                                               last_i,
    input  logic                                               any_i,
    output slp_ctx_rd_t  [          3:0]                       ctx_rd_o,
    input  logic         [          3:0][StateW-1:0]           ctx_state_i,
    input  slp_ext_row_t [NumPState-1:0]                       rows_i,
    input  logic                                               held_i,
    input  logic                                               commit_i,
    input  logic                                               lps_a_i,
    input  logic                                               lps_b_i,
    output slp_ctx_wr_t  [          1:0]                       ctx_wr_o,
    output logic         [          3:0][  LpsW-1:0]           lps_a_o,
    output logic         [          1:0][       3:0][LpsW-1:0] lps_b_o,
    output logic         [          1:0]                       has_b_o,
    output logic                                               val_a_o,
    output logic         [          1:0]                       val_b_o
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
  logic [1:0][3:0][LpsW-1:0] b_lps_q;
  next_pair_t [1:0] b_next_q;
  slp_next_e [1:0] mode_q;

  // decode side: successors of the held group, per outcome of bin A (0 MPS, 1 LPS)
  logic val_a;
  logic [PStateW-1:0] p_a;
  slp_next_e [1:0] mode;
  logic [1:0] same;
  logic [1:0][PStateW-1:0] one_p;
  logic [1:0] one_val;
  logic [1:0][PStateW-1:0] b_p;
  logic [1:0] b_val;
  next_pair_t [1:0] b_next;
  slp_ext_row_t [1:0] one_row;
  slp_ext_row_t [1:0] b_mps_row;
  slp_ext_row_t [1:0] b_lps_row;
  logic [1:0][StateW-1:0] b_mps_state;
  logic [1:0][StateW-1:0] b_lps_state;

  assign val_a = a_state_q[StateW-1];
  assign p_a   = a_state_q[PStateW-1:0];

  for (genvar o = 0; o < 2; o++) begin : g_outcome
    assign mode[o] = mode_q[val_a^o[0]];
    assign same[o] = (mode[o] == NextSame);
    assign has_b_o[o] = (mode[o] == NextSame) || (mode[o] == NextIndex);
    assign one_p[o] = o[0] ? a_row_q.next_lps : a_row_q.next_mps;
    assign one_val[o] = val_a ^ (o[0] && (p_a == '0));

    // The successor rows are looked up from registered indices, in parallel with the
    // decisions, so forwarding below is a select and never a lookup after a bin.
    assign one_row[o] = rows_i[one_p[o]];
    assign b_p[o] = same[o] ? one_p[o] : b_state_q[val_a^o[0]][PStateW-1:0];
    assign b_val[o] = same[o] ? one_val[o] : b_state_q[val_a^o[0]][StateW-1];
    assign b_next[o] = same[o] ? {one_row[o].next_mps, one_row[o].next_lps} : b_next_q[val_a^o[0]];
    assign b_mps_row[o] = rows_i[b_next[o].next_mps];
    assign b_lps_row[o] = rows_i[b_next[o].next_lps];
    assign b_mps_state[o] = {b_val[o], b_next[o].next_mps};
    assign b_lps_state[o] = {b_val[o] ^ (b_p[o] == '0), b_next[o].next_lps};

    assign lps_b_o[o] = same[o] ? (o[0] ? a_row_q.lps_lps : a_row_q.lps_mps) : b_lps_q[val_a^o[0]];
    assign val_b_o[o] = b_val[o];
  end

  assign lps_a_o = a_row_q.lps;
  assign val_a_o = val_a;

  // new states selected by the decisions
  logic [StateW-1:0] new_a_state;
  slp_ext_row_t new_a_row;
  logic [StateW-1:0] new_b_state;
  slp_ext_row_t new_b_row;
  logic b_write;
  logic [CtxW-1:0] b_addr;

  always_comb begin
    if (same[lps_a_i]) begin
      new_a_state = lps_b_i ? b_lps_state[lps_a_i] : b_mps_state[lps_a_i];
      new_a_row   = lps_b_i ? b_lps_row[lps_a_i] : b_mps_row[lps_a_i];
    end else begin
      new_a_state = {one_val[lps_a_i], one_p[lps_a_i]};
      new_a_row   = one_row[lps_a_i];
    end
    new_b_state = lps_b_i ? b_lps_state[lps_a_i] : b_mps_state[lps_a_i];
    new_b_row = lps_b_i ? b_lps_row[lps_a_i] : b_mps_row[lps_a_i];
    b_write = (mode[lps_a_i] == NextIndex);
    b_addr = b_ctx_q[val_a^lps_a_i];
  end

  // A same-context pair leaves one merged state on port 0.
  assign ctx_wr_o[0] = '{valid: commit_i, addr: a_ctx_q, state: new_a_state};
  assign ctx_wr_o[1] = '{valid: commit_i && b_write, addr: b_addr, state: new_b_state};

  // context side: read the store, look up rows, forward the held group's writes
  logic [3:0][CtxW-1:0] addr;
  logic [3:0][StateW-1:0] fwd_state;
  slp_ext_row_t [3:0] fwd_row;
  logic summary;
  logic [1:0] pick_b;

  assign addr = {ctx_b_i[1], ctx_b_i[0], ctx_a_i[1], ctx_a_i[0]};

  for (genvar k = 0; k < 4; k++) begin : g_slot
    logic hit_a;
    logic [1:0] hit_b_ctx;
    logic hit_b;
    slp_ext_row_t store_row;

    assign ctx_rd_o[k] = '{valid: regular_i, addr: addr[k]};
    assign store_row = rows_i[ctx_state_i[k][PStateW-1:0]];
    // A load only happens when the held group completes, so the hit needs no
    // issue condition of its own and stays off the window and error paths.
    assign hit_a = held_i && (addr[k] == a_ctx_q);
    assign hit_b_ctx[0] = (addr[k] == b_ctx_q[0]);
    assign hit_b_ctx[1] = (addr[k] == b_ctx_q[1]);
    assign hit_b = held_i && b_write && hit_b_ctx[val_a^lps_a_i];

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
      SelLast: summary = last_i;
      SelAny:  summary = any_i;
      default: summary = 1'b0;
    endcase
  end

  // a second bin named by index on bin A's own context is a same-context pair
  for (genvar v = 0; v < 2; v++) begin : g_pick
    assign pick_b[v] = ctx_b_i[v] == ctx_a_i[summary];
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      a_ctx_q   <= ctx_a_i[summary];
      a_state_q <= fwd_state[summary];
      a_row_q   <= fwd_row[summary];
      for (int v = 0; v < 2; v++) begin
        b_ctx_q[v]   <= ctx_b_i[v];
        b_state_q[v] <= fwd_state[2+v];
        b_lps_q[v]   <= fwd_row[2+v].lps;
        b_next_q[v]  <= {fwd_row[2+v].next_mps, fwd_row[2+v].next_lps};
        case (next_i[summary][v])
          NextSame:  mode_q[v] <= NextSame;
          NextIndex: mode_q[v] <= pick_b[v] ? NextSame : NextIndex;
          default:   mode_q[v] <= NextNone;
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
  `SLP_COVER(cover_next_same, commit_i && same[lps_a_i])
  `SLP_COVER(cover_forward_one_ctx, load_i && regular_i && held_i && (ctx_a_i[summary] == a_ctx_q))

endmodule
