`ifndef SLP_ASSERT_SVH
`define SLP_ASSERT_SVH

// concurrent checks, clocked on clk_i and disabled in reset
`ifndef SYNTHESIS
`define SLP_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define SLP_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
// The simulator's log lists every cover with its hit count at the end of a run. Verilator
// keeps covers only with --coverage-user and counts them in its coverage data instead.
`ifdef VERILATOR
`define SLP_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define SLP_COVER(name, prop) \
  int unsigned name``_hits = 0; \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop)) name``_hits++; \
  final $display("cover %m.%s hits %0d", `"name`", name``_hits);
`endif
`define SLP_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s unknown", `"sig`");
`else
`define SLP_ASSERT(name, prop)
`define SLP_ASSUME(name, prop)
`define SLP_COVER(name, prop)
`define SLP_ASSERT_KNOWN(name, sig)
`endif

// valid held with stable payload until ready
`define SLP_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  `SLP_ASSERT(name``_hold, (valid) && !(ready) |=> (valid)) \
  `SLP_ASSERT(name``_stable, (valid) && !(ready) |=> $stable(payload))

`endif
