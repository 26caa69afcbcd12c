module slp_job_fetch
  import slp_pkg::*;
#(
    parameter bit Encoder = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic drain_i,
    input logic busy_i,
    input logic [AddrW-1:0] desc_base_i,
    input logic [AddrW-1:0] table_base_i,
    input logic [RingPtrW-1:0] desc_tail_i,
    output logic [RingPtrW-1:0] desc_head_o,
    output logic fetch_busy_o,
    input logic table_load_i,
    output logic tbl_load_o,
    output slp_rd_beat_t tbl_beat_o,
    output logic tbl_valid_o,
    input logic tbl_ready_i,
    input logic tables_valid_i,
    input logic tbl_busy_i,
    output logic table_loading_o,
    output logic table_done_o,
    output logic table_error_o,
    output logic desc_cmd_valid_o,
    input logic desc_cmd_ready_i,
    output slp_stream_cmd_t desc_cmd_o,
    input slp_rd_beat_t desc_beat_i,
    input logic desc_valid_i,
    output logic tab_cmd_valid_o,
    input logic tab_cmd_ready_i,
    output slp_stream_cmd_t tab_cmd_o,
    input slp_rd_beat_t tab_beat_i,
    input logic tab_valid_i,
    output logic tab_ready_o,
    output logic in_cmd_valid_o,
    input logic in_cmd_ready_i,
    output slp_stream_cmd_t in_cmd_o,
    output logic init_start_o,
    output slp_rd_beat_t init_beat_o,
    output logic init_valid_o,
    input logic init_ready_i,
    input logic saved_read_ok_i,
    input slp_bus_errs_t bus_err_i,
    input logic timeout_i,
    input logic [SlotW-1:0] timeout_slot_i,
    output logic nx_valid_o,
    output slp_job_cfg_t nx_cfg_o,
    output logic [SlotW-1:0] nx_slot_o,
    output slp_err_e nx_err_o,
    output logic nx_input_o,
    input logic nx_take_i
);

  `include "slp_assert.svh"

  typedef enum logic [2:0] {
    NxEmpty,
    NxDescCmd,
    NxDescData,
    NxCheck,
    NxPrep,
    NxReady
  } nx_state_e;

  typedef enum logic [1:0] {
    TblIdle,
    TblCmd,
    TblData,
    TblWait
  } tbl_state_e;

  localparam logic [LenW-1:0] TableLoadBytes = LenW'(TableUsedBeats * BeatBytes);
  localparam int unsigned InitIndexW = 1 + 2 + QpW;

  nx_state_e nx_state_q;
  tbl_state_e tbl_state_q;
  logic [RingPtrW-1:0] desc_head_q;
  logic [AddrW-1:0] desc_addr_q;
  logic [1:0] beat_idx_q;
  logic read_err_q;
  logic bad_q;
  slp_job_cfg_t cfg_q;
  logic [SlotW-1:0] slot_q;
  slp_err_e err_q;
  logic in_pend_q;
  logic in_issued_q;
  logic init_pend_q;
  logic init_data_pend_q;
  logic init_offered_q;
  logic [AddrW-1:0] init_addr_q;
  logic tbl_load_q;

  slp_desc_ctrl_t ctrl;
  logic [3:0][31:0] word;
  logic beat_bad;
  logic desc_take;
  logic route_init;
  logic route_tbl;
  logic init_take;
  logic tbl_take;
  logic in_accept;
  logic init_accept;
  logic nx_event;
  slp_err_e nx_event_code;
  logic [InitIndexW-1:0] init_index;
  slp_err_e check_err;
  logic align_bad;

  logic unused_fields;

  // descriptor beats are always full because the ring is aligned
  assign unused_fields = ^{desc_beat_i.lo, desc_beat_i.count, bus_err_i.rd.stream, bus_err_i.wr.stream};
  assign word = desc_beat_i.data;
  assign ctrl = slp_desc_ctrl_t'(word[0]);
  assign desc_take = desc_valid_i && (nx_state_q == NxDescData);

  // descriptor checks, one beat at a time
  always_comb begin
    beat_bad = 1'b0;
    case (beat_idx_q)
      2'd0: begin
        beat_bad = (ctrl.standard > 2'd1) || (ctrl.slice_qp > 6'(QpMax)) ||
            (ctrl.zero_prefix > 2'd2) || ctrl.reserved15 || (word[2][31:AddrW-32] != '0);
        if (ctrl.standard == StdHevc) begin
          beat_bad = beat_bad || (ctrl.init_type > 2'd2) || ctrl.field_pic;
        end else begin
          beat_bad = beat_bad || ctrl.sign_hiding;
        end
        if (!Encoder) begin
          beat_bad = beat_bad || (word[3] == '0);
        end
      end
      2'd1: begin
        beat_bad = (word[0][3:0] != '0) || (word[1][31:AddrW-32] != '0) || (word[2][3:0] != '0);
      end
      2'd2: begin
        beat_bad = (word[0][31:AddrW-32] != '0) || (word[2][31:AddrW-32] != '0);
      end
      default: begin
        beat_bad = (word[0][31:AddrW-32] != '0) || (word[1][31:SnapKinds] != '0) ||
            (word[2] != '0) || (word[3] != '0);
      end
    endcase
  end

  // address alignment, once the whole descriptor is in
  always_comb begin
    align_bad = cfg_q.init_saved && (cfg_q.init_addr[SavedAlignBits-1:0] != '0);
    for (int k = 0; k < SnapKinds; k++) begin
      align_bad = align_bad || (cfg_q.save_en[k] && (cfg_q.save_addr[k][SavedAlignBits-1:0] != '0));
    end
  end

  // next job state
  assign init_index = {cfg_q.standard[0], cfg_q.init_type, cfg_q.slice_qp};
  assign in_accept = in_cmd_valid_o && in_cmd_ready_i;
  assign init_accept = tab_cmd_valid_o && tab_cmd_ready_i && (tbl_state_q == TblIdle);
  assign route_init = (nx_state_q == NxPrep) && !init_pend_q && init_data_pend_q;
  assign route_tbl = (tbl_state_q == TblData);
  assign init_take = route_init && tab_valid_i && init_ready_i;
  assign tbl_take = route_tbl && tab_valid_i && tbl_ready_i;

  always_comb begin
    nx_event = 1'b0;
    nx_event_code = ErrNone;
    if (bus_err_i.rd.valid && (bus_err_i.rd.slot == slot_q)) begin
      nx_event = 1'b1;
      nx_event_code = ErrAxiRead;
    end else if (bus_err_i.wr.valid && (bus_err_i.wr.slot == slot_q)) begin
      nx_event = 1'b1;
      nx_event_code = ErrAxiWrite;
    end else if (timeout_i && (timeout_slot_i == slot_q)) begin
      nx_event = 1'b1;
      nx_event_code = ErrBusTimeout;
    end else if (init_take && tab_beat_i.err) begin
      nx_event = 1'b1;
      nx_event_code = ErrAxiRead;
    end
  end

  always_comb begin
    if (read_err_q) begin
      check_err = ErrAxiRead;
    end else if (bad_q || align_bad) begin
      check_err = ErrDesc;
    end else if (!tables_valid_i) begin
      check_err = ErrTablesInvalid;
    end else begin
      check_err = ErrNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nx_state_q <= NxEmpty;
      desc_head_q <= '0;
      desc_addr_q <= '0;
      beat_idx_q <= '0;
      read_err_q <= 1'b0;
      bad_q <= 1'b0;
      cfg_q <= '0;
      slot_q <= SlotNone;
      err_q <= ErrNone;
      in_pend_q <= 1'b0;
      in_issued_q <= 1'b0;
      init_pend_q <= 1'b0;
      init_data_pend_q <= 1'b0;
      init_offered_q <= 1'b0;
      init_addr_q <= '0;
    end else begin
      case (nx_state_q)
        NxEmpty: begin
          if (enable_i && !drain_i && (tbl_state_q == TblIdle) && !table_load_i &&
              (desc_tail_i != desc_head_q)) begin
            nx_state_q <= NxDescCmd;
            desc_addr_q <= desc_base_i + AddrW'({desc_head_q[RingPtrW-2:0], 6'b0});
            slot_q <= SlotW'(desc_head_q[RingPtrW-2:0]);
            beat_idx_q <= '0;
            read_err_q <= 1'b0;
            bad_q <= 1'b0;
            err_q <= ErrNone;
            in_issued_q <= 1'b0;
          end
        end
        NxDescCmd: begin
          if (desc_cmd_valid_o && desc_cmd_ready_i) begin
            nx_state_q <= NxDescData;
          end
        end
        NxDescData: begin
          if (desc_take) begin
            beat_idx_q <= beat_idx_q + 2'd1;
            read_err_q <= read_err_q || desc_beat_i.err;
            bad_q <= bad_q || beat_bad;
            if (beat_idx_q == 2'd0) begin
              cfg_q.standard <= slp_std_e'(ctrl.standard);
              cfg_q.init_type <= ctrl.init_type;
              cfg_q.slice_qp <= ctrl.slice_qp;
              cfg_q.field_pic <= ctrl.field_pic;
              cfg_q.sign_hiding <= ctrl.sign_hiding;
              cfg_q.init_saved <= ctrl.init_saved;
              cfg_q.zero_prefix <= ctrl.zero_prefix;
              cfg_q.tag <= ctrl.tag;
              cfg_q.slice_addr <= {word[2][AddrW-33:0], word[1]};
              cfg_q.slice_len <= word[3];
            end
            if (beat_idx_q == 2'd1) begin
              cfg_q.record_addr <= {word[1][AddrW-33:0], word[0]};
              cfg_q.record_len <= word[2];
              cfg_q.init_addr[31:0] <= word[3];
            end
            if (beat_idx_q == 2'd2) begin
              cfg_q.init_addr[AddrW-1:32] <= word[0][AddrW-33:0];
              cfg_q.save_addr[SnapWpp] <= {word[2][AddrW-33:0], word[1]};
              cfg_q.save_addr[SnapDep][31:0] <= word[3];
            end
            if (beat_idx_q == 2'd3) begin
              cfg_q.save_addr[SnapDep][AddrW-1:32] <= word[0][AddrW-33:0];
              cfg_q.save_en <= word[1][SnapKinds-1:0];
            end
            if (desc_beat_i.last) begin
              nx_state_q  <= NxCheck;
              desc_head_q <= desc_head_q + 1'b1;
            end
          end
        end
        NxCheck: begin
          err_q <= check_err;
          if (check_err != ErrNone) begin
            nx_state_q <= NxReady;
          end else begin
            nx_state_q <= NxPrep;
            in_pend_q <= 1'b1;
            init_pend_q <= 1'b1;
            init_data_pend_q <= 1'b1;
            init_addr_q <= cfg_q.init_saved ? cfg_q.init_addr :
                table_base_i + AddrW'({init_index + InitIndexW'(2), 9'b0});
          end
        end
        NxPrep: begin
          if (nx_event && (err_q == ErrNone)) begin
            err_q <= nx_event_code;
          end
          if (in_accept) begin
            in_pend_q   <= 1'b0;
            in_issued_q <= 1'b1;
          end
          if (init_accept) begin
            init_pend_q <= 1'b0;
          end
          init_offered_q <= tab_cmd_valid_o && !init_accept && (tbl_state_q == TblIdle);
          if (init_take && tab_beat_i.last) begin
            init_data_pend_q <= 1'b0;
          end
          if (!(in_pend_q && !in_accept) && !(init_pend_q && !init_accept) &&
              !(init_data_pend_q && !(init_take && tab_beat_i.last))) begin
            nx_state_q <= NxReady;
          end
        end
        NxReady: begin
          if (nx_take_i) begin
            nx_state_q <= NxEmpty;
            slot_q <= SlotNone;
          end else if (nx_event && (err_q == ErrNone)) begin
            err_q <= nx_event_code;
          end
        end
        default: nx_state_q <= NxEmpty;
      endcase
    end
  end

  assign desc_head_o = desc_head_q;
  assign fetch_busy_o = (nx_state_q != NxEmpty);
  assign desc_cmd_valid_o = (nx_state_q == NxDescCmd) && !drain_i;
  assign desc_cmd_o = '{addr: desc_addr_q, len: LenW'(DescBytes), slot: slot_q};

  assign in_cmd_valid_o = in_pend_q && !drain_i;
  assign in_cmd_o = Encoder ?
      '{addr: cfg_q.record_addr, len: cfg_q.record_len, slot: slot_q} :
      '{addr: cfg_q.slice_addr, len: cfg_q.slice_len, slot: slot_q};

  assign init_start_o = init_accept;
  assign init_beat_o = tab_beat_i;
  assign init_valid_o = route_init && tab_valid_i;

  assign nx_valid_o = (nx_state_q == NxReady);
  assign nx_cfg_o = cfg_q;
  assign nx_slot_o = slot_q;
  assign nx_err_o = err_q;
  assign nx_input_o = in_issued_q;

  // table header load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q <= TblIdle;
      tbl_load_q  <= 1'b0;
    end else begin
      tbl_load_q <= 1'b0;
      case (tbl_state_q)
        TblIdle: begin
          if (table_load_i && !busy_i) begin
            tbl_state_q <= TblCmd;
            tbl_load_q  <= 1'b1;
          end
        end
        TblCmd: begin
          if (tab_cmd_valid_o && tab_cmd_ready_i) begin
            tbl_state_q <= TblData;
          end
        end
        TblData: begin
          if (tbl_take && tab_beat_i.last) begin
            tbl_state_q <= TblWait;
          end
        end
        TblWait: begin
          if (!tbl_busy_i) begin
            tbl_state_q <= TblIdle;
          end
        end
        default: tbl_state_q <= TblIdle;
      endcase
    end
  end

  assign tbl_load_o = tbl_load_q;
  assign tbl_beat_o = tab_beat_i;
  assign tbl_valid_o = route_tbl && tab_valid_i;
  assign table_loading_o = (tbl_state_q != TblIdle);
  assign table_done_o = (tbl_state_q == TblWait) && !tbl_busy_i && tables_valid_i;
  assign table_error_o = ((tbl_state_q == TblWait) && !tbl_busy_i && !tables_valid_i) ||
      (table_load_i && (busy_i || (tbl_state_q != TblIdle)));

  // the header load and a job's initial states never share the table stream
  always_comb begin
    if (tbl_state_q == TblCmd) begin
      tab_cmd_valid_o = !drain_i;
      tab_cmd_o = '{addr: table_base_i, len: TableLoadBytes, slot: SlotNone};
    end else begin
      // A saved set is read only once no snapshot write can still change it. The offer then
      // stays until taken, even if a snapshot to another address starts meanwhile.
      tab_cmd_valid_o = init_pend_q && (nx_state_q == NxPrep) && !drain_i &&
          (!cfg_q.init_saved || saved_read_ok_i || init_offered_q);
      tab_cmd_o = '{addr: init_addr_q, len: LenW'(InitBlockBytes), slot: slot_q};
    end
  end

  assign tab_ready_o = (route_init && init_ready_i) || (route_tbl && tbl_ready_i);

  `SLP_ASSERT(table_beat_routed, tab_valid_i && !drain_i |-> route_init || route_tbl)
  `SLP_ASSERT(header_load_alone, (tbl_state_q != TblIdle) |-> (nx_state_q == NxEmpty))
  `SLP_ASSERT(take_when_ready, nx_take_i |-> nx_valid_o)
  `SLP_ASSERT(desc_beat_expected, desc_valid_i && !drain_i |-> (nx_state_q == NxDescData))
  `SLP_ASSERT(desc_cmd_hold,
              desc_cmd_valid_o && !desc_cmd_ready_i && !drain_i |=> desc_cmd_valid_o || drain_i)
  `SLP_ASSERT(in_cmd_hold,
              in_cmd_valid_o && !in_cmd_ready_i && !drain_i |=> in_cmd_valid_o || drain_i)
  // the soft reset drain may withdraw an initial-state beat, the context store is reset next
  `SLP_ASSERT(init_beat_hold, init_valid_o && !init_ready_i && !drain_i |=> init_valid_o || drain_i)
  `SLP_ASSERT(init_beat_stable, init_valid_o && !init_ready_i && !drain_i |=> $stable(init_beat_o)
                                || drain_i)
  `SLP_ASSERT(tab_cmd_hold,
              tab_cmd_valid_o && !tab_cmd_ready_i && !drain_i |=> tab_cmd_valid_o || drain_i)

endmodule
