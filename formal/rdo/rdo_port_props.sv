module rdo_port_props
  import slp_pkg::*;
  import slp_avc_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    input slp_rdo_req_t req_i,
    input logic tables_valid_i,
    input logic base_valid_i,
    input logic cmd_ready_i,
    input logic mem_hold_i,
    input logic rsp_taken_i,
    input logic claim_ready_i,
    input logic [OverlayW-1:0] claim_overlay_i,
    input logic [NumOverlays-1:0] release_i,
    input logic group_ready_i,
    input logic mark_ready_i,
    input logic dec_done_i,
    input logic resid_ready_i,
    input logic rec_ready_i,
    input logic unit_ready_i,
    input slp_enc_bin_t walk_group_i,
    input logic walk_group_valid_i,
    input logic walk_done_i,
    input slp_err_ev_t walk_err_i,
    input logic [4:0] watch_num_i
);

  localparam int unsigned NumW = 5;

  slp_rdo_cmd_t cmd;
  logic cmd_valid;
  logic claim;
  slp_rdo_group_t group;
  logic group_valid;
  slp_rdo_mark_t mark;
  logic mark_valid;
  logic walk_start;
  logic walk_abort;
  slp_job_cfg_t walk_cfg;
  slp_resid_t resid;
  slp_rd_beat_t record;
  logic hevc_resid_valid;
  logic hevc_rec_valid;
  logic hevc_group_ready;
  logic avc_resid_valid;
  logic avc_rec_valid;
  slp_unit_t unit;
  slp_avc_nbr_t nbr;
  logic avc_unit_valid;
  logic avc_group_ready;
  slp_rdo_err_ev_t port_err;
  slp_rdo_stall_t stall;
  logic port_idle;
  logic req_ready;

  // both walks are one abstract walk; the port listens to the one of its standard only
  slp_rdo_port #(
      .QueueDepth(2),
      .WalkBlocks(2)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (req_ready),
      .req_i             (req_i),
      .tables_valid_i    (tables_valid_i),
      .base_valid_i      (base_valid_i),
      .cmd_o             (cmd),
      .cmd_valid_o       (cmd_valid),
      .cmd_ready_i       (cmd_ready_i),
      .mem_hold_i        (mem_hold_i),
      .rsp_taken_i       (rsp_taken_i),
      .claim_ready_i     (claim_ready_i),
      .claim_overlay_i   (claim_overlay_i),
      .claim_o           (claim),
      .group_o           (group),
      .group_valid_o     (group_valid),
      .group_ready_i     (group_ready_i),
      .mark_o            (mark),
      .mark_valid_o      (mark_valid),
      .mark_ready_i      (mark_ready_i),
      .dec_done_i        (dec_done_i),
      .walk_start_o      (walk_start),
      .walk_abort_o      (walk_abort),
      .walk_cfg_o        (walk_cfg),
      .resid_o           (resid),
      .rec_o             (record),
      .hevc_resid_valid_o(hevc_resid_valid),
      .hevc_resid_ready_i(resid_ready_i),
      .hevc_rec_valid_o  (hevc_rec_valid),
      .hevc_rec_ready_i  (rec_ready_i),
      .hevc_group_i      (walk_group_i),
      .hevc_group_valid_i(walk_group_valid_i),
      .hevc_group_ready_o(hevc_group_ready),
      .hevc_done_i       (walk_done_i),
      .hevc_err_i        (walk_err_i),
      .avc_resid_valid_o (avc_resid_valid),
      .avc_resid_ready_i (resid_ready_i),
      .avc_rec_valid_o   (avc_rec_valid),
      .avc_rec_ready_i   (rec_ready_i),
      .unit_o            (unit),
      .nbr_o             (nbr),
      .avc_unit_valid_o  (avc_unit_valid),
      .avc_unit_ready_i  (unit_ready_i),
      .avc_group_i       (walk_group_i),
      .avc_group_valid_i (walk_group_valid_i),
      .avc_group_ready_o (avc_group_ready),
      .avc_done_i        (walk_done_i),
      .avc_err_i         (walk_err_i),
      .err_o             (port_err),
      .stall_o           (stall),
      .idle_o            (port_idle)
  );

  // start in reset; the watched result number stays constant
  logic first_cycle_q = 1'b1;
  logic [NumW-1:0] watch_num_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    watch_num_q   <= watch_num_i;
  end

  logic checking;

  assign checking = rst_ni && !first_cycle_q;

  // neighbors: a held request, the store's claims, the pick unit's answers and an abstract walk
  logic req_take;
  logic req_wait_q;
  slp_rdo_req_t req_hold_q;
  logic [NumOverlays-1:0] held_q;
  logic [NumOverlays-1:0] ended_q;
  logic [3:0] walk_blocks_q;
  logic walk_group_wait_q;
  slp_enc_bin_t walk_group_hold_q;
  logic walk_group_take;
  logic resid_take;
  logic [7:0] dec_marks_q;
  logic [NumW-1:0] ends_q;
  logic [NumW-1:0] taken_q;

  assign req_take = req_valid_i && req_ready;
  assign walk_group_take = walk_group_valid_i && (hevc_group_ready || avc_group_ready);
  assign resid_take = (hevc_resid_valid || avc_resid_valid) && resid_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= 1'b0;
      req_hold_q <= '0;
      held_q <= '0;
      ended_q <= '0;
      walk_blocks_q <= '0;
      walk_group_wait_q <= 1'b0;
      walk_group_hold_q <= '0;
      dec_marks_q <= '0;
    end else begin
      req_wait_q <= req_valid_i && !req_ready;
      req_hold_q <= req_i;
      walk_group_wait_q <= walk_group_valid_i && !walk_group_take;
      walk_group_hold_q <= walk_group_i;
      for (int o = 0; o < NumOverlays; o++) begin
        if (claim && claim_overlay_i == OverlayW'(o)) begin
          held_q[o]  <= 1'b1;
          ended_q[o] <= 1'b0;
        end else if (ended_q[o] && release_i[o]) begin
          held_q[o]  <= 1'b0;
          ended_q[o] <= 1'b0;
        end else if (mark_valid && mark_ready_i && mark.kind == MarkCandEnd &&
                     mark.overlay == OverlayW'(o)) begin
          ended_q[o] <= 1'b1;
        end
      end
      if (walk_abort) begin
        walk_blocks_q <= '0;
      end else begin
        walk_blocks_q <= walk_blocks_q + 4'(resid_take) - 4'(walk_done_i);
      end
      dec_marks_q <= dec_marks_q + 8'(mark_valid && mark_ready_i && mark.kind == MarkDecEnd) -
          8'(dec_done_i);
    end
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_num_i == watch_num_q);
      assume (!(req_i.op inside {ItemBypass, ItemTerminate, ItemUnit}));
      assume (req_i.data[ItemDataW-1:18] == '0);
      if (req_wait_q) begin
        assume (req_valid_i && (req_i == req_hold_q));
      end
      if (walk_group_wait_q && !walk_abort) begin
        assume (walk_group_valid_i && (walk_group_i == walk_group_hold_q));
      end
      assume (!claim_ready_i || !held_q[claim_overlay_i]);
      assume (!claim_ready_i || (claim_overlay_i < OverlayW'(NumOverlays)));
      assume (!dec_done_i || (dec_marks_q != '0));
      assume (!rsp_taken_i || (ends_q != taken_q));
      assume (walk_blocks_q != '0 || (!walk_group_valid_i && !walk_done_i && !walk_err_i.valid));
      assume (!walk_abort || (!walk_group_valid_i && !walk_done_i && !walk_err_i.valid));
    end
  end

  // Results owed from the framing of the interface specification, one of them watched. The
  // port closes an open candidate or decision before it takes the item that closes it, and
  // the item is held until taken, so the closes count from the item's first cycle and its own
  // result from its take. The checks use the counts after this cycle.
  logic closed_q;
  logic closed_d;
  logic dec_open_q;
  logic cand_open_q;
  logic [8:0] cand_count_q;
  logic [DecTagW-1:0] tag_q;
  logic [NumW-1:0] owed_q;
  logic watch_set_q;
  slp_rdo_rsp_e watch_kind_q;
  logic [DecTagW-1:0] watch_tag_q;
  logic [CandIdxW-1:0] watch_index_q;
  logic dec_open_d;
  logic cand_open_d;
  logic [8:0] cand_count_d;
  logic [DecTagW-1:0] tag_d;
  logic [NumW-1:0] owed_d;
  logic watch_set_d;
  slp_rdo_rsp_e watch_kind_d;
  logic [DecTagW-1:0] watch_tag_d;
  logic [CandIdxW-1:0] watch_index_d;
  slp_rdo_dec_t dec;

  assign dec = slp_rdo_dec_t'(req_i.data);

  always_comb begin
    owed_d = owed_q;
    dec_open_d = dec_open_q;
    cand_open_d = cand_open_q;
    cand_count_d = cand_count_q;
    tag_d = tag_q;
    watch_set_d = watch_set_q;
    watch_kind_d = watch_kind_q;
    watch_tag_d = watch_tag_q;
    watch_index_d = watch_index_q;
    closed_d = closed_q;
    if (req_valid_i && !closed_q) begin
      closed_d = 1'b1;

      // an open candidate closes before every begin, a decision end or a setup or save
      if (cand_open_d && (req_i.op inside {ItemSetup, ItemSave, ItemDecBegin, ItemCandBegin,
                                           ItemCandEnd, ItemDecEnd})) begin
        if (owed_d == watch_num_q) begin
          watch_set_d = 1'b1;
          watch_kind_d = RspCandidate;
          watch_tag_d = tag_d;
          watch_index_d = CandIdxW'(cand_count_d - 1'b1);
        end
        owed_d = owed_d + 1'b1;
        cand_open_d = 1'b0;
      end
      if (dec_open_d && (req_i.op inside {ItemSetup, ItemSave, ItemDecBegin, ItemDecEnd})) begin
        if (owed_d == watch_num_q) begin
          watch_set_d = 1'b1;
          watch_kind_d = RspDecision;
          watch_tag_d = tag_d;
        end
        owed_d = owed_d + 1'b1;
        dec_open_d = 1'b0;
      end
    end
    if (req_take) begin
      closed_d = 1'b0;
      if (req_i.op inside {ItemSetup, ItemSave}) begin
        if (owed_d == watch_num_q) begin
          watch_set_d = 1'b1;
          watch_kind_d = (req_i.op == ItemSave) ? RspSave : RspSetup;
          watch_tag_d = '0;
        end
        owed_d = owed_d + 1'b1;
      end
      if (req_i.op == ItemDecBegin) begin
        dec_open_d = 1'b1;
        cand_count_d = '0;
        tag_d = dec.tag;
      end
      if (req_i.op == ItemCandBegin && dec_open_d && (cand_count_d != 9'(MaxCandidates))) begin
        cand_open_d = 1'b1;
        cand_count_d = cand_count_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b0;
      dec_open_q <= 1'b0;
      cand_open_q <= 1'b0;
      cand_count_q <= '0;
      tag_q <= '0;
      owed_q <= '0;
      watch_set_q <= 1'b0;
      watch_kind_q <= RspSetup;
      watch_tag_q <= '0;
      watch_index_q <= '0;
    end else begin
      closed_q <= closed_d;
      dec_open_q <= dec_open_d;
      cand_open_q <= cand_open_d;
      cand_count_q <= cand_count_d;
      tag_q <= tag_d;
      owed_q <= owed_d;
      watch_set_q <= watch_set_d;
      watch_kind_q <= watch_kind_d;
      watch_tag_q <= watch_tag_d;
      watch_index_q <= watch_index_d;
    end
  end

  // ends leave the port as end marks and memory commands, numbered in the order they leave
  logic end_now;
  logic cmd_take;

  assign cmd_take = cmd_valid && cmd_ready_i;
  assign end_now = (mark_valid && mark_ready_i && (mark.kind != MarkDecBegin)) || cmd_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_q  <= '0;
      taken_q <= '0;
    end else begin
      ends_q  <= ends_q + NumW'(end_now);
      taken_q <= taken_q + NumW'(rsp_taken_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (checking) begin
      // never an end without its begin, never two in one cycle
      if (end_now) begin
        assert (ends_q != owed_d);
        assert (!(cmd_take && mark_valid && mark_ready_i && (mark.kind != MarkDecBegin)));
      end

      // the watched end has the kind, tag and index of the request that owes it
      if (end_now && (ends_q == watch_num_q)) begin
        assert (watch_set_d);
        if (cmd_take) begin
          assert (watch_kind_d == ((cmd.kind == CmdSave) ? RspSave : RspSetup));
        end else begin
          assert (watch_kind_d == ((mark.kind == MarkCandEnd) ? RspCandidate : RspDecision));
          assert (mark.tag == watch_tag_d || mark.kind == MarkCandEnd);
          if (mark.kind == MarkCandEnd) begin
            assert (mark.index == watch_index_d);
          end
        end
      end

      // a claim takes only an overlay that the store offers
      if (claim) begin
        assert (claim_ready_i);
      end
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (checking) begin
      cover (end_now && (ends_q == watch_num_q) && (watch_num_q == 5'd3));
      cover (end_now && (ends_q == watch_num_q) && (watch_kind_d == RspCandidate) &&
             (mark.index == 8'd1));
      cover (cmd_take && (ends_q == watch_num_q) && (watch_num_q >= 5'd2));
      cover (req_valid_i && !closed_q && cand_open_q && (req_i.op == ItemSetup));
      cover (req_take && !dec_open_q && (req_i.op == ItemCandEnd));
    end
  end

endmodule
