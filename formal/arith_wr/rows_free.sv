// Stand-in for the extended rows: the job folds every undriven output into a free value per
// cycle, so the proof holds for any table contents and any load timing.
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

  logic unused_inputs;

  assign unused_inputs = ^{clk_i, rst_ni, tbl_load_i, tbl_beat_i, tbl_valid_i};

endmodule
