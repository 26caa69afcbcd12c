module slp_rdo_mem_wr
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hang_i,
    input logic [31:0] bus_timeout_i,
    input logic save_i,
    input logic [AddrW-1:0] save_addr_i,
    output logic free_o,
    output logic copy_done_o,
    output logic [SetBeatW-1:0] base_rd_index_o,
    input logic [StatesPerBeat-1:0][StateW-1:0] base_rd_i,
    output logic writes_done_o,
    output logic save_done_o,
    output logic save_error_o,
    input logic save_pop_i,
    output logic expired_o,
    output logic idle_o,
    output logic [AxiIdW-1:0] axi_awid_o,
    output logic [AddrW-1:0] axi_awaddr_o,
    output logic [7:0] axi_awlen_o,
    output logic [2:0] axi_awsize_o,
    output logic [1:0] axi_awburst_o,
    output logic [3:0] axi_awcache_o,
    output logic [2:0] axi_awprot_o,
    output logic axi_awvalid_o,
    input logic axi_awready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic axi_wlast_o,
    output logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic [AxiIdW-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    output logic axi_bready_o
);

  `include "slp_assert.svh"

  localparam int unsigned HalfBeats = SetBeats / 2;
  localparam int unsigned CountW = SetBeatW + 1;
  localparam int unsigned SaveSlots = 2;

  logic live_q;
  logic owner_q;
  logic copy_q;
  logic [SetBeatW-1:0] copy_index_q;
  logic [CountW-1:0] filled_q;
  logic [AddrW-1:SavedAlignBits] addr_q;
  logic [1:0] aw_count_q;
  logic [1:0] aw_done_q;
  logic aw_valid_q;
  logic aw_half_q;
  logic [CountW-1:0] fetch_index_q;
  logic w_valid_q;
  logic [SetBeatW-1:0] w_index_q;
  logic b_valid_q;
  logic b_error_q;

  logic [SaveSlots-1:0] slot_valid_q;
  logic [SaveSlots-1:0][1:0] slot_left_q;
  logic [SaveSlots-1:0] slot_error_q;
  logic slot_head_q;
  logic slot_tail_q;

  logic copy_write;
  logic [AxiDataW-1:0] copy_data;
  logic aw_load;
  logic aw_fire;
  logic fetch;
  logic w_fire;
  logic b_take;
  logic b_slot;
  logic age_empty;
  logic age_full;

  // copy of the base, 16 states a cycle, the first in the cycle of the save
  assign copy_write = save_i || copy_q;
  assign copy_done_o = copy_q && (copy_index_q == SetBeatW'(SetBeats - 1));
  assign base_rd_index_o = copy_index_q;

  always_comb begin
    for (int i = 0; i < StatesPerBeat; i++) begin
      copy_data[8*i+:8] = {1'b0, base_rd_i[i]};
    end
  end

  // each half goes out once all of its beats are buffered, and never after a hang
  assign aw_load = owner_q && !aw_valid_q && !hang_i && (aw_count_q != 2'd2) &&
      (filled_q >= (aw_count_q[0] ? CountW'(SetBeats) : CountW'(HalfBeats)));
  assign aw_fire = aw_valid_q && axi_awready_i;

  // W beats follow their accepted AW out of the buffer, which reads a cycle late
  assign w_fire = w_valid_q && axi_wready_i;
  assign fetch = owner_q && (fetch_index_q < {aw_done_q, 4'b0}) && (!w_valid_q || w_fire);

  slp_ram_2p #(
      .Width(AxiDataW),
      .Depth(SetBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (copy_write),
      .waddr_i(copy_index_q),
      .wdata_i(copy_data),
      .re_i   (fetch),
      .raddr_i(fetch_index_q[SetBeatW-1:0]),
      .rdata_o(axi_wdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      owner_q <= 1'b0;
      copy_q <= 1'b0;
      copy_index_q <= '0;
      filled_q <= '0;
      addr_q <= '0;
      aw_count_q <= '0;
      aw_done_q <= '0;
      aw_valid_q <= 1'b0;
      aw_half_q <= 1'b0;
      fetch_index_q <= '0;
      w_valid_q <= 1'b0;
      w_index_q <= '0;
    end else begin
      live_q <= 1'b1;

      if (save_i) begin
        owner_q <= 1'b1;
        copy_q <= 1'b1;
        copy_index_q <= SetBeatW'(1);
        filled_q <= CountW'(1);
        addr_q <= save_addr_i[AddrW-1:SavedAlignBits];
        aw_count_q <= '0;
        aw_done_q <= '0;
        fetch_index_q <= '0;
      end else begin
        if (copy_write) begin
          copy_index_q <= copy_index_q + 1'b1;
          filled_q <= filled_q + 1'b1;
          if (copy_done_o) begin
            copy_q <= 1'b0;
          end
        end
        if (aw_load) begin
          aw_count_q <= aw_count_q + 1'b1;
        end
        if (aw_fire) begin
          aw_done_q <= aw_done_q + 1'b1;
        end
        if (fetch) begin
          fetch_index_q <= fetch_index_q + 1'b1;
        end
        if (w_fire && (w_index_q == SetBeatW'(SetBeats - 1))) begin
          owner_q <= 1'b0;
        end
      end

      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_half_q  <= aw_count_q[0];
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end

      if (fetch) begin
        w_valid_q <= 1'b1;
        w_index_q <= fetch_index_q[SetBeatW-1:0];
      end else if (w_fire) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  // B responses, registered at the pins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= axi_bvalid_i && axi_bready_o;
      b_error_q <= axi_bresp_i[1];
    end
  end

  // late responses after a hang are taken and dropped
  assign b_take = b_valid_q && !hang_i;

  // saves owed their write responses, oldest first
  assign b_slot = (slot_left_q[slot_head_q] != '0) ? slot_head_q : !slot_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_left_q  <= '0;
      slot_error_q <= '0;
      slot_head_q  <= 1'b0;
      slot_tail_q  <= 1'b0;
    end else begin
      if (save_i) begin
        slot_valid_q[slot_tail_q] <= 1'b1;
        slot_left_q[slot_tail_q] <= 2'd2;
        slot_error_q[slot_tail_q] <= 1'b0;
        slot_tail_q <= !slot_tail_q;
      end
      if (b_take) begin
        slot_left_q[b_slot] <= slot_left_q[b_slot] - 1'b1;
        if (b_error_q) begin
          slot_error_q[b_slot] <= 1'b1;
        end
      end
      if (save_pop_i) begin
        slot_valid_q[slot_head_q] <= 1'b0;
        slot_head_q <= !slot_head_q;
      end
    end
  end

  assign save_done_o = slot_valid_q[slot_head_q] && (slot_left_q[slot_head_q] == '0);
  assign save_error_o = slot_error_q[slot_head_q];
  assign writes_done_o = !(slot_valid_q[0] && (slot_left_q[0] != '0)) &&
      !(slot_valid_q[1] && (slot_left_q[1] != '0));

  slp_rdo_mem_age #(
      .Depth(4)
  ) u_age (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_i   (aw_load),
      .pop_i    (b_take),
      .timeout_i(bus_timeout_i),
      .full_o   (age_full),
      .empty_o  (age_empty),
      .expired_o(expired_o)
  );

  assign free_o = !owner_q;
  assign idle_o = !owner_q && age_empty;

  // AXI write channels
  assign axi_awid_o = RdoIdWrite;
  assign axi_awaddr_o = {addr_q, aw_half_q, 8'h00};
  assign axi_awlen_o = 8'(HalfBeats - 1);
  assign axi_awsize_o = 3'd4;
  assign axi_awburst_o = 2'b01;
  assign axi_awcache_o = 4'b0011;
  assign axi_awprot_o = 3'b000;
  assign axi_awvalid_o = aw_valid_q;
  assign axi_wstrb_o = '1;
  assign axi_wlast_o = (w_index_q[3:0] == 4'hF);
  assign axi_wvalid_o = w_valid_q;
  assign axi_bready_o = live_q;

  logic [SavedAlignBits-1:0] unused_addr;
  logic [AxiIdW-1:0] unused_bid;
  logic unused_bresp;
  assign unused_addr  = save_addr_i[SavedAlignBits-1:0];
  assign unused_bid   = axi_bid_i;
  assign unused_bresp = axi_bresp_i[0];

  `SLP_ASSERT_HANDSHAKE(aw_handshake, axi_awvalid_o, axi_awready_i, {axi_awaddr_o, axi_awlen_o})
  `SLP_ASSERT_HANDSHAKE(w_handshake, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wlast_o})
  `SLP_ASSERT(save_when_free, save_i |-> free_o && !copy_q)
  `SLP_ASSERT(save_copy_from_zero, save_i |-> copy_index_q == '0)
  `SLP_ASSERT(save_slot_free, save_i |-> !slot_valid_q[slot_tail_q])
  `SLP_ASSERT(pop_done_slot, save_pop_i |-> slot_valid_q[slot_head_q])
  `SLP_ASSERT(b_expected,
              b_take |-> !age_empty && slot_valid_q[b_slot] && (slot_left_q[b_slot] != '0))
  `SLP_ASSERT(b_id, axi_bvalid_i |-> axi_bid_i == RdoIdWrite)
  `SLP_ASSERT(aw_room, aw_load |-> !age_full)
  `SLP_ASSERT(aw_after_data,
              aw_fire |-> filled_q >= (aw_half_q ? CountW'(SetBeats) : CountW'(HalfBeats)))
  `SLP_ASSERT(w_after_aw, axi_wvalid_o |-> ({1'b0, w_index_q} < {aw_done_q, 4'b0}))
  `SLP_ASSERT(bready_high, live_q |-> axi_bready_o)

endmodule
