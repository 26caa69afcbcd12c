module slp_axi_props
  import slp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [AxiIdW-1:0] axi_awid_o,
    input logic [AddrW-1:0] axi_awaddr_o,
    input logic [7:0] axi_awlen_o,
    input logic [2:0] axi_awsize_o,
    input logic [1:0] axi_awburst_o,
    input logic [3:0] axi_awcache_o,
    input logic [2:0] axi_awprot_o,
    input logic axi_awvalid_o,
    input logic axi_awready_i,
    input logic [AxiDataW-1:0] axi_wdata_o,
    input logic [AxiStrbW-1:0] axi_wstrb_o,
    input logic axi_wlast_o,
    input logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic [AxiIdW-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    input logic axi_bready_o,
    input logic [AxiIdW-1:0] axi_arid_o,
    input logic [AddrW-1:0] axi_araddr_o,
    input logic [7:0] axi_arlen_o,
    input logic [2:0] axi_arsize_o,
    input logic [1:0] axi_arburst_o,
    input logic [3:0] axi_arcache_o,
    input logic [2:0] axi_arprot_o,
    input logic axi_arvalid_o,
    input logic axi_arready_i,
    input logic [AxiIdW-1:0] axi_rid_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic axi_rready_o
);

  localparam int unsigned BurstsMax = 8;
  localparam int unsigned Slots = 16;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;

  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic b_take;

  assign ar_take = axi_arvalid_o && axi_arready_i;
  assign aw_take = axi_awvalid_o && axi_awready_i;
  assign w_take = axi_wvalid_o && axi_wready_i;
  assign r_take = axi_rvalid_i && axi_rready_o;
  assign b_take = axi_bvalid_i && axi_bready_o;

  // bursts in flight per ID
  int unsigned rd_out_q[16];
  int unsigned wr_out_q[16];
  int unsigned rd_total_q;
  int unsigned wr_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 16; i++) begin
        rd_out_q[i] <= 0;
        wr_out_q[i] <= 0;
      end
      rd_total_q <= 0;
      wr_total_q <= 0;
    end else begin
      for (int i = 0; i < 16; i++) begin
        rd_out_q[i] <= rd_out_q[i] + 32'(ar_take && axi_arid_o == 4'(i)) -
            32'(r_take && axi_rlast_i && axi_rid_i == 4'(i) && rd_out_q[i] != 0);
        wr_out_q[i] <= wr_out_q[i] + 32'(aw_take && axi_awid_o == 4'(i)) -
            32'(b_take && axi_bid_i == 4'(i) && wr_out_q[i] != 0);
      end
      rd_total_q <= rd_total_q + 32'(ar_take) - 32'(r_take && axi_rlast_i && rd_total_q != 0);
      wr_total_q <= wr_total_q + 32'(aw_take) - 32'(b_take && wr_total_q != 0);
    end
  end

  // lengths of accepted AW bursts whose W is not complete; a W burst may run ahead of its AW
  logic [7:0] len_q[Slots];
  int unsigned len_head_q;
  int unsigned len_count_q;
  int unsigned w_beat_q;
  int signed lead_q;
  logic ahead_done_q;
  int unsigned ahead_beats_q;
  logic [7:0] w_len;

  assign w_len = (len_count_q != 0) ? len_q[len_head_q] : axi_awlen_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_head_q <= 0;
      len_count_q <= 0;
      w_beat_q <= 0;
      lead_q <= 0;
      ahead_done_q <= 1'b0;
      ahead_beats_q <= 0;
    end else begin
      lead_q <= lead_q + 32'(aw_take) - 32'(w_take && axi_wlast_o);
      if (w_take) begin
        w_beat_q <= axi_wlast_o ? 0 : w_beat_q + 1;
      end
      if (aw_take && ahead_done_q) begin
        ahead_done_q <= 1'b0;
      end else if (w_take && axi_wlast_o && len_count_q == 0 && !aw_take) begin
        ahead_done_q  <= 1'b1;
        ahead_beats_q <= w_beat_q + 1;
      end
      if (aw_take && !ahead_done_q && !(w_take && axi_wlast_o && len_count_q == 0)) begin
        len_q[(len_head_q + len_count_q) % Slots] <= axi_awlen_o;
      end
      if (w_take && axi_wlast_o && len_count_q != 0) begin
        len_head_q <= (len_head_q + 1) % Slots;
      end
      len_count_q <= len_count_q +
          32'(aw_take && !ahead_done_q && !(w_take && axi_wlast_o && len_count_q == 0)) -
          32'(w_take && axi_wlast_o && len_count_q != 0);
    end
  end

  // the slave's W and B state
  logic b_wait_q;
  logic [AxiIdW-1:0] b_id_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_wait_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= '0;
    end else begin
      b_wait_q <= axi_bvalid_i && !axi_bready_o;
      b_id_q <= axi_bid_i;
      b_resp_q <= axi_bresp_i;
    end
  end

  // bursts stay inside a 4 KB page
  ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_arvalid_o |-> axi_arsize_o == BeatSize && axi_arburst_o == BurstIncr &&
                   9'(axi_araddr_o[11:4]) + 9'(axi_arlen_o) <= 9'd255)
  else $error("%m: ar_in_page");

  aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_awvalid_o |-> axi_awsize_o == BeatSize && axi_awburst_o == BurstIncr &&
                   9'(axi_awaddr_o[11:4]) + 9'(axi_awlen_o) <= 9'd255)
  else $error("%m: aw_in_page");

  // AWLEN + 1 beats per W burst, WLAST on the last one only
  w_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_take && len_count_q == 0 |-> axi_awvalid_o && !ahead_done_q)
  else $error("%m: w_has_burst");

  wlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_take |-> axi_wlast_o == (w_beat_q == 32'(w_len)) && w_beat_q <= 32'(w_len))
  else $error("%m: wlast_on_last_beat");

  ahead_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_take && ahead_done_q |-> ahead_beats_q == 32'(axi_awlen_o) + 1)
  else $error("%m: ahead_burst_length");

  // at most eight bursts in flight each way
  reads_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_total_q <= BurstsMax)
  else $error("%m: reads_in_flight");

  writes_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_total_q <= BurstsMax)
  else $error("%m: writes_in_flight");

  // valid stays high with a stable payload until it is taken
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o &&
                   $stable({axi_arid_o, axi_araddr_o, axi_arlen_o, axi_arsize_o, axi_arburst_o,
                            axi_arcache_o, axi_arprot_o}))
  else $error("%m: ar_held");

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o &&
                   $stable({axi_awid_o, axi_awaddr_o, axi_awlen_o, axi_awsize_o, axi_awburst_o,
                            axi_awcache_o, axi_awprot_o}))
  else $error("%m: aw_held");

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o &&
                   $stable({axi_wdata_o, axi_wstrb_o, axi_wlast_o}))
  else $error("%m: w_held");

  // slave contracts the proof assumes
  r_for_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rvalid_i |-> rd_out_q[axi_rid_i] != 0)
  else $error("%m: r_for_outstanding");

  b_for_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_bvalid_i |-> wr_out_q[axi_bid_i] != 0 && int'(wr_total_q) > lead_q)
  else $error("%m: b_for_written");

  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_wait_q |-> axi_bvalid_i && axi_bid_i == b_id_q && axi_bresp_i == b_resp_q)
  else $error("%m: b_held");

endmodule

`ifndef SLP_GATES
bind slp_axi slp_axi_props u_axi_props (.*);
`endif
