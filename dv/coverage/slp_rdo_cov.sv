module slp_rdo_cov
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input slp_rdo_req_t req_i,
    input logic req_valid_i,
    input logic req_ready_o,
    input slp_rdo_rsp_t rsp_o,
    input logic rsp_valid_o,
    input logic rsp_ready_i,
    input logic [NumOverlays-1:0] claimed,
    input logic wait_overlay,
    input logic merge,
    input logic commit_withheld,
    input logic results_full,
    input logic read_expired,
    input logic write_expired
);

  typedef enum int {
    FrameIdle,
    FrameDecision,
    FrameCandidate
  } frame_e;

  typedef enum int {
    EventAllClaimed,
    EventOverlayWait,
    EventMerge,
    EventCommitWithheld,
    EventSaveThenSetup,
    EventResultsFull,
    EventReadTimeout,
    EventWriteTimeout,
    EventCandidate257
  } event_e;

  covergroup cg_rdo_framing with function sample (frame_e frame, int unsigned op);
    cp_frame: coverpoint frame {
      bins idle = {FrameIdle}; bins decision = {FrameDecision}; bins candidate = {FrameCandidate};
    }
    cp_op: coverpoint op {bins op[] = {[0 : 12]};}
    frame_op: cross cp_frame, cp_op;
  endgroup

  covergroup cg_rdo_setup_status with function sample (slp_rdo_err_e status);
    cp_status: coverpoint status {
      bins ok = {RdoOk};
      bins tables = {RdoErrTables};
      bins axi_read = {RdoErrAxiRead};
      bins bus_timeout = {RdoErrBusTimeout};
      bins address = {RdoErrAddress};
      bins field = {RdoErrField};
    }
  endgroup

  covergroup cg_rdo_save_status with function sample (slp_rdo_err_e status);
    cp_status: coverpoint status {
      bins ok = {RdoOk};
      bins base = {RdoErrBase};
      bins axi_write = {RdoErrAxiWrite};
      bins bus_timeout = {RdoErrBusTimeout};
      bins address = {RdoErrAddress};
    }
  endgroup

  covergroup cg_rdo_candidate_status with function sample (slp_rdo_err_e status);
    cp_status: coverpoint status {
      bins ok = {RdoOk};
      bins tables = {RdoErrTables};
      bins base = {RdoErrBase};
      bins closed = {RdoErrClosed};
      bins record_order = {RdoErrRecordOrder};
      bins ctx_range = {RdoErrCtxRange};
      bins field = {RdoErrField};
      bins record_field = {RdoErrRecordField};
      bins record_empty = {RdoErrRecordEmpty};
      bins sign_parity = {RdoErrSignParity};
    }
  endgroup

  covergroup cg_rdo_decision_status with function sample (slp_rdo_err_e status);
    cp_status: coverpoint status {
      bins ok = {RdoOk};
      bins tables = {RdoErrTables};
      bins base = {RdoErrBase};
      bins closed = {RdoErrClosed};
      bins stray = {RdoErrStray};
      bins no_valid = {RdoErrNoValid};
    }
  endgroup

  covergroup cg_rdo_events with function sample (event_e seen);
    cp_event: coverpoint seen {
      bins all_overlays_claimed = {EventAllClaimed};
      bins candidate_waits_for_overlay = {EventOverlayWait};
      bins committed_merge = {EventMerge};
      bins commit_withheld = {EventCommitWithheld};
      bins save_then_setup_same_address = {EventSaveThenSetup};
      bins results_held_queue_full = {EventResultsFull};
      bins bus_timeout_read = {EventReadTimeout};
      bins bus_timeout_write = {EventWriteTimeout};
      bins candidate_257 = {EventCandidate257};
    }
  endgroup

  cg_rdo_framing framing = new();
  cg_rdo_setup_status setup_status = new();
  cg_rdo_save_status save_status = new();
  cg_rdo_candidate_status candidate_status = new();
  cg_rdo_decision_status decision_status = new();
  cg_rdo_events events = new();

  // framing as the interface specification gives it
  frame_e frame_q;
  int unsigned cand_count_q;
  logic saved_q;
  logic [AddrW-1:0] saved_addr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= FrameIdle;
      cand_count_q <= 0;
      saved_q <= 1'b0;
    end else begin
      if (req_valid_i && req_ready_o) begin
        slp_rdo_setup_t setup;
        slp_rdo_save_t save;
        setup = slp_rdo_setup_t'(req_i.data);
        save  = slp_rdo_save_t'(req_i.data);
        framing.sample(frame_q, (req_i.op > ItemDecEnd) ? 12 : int'(req_i.op));
        unique case (req_i.op)
          ItemSetup: begin
            frame_q <= FrameIdle;
            if (saved_q && setup.source == SrcSaved && setup.addr == saved_addr_q) begin
              events.sample(EventSaveThenSetup);
            end
          end
          ItemSave: begin
            frame_q <= FrameIdle;
            saved_q <= 1'b1;
            saved_addr_q <= save.addr;
          end
          ItemDecBegin: begin
            frame_q <= FrameDecision;
            cand_count_q <= 0;
          end
          ItemCandBegin: begin
            if (frame_q != FrameIdle) begin
              if (cand_count_q == MaxCandidates) begin
                events.sample(EventCandidate257);
                frame_q <= FrameDecision;
              end else begin
                frame_q <= FrameCandidate;
                cand_count_q <= cand_count_q + 1;
              end
            end
          end
          ItemCandEnd: begin
            if (frame_q == FrameCandidate) begin
              frame_q <= FrameDecision;
            end
          end
          ItemDecEnd: begin
            frame_q <= FrameIdle;
          end
          default: begin
          end
        endcase
      end

      if (rsp_valid_o && rsp_ready_i) begin
        unique case (rsp_o.kind)
          RspSetup: setup_status.sample(rsp_o.status);
          RspSave: save_status.sample(rsp_o.status);
          RspCandidate: candidate_status.sample(rsp_o.status);
          default: decision_status.sample(rsp_o.status);
        endcase
      end

      if (&claimed) events.sample(EventAllClaimed);
      if (wait_overlay) events.sample(EventOverlayWait);
      if (merge) events.sample(EventMerge);
      if (commit_withheld) events.sample(EventCommitWithheld);
      if (results_full) events.sample(EventResultsFull);
      if (read_expired) events.sample(EventReadTimeout);
      if (write_expired) events.sample(EventWriteTimeout);
    end
  end

endmodule

`ifndef SLP_GATES
bind slp_rdo slp_rdo_cov u_rdo_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .req_i          (req_i),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready_o),
    .rsp_o          (rsp_o),
    .rsp_valid_o    (rsp_valid_o),
    .rsp_ready_i    (rsp_ready_i),
    .claimed        (claimed),
    .wait_overlay   (u_port.wait_overlay),
    .merge          (store_cmd_valid && store_cmd.merge),
    .commit_withheld(u_pick.cost_valid_q && (u_pick.cost_q.item.kind == MarkDecEnd) &&
                     u_pick.commit_q && (u_pick.cost_q.item.status != RdoOk)),
    .results_full   (!u_pick.out_ready && rsp_valid_o && !rsp_ready_i),
    .read_expired   (u_mem.rd_expired),
    .write_expired  (u_mem.wr_expired)
);
`endif
