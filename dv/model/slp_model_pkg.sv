package slp_model_pkg;

  import slp_pkg::*;

  // Class members are written and read through object handles, and int arguments
  // are partly selected, which the unused and undriven checks do not follow. Each
  // include file holds one part of the package with several classes.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */

  // context bank as the RTL holds it, entry i at bits [7*i +: 7]
  typedef logic [NumCtx-1:0][StateW-1:0] slp_bank_t;
  typedef logic [AxiDataW-1:0] slp_beat_t;

  // one coded bin, in coding order
  typedef struct packed {
    slp_bin_kind_e kind;
    logic [CtxW-1:0] ctx;
    logic value;
  } slp_bin_t;

  `include "slp_model_tables.svh"
  `include "slp_model_util.svh"
  `include "slp_model_block.svh"
  `include "slp_model_job.svh"
  `include "slp_model_coder.svh"
  `include "slp_model_avc.svh"
  `include "slp_model_hevc.svh"
  `include "slp_model_engine.svh"
  `include "slp_model_gen.svh"
  `include "slp_model_thesis.svh"
  `include "slp_model_rdo.svh"

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
