module slp_axi_report
  import slp_pkg::*;
#(
    parameter logic [WrStreams-1:0][AxiIdW-1:0] WrId = '0,
    localparam int unsigned TmoSources = RdStreams + WrStreams
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AxiIdW-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    output logic axi_bready_o,
    input logic [WrStreams-1:0][SlotW-1:0] b_slot_i,
    output logic [WrStreams-1:0] b_hit_o,
    output logic b_done_o,
    output logic b_valid_o,
    input logic [RdStreams-1:0] rd_err_i,
    input logic [RdStreams-1:0][SlotW-1:0] rd_err_slot_i,
    input logic [TmoSources-1:0] tmo_req_i,
    input logic [TmoSources-1:0][SlotW-1:0] tmo_slot_i,
    output logic [TmoSources-1:0] tmo_ack_o,
    output logic timeout_o,
    output logic [SlotW-1:0] timeout_slot_o,
    output slp_bus_errs_t bus_err_o,
    output logic cmpl_done_o,
    output logic cmpl_err_o
);

  `include "slp_assert.svh"

  localparam int unsigned WrSelW = $clog2(WrStreams);

  // only resp[1] matters: EXOKAY reads as OKAY, DECERR as SLVERR
  logic unused_resp;
  assign unused_resp = axi_bresp_i[0];

  logic [WrStreams-1:0] b_hit;
  logic b_done;

  // B channel
  logic bready_q;
  logic b_valid_q;
  logic [AxiIdW-1:0] b_id_q;
  logic b_err_q;
  logic [WrStreams-1:0] b_match;
  logic b_known;
  logic [WrSelW-1:0] b_stream;

  logic [SlotW-1:0] b_slot_sel;

  always_comb begin
    b_known = 1'b0;
    b_stream = '0;
    b_slot_sel = '0;
    for (int unsigned s = 0; s < WrStreams; s++) begin
      b_match[s] = (b_id_q == WrId[s]);
      if (b_match[s]) begin
        b_known = 1'b1;
        b_stream = s[WrSelW-1:0];
        b_slot_sel = b_slot_i[s];
      end
    end
  end

  assign b_done = b_valid_q && b_known;
  assign b_hit = b_done ? b_match : '0;
  assign axi_bready_o = bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_err_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (axi_bready_o) begin
        b_valid_q <= axi_bvalid_i;
        b_id_q <= axi_bid_i;
        b_err_q <= axi_bresp_i[1];
      end
    end
  end

  // error reports, a read and a write one in the same cycle if both fall due
  slp_bus_errs_t bus_err_q;
  logic [$clog2(RdStreams)-1:0] rd_err_pick;
  logic cmpl_done_q;
  logic cmpl_err_q;

  always_comb begin
    rd_err_pick = '0;
    for (int unsigned s = 0; s < RdStreams; s++) begin
      if (rd_err_i[s]) begin
        rd_err_pick = s[$clog2(RdStreams)-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_q   <= '0;
      cmpl_done_q <= 1'b0;
      cmpl_err_q  <= 1'b0;
    end else begin
      bus_err_q <= '0;
      if (|rd_err_i) begin
        bus_err_q.rd.valid  <= 1'b1;
        bus_err_q.rd.stream <= 2'(rd_err_pick);
        bus_err_q.rd.slot   <= rd_err_slot_i[rd_err_pick];
      end
      if (b_done && b_err_q) begin
        bus_err_q.wr.valid  <= 1'b1;
        bus_err_q.wr.stream <= 2'(b_stream);
        bus_err_q.wr.slot   <= b_slot_sel;
      end
      cmpl_done_q <= b_hit[WrCmpl];
      cmpl_err_q  <= b_hit[WrCmpl] && b_err_q;
    end
  end

  assign bus_err_o   = bus_err_q;
  assign cmpl_done_o = cmpl_done_q;
  assign cmpl_err_o  = cmpl_err_q;

  // bus timeout, one report per cycle in fixed order
  logic timeout_q;
  logic [SlotW-1:0] timeout_slot_q;
  logic [$clog2(TmoSources)-1:0] tmo_pick;
  logic [SlotW-1:0] tmo_slot_sel;

  always_comb begin
    tmo_pick = '0;
    for (int s = TmoSources - 1; s >= 0; s--) begin
      if (tmo_req_i[s]) begin
        tmo_pick = s[$clog2(TmoSources)-1:0];
      end
    end
    tmo_ack_o = '0;
    tmo_slot_sel = '0;
    for (int unsigned s = 0; s < TmoSources; s++) begin
      if (tmo_pick == $clog2(TmoSources)'(s)) begin
        tmo_ack_o[s] = |tmo_req_i;
        tmo_slot_sel = tmo_slot_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= 1'b0;
      timeout_slot_q <= '0;
    end else begin
      timeout_q <= |tmo_req_i;
      if (|tmo_req_i) begin
        timeout_slot_q <= tmo_slot_sel;
      end
    end
  end

  assign timeout_o = timeout_q;
  assign timeout_slot_o = timeout_slot_q;

  assign b_hit_o = b_hit;
  assign b_done_o = b_done;
  assign b_valid_o = b_valid_q;

  // checks
  `SLP_ASSERT(b_id_known, b_valid_q |-> b_known)
  `SLP_ASSERT(rd_err_one_source, $onehot0(rd_err_i))

endmodule
