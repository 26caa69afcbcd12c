// Stand-in for the cost rows: one row, free in every cycle, is offered for every state, and the
// other outputs are free too, so the proof holds for any costs, successors and load timing.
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

  slp_rdo_cost_row_t any_row;
  logic unused_inputs;

  assign rows_o = {NumPState{any_row}};

  assign unused_inputs = ^{clk_i, rst_ni, tbl_start_i, tbl_beat_i, tbl_beat_valid_i, tbl_end_i,
                           tbl_ok_i};

endmodule
