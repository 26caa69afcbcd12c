module slp_rdo_cost_rows
  import slp_pkg::*;
  import slp_rdo_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              tbl_start_i,
    input  slp_rdo_tbl_beat_t                                 tbl_beat_i,
    input  logic                                              tbl_beat_valid_i,
    input  logic                                              tbl_end_i,
    input  logic                                              tbl_ok_i,
    output logic                                              tables_valid_o,
    output logic                                              tbl_busy_o,
    output slp_rdo_cost_row_t [NumPState-1:0]                 rows_o,
    output logic              [          1:0][CostEntryW-1:0] term_cost_o
);

  `include "slp_assert.svh"

  localparam int unsigned MpsTransBeat = MpsTransOffset / BeatBytes;
  localparam int unsigned LpsTransBeat = LpsTransOffset / BeatBytes;
  localparam int unsigned CostBeat = CostTableOffset / BeatBytes;
  localparam int unsigned TermBeat = TermCostOffset / BeatBytes;
  localparam int unsigned CostsPerBeat = BeatBytes / 4;
  localparam int unsigned BuildW = PStateW + 1;

  typedef enum logic [1:0] {
    RowsIdle,
    RowsLoad,
    RowsBuild
  } rows_state_e;

  rows_state_e state_q;
  logic [RdoTableBeats-1:0] beats_seen_q;
  logic tables_valid_q;
  logic [BuildW-1:0] build_step_q;
  slp_rdo_cost_row_t [NumPState-1:0] rows_q;
  logic [1:0][CostEntryW-1:0] term_cost_q;

  logic beat_take;
  logic [5:0] beat_slot;
  logic [RdoTableBeats-1:0] beats_seen;
  logic [PStateW-1:0] build_row;
  logic build_outcome;
  logic [PStateW-1:0] build_index;
  slp_rdo_cost_entry_t build_entry;

  assign beat_take  = tbl_beat_valid_i && (state_q == RowsLoad) && !tbl_start_i;
  assign beat_slot  = tbl_beat_i.index - 6'(RdoTableFirstBeat);
  assign beats_seen = beats_seen_q | (RdoTableBeats'(beat_take) << beat_slot);

  // load, then build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RowsIdle;
      beats_seen_q <= '0;
      tables_valid_q <= 1'b0;
      build_step_q <= '0;
    end else if (tbl_start_i) begin
      state_q <= RowsLoad;
      beats_seen_q <= '0;
      tables_valid_q <= 1'b0;
      build_step_q <= '0;
    end else begin
      case (state_q)
        RowsLoad: begin
          beats_seen_q <= beats_seen;
          if (tbl_end_i) begin
            state_q <= (tbl_ok_i && (&beats_seen)) ? RowsBuild : RowsIdle;
          end
        end
        RowsBuild: begin
          build_step_q <= build_step_q + 1'b1;
          if (build_step_q == '1) begin
            state_q <= RowsIdle;
            tables_valid_q <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // successor entries, one row and outcome per cycle
  assign build_row = build_step_q[PStateW-1:0];
  assign build_outcome = build_step_q[PStateW];
  assign build_index = rows_q[build_row].own.next[build_outcome];
  assign build_entry = rows_q[build_index].own;

  // rows are data only, tables_valid_q qualifies them
  for (genvar r = 0; r < NumPState; r++) begin : g_row
    localparam int unsigned TransLane = r % BeatBytes;
    localparam int unsigned TransBeat = r / BeatBytes;
    localparam int unsigned CostLane = 4 * (r % CostsPerBeat);
    localparam int unsigned CostBeatIdx = CostBeat + r / CostsPerBeat;

    always_ff @(posedge clk_i) begin
      if (beat_take && (tbl_beat_i.index == 6'(MpsTransBeat + TransBeat))) begin
        rows_q[r].own.next[0] <= tbl_beat_i.data[8*TransLane+:PStateW];
      end
      if (beat_take && (tbl_beat_i.index == 6'(LpsTransBeat + TransBeat))) begin
        rows_q[r].own.next[1] <= tbl_beat_i.data[8*TransLane+:PStateW];
      end
      if (beat_take && (tbl_beat_i.index == 6'(CostBeatIdx))) begin
        rows_q[r].own.cost[0] <= tbl_beat_i.data[8*CostLane+:CostEntryW];
        rows_q[r].own.cost[1] <= tbl_beat_i.data[8*(CostLane+2)+:CostEntryW];
      end
      if ((state_q == RowsBuild) && (build_row == PStateW'(r))) begin
        rows_q[r].succ[build_outcome] <= build_entry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take && (tbl_beat_i.index == 6'(TermBeat))) begin
      term_cost_q[0] <= tbl_beat_i.data[0+:CostEntryW];
      term_cost_q[1] <= tbl_beat_i.data[CostEntryW+:CostEntryW];
    end
  end

  assign rows_o = rows_q;
  assign term_cost_o = term_cost_q;
  assign tables_valid_o = tables_valid_q;
  assign tbl_busy_o = (state_q != RowsIdle);

  `SLP_ASSERT(tbl_beat_in_load, tbl_beat_valid_i |-> (state_q == RowsLoad) || tbl_start_i)
  `SLP_ASSERT(
      tbl_beat_index_range,
      tbl_beat_valid_i |-> (tbl_beat_i.index >= 6'(RdoTableFirstBeat)) && (tbl_beat_i.index <= 6'(RdoTableLastBeat)))
  `SLP_ASSERT(tbl_end_in_load, tbl_end_i |-> (state_q == RowsLoad) || tbl_start_i)
  `SLP_ASSERT(tbl_valid_only_idle, tables_valid_o |-> (state_q == RowsIdle))
  `SLP_ASSERT_KNOWN(tbl_busy_known, tbl_busy_o)
  `SLP_ASSERT_KNOWN(tables_valid_known, tables_valid_o)

endmodule
