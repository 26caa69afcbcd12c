module slp_arith_rows
  import slp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tbl_load_i,
    input  slp_rd_beat_t                 tbl_beat_i,
    input  logic                         tbl_valid_i,
    output logic                         tbl_ready_o,
    output logic                         tables_valid_o,
    output logic                         tbl_busy_o,
    output slp_ext_row_t [NumPState-1:0] rows_o
);

  `include "slp_assert.svh"

  localparam int unsigned MpsBeat = MpsTransOffset / BeatBytes;
  localparam int unsigned LpsTransBeat = LpsTransOffset / BeatBytes;
  localparam int unsigned StatesPerLpsBeat = BeatBytes / 4;
  localparam int unsigned BeatW = $clog2(TableUsedBeats + 1);
  localparam int unsigned BuildW = PStateW + 1;

  typedef enum logic [1:0] {
    TblIdle,
    TblLoad,
    TblBuild
  } tbl_state_e;

  tbl_state_e state_q;
  logic [BeatW-1:0] beat_count_q;
  logic beat_err_q;
  logic tables_valid_q;
  logic [BuildW-1:0] build_step_q;
  slp_ext_row_t [NumPState-1:0] rows_q;

  logic beat_take;
  logic used_beat;
  logic short_packet;
  logic [PStateW-1:0] build_row;
  logic build_lps_pass;
  logic [PStateW-1:0] build_index;
  slp_lps_quad_t build_value;

  assign tbl_ready_o = (state_q == TblLoad) && !tbl_load_i;
  assign beat_take = tbl_valid_i && tbl_ready_o;
  assign used_beat = (beat_count_q < BeatW'(TableUsedBeats));
  assign short_packet = (beat_count_q < BeatW'(TableUsedBeats - 1));

  // load and build sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TblIdle;
      beat_count_q <= '0;
      beat_err_q <= 1'b0;
      tables_valid_q <= 1'b0;
      build_step_q <= '0;
    end else if (tbl_load_i) begin
      state_q <= TblLoad;
      beat_count_q <= '0;
      beat_err_q <= 1'b0;
      tables_valid_q <= 1'b0;
      build_step_q <= '0;
    end else begin
      case (state_q)
        TblLoad: begin
          if (beat_take) begin
            if (used_beat) begin
              beat_count_q <= beat_count_q + 1'b1;
            end
            if (tbl_beat_i.last) begin
              if (beat_err_q || tbl_beat_i.err || short_packet) begin
                state_q <= TblIdle;
              end else begin
                state_q <= TblBuild;
              end
            end else if (tbl_beat_i.err) begin
              beat_err_q <= 1'b1;
            end
          end
        end
        TblBuild: begin
          build_step_q <= build_step_q + 1'b1;
          if (build_step_q == '1) begin
            state_q <= TblIdle;
            tables_valid_q <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // LPS ranges of each row's successors, one per cycle
  assign build_row = build_step_q[PStateW-1:0];
  assign build_lps_pass = build_step_q[PStateW];
  assign build_index = build_lps_pass ? rows_q[build_row].next_lps : rows_q[build_row].next_mps;
  assign build_value = rows_q[build_index].lps;

  // row storage is data only, tables_valid_q qualifies it
  for (genvar r = 0; r < NumPState; r++) begin : g_row
    localparam int unsigned LpsBeatIdx = r / StatesPerLpsBeat;
    localparam int unsigned LpsLane = 4 * (r % StatesPerLpsBeat);
    localparam int unsigned TransBeatIdx = r / BeatBytes;
    localparam int unsigned TransLane = r % BeatBytes;

    always_ff @(posedge clk_i) begin
      if (beat_take && (beat_count_q == BeatW'(LpsBeatIdx))) begin
        for (int q = 0; q < 4; q++) begin
          rows_q[r].lps[q] <= tbl_beat_i.data[8*(LpsLane+q)+:LpsW];
        end
      end
      if (beat_take && (beat_count_q == BeatW'(MpsBeat + TransBeatIdx))) begin
        rows_q[r].next_mps <= tbl_beat_i.data[8*TransLane+:PStateW];
      end
      if (beat_take && (beat_count_q == BeatW'(LpsTransBeat + TransBeatIdx))) begin
        rows_q[r].next_lps <= tbl_beat_i.data[8*TransLane+:PStateW];
      end
      if ((state_q == TblBuild) && (build_row == PStateW'(r))) begin
        if (build_lps_pass) begin
          rows_q[r].lps_lps <= build_value;
        end else begin
          rows_q[r].lps_mps <= build_value;
        end
      end
    end

    assign rows_o[r] = rows_q[r];
  end

  assign tables_valid_o = tables_valid_q;
  assign tbl_busy_o = (state_q != TblIdle);

  `SLP_ASSERT_HANDSHAKE(tbl_beat, tbl_valid_i, tbl_ready_o, tbl_beat_i)
  `SLP_ASSERT(
      tbl_full_beats,
      beat_take && used_beat && !tbl_beat_i.err |-> (tbl_beat_i.lo == '0) && (tbl_beat_i.count == 5'(BeatBytes)))
  `SLP_ASSERT(tbl_valid_only_idle, tables_valid_o |-> (state_q == TblIdle))
  `SLP_ASSERT_KNOWN(tbl_busy_known, tbl_busy_o)

endmodule
