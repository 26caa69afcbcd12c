`verilator_config
// package constants serve both variants and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*slp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*slp_rdo_pkg.sv"
// assertion disable conditions sample the asynchronous reset; no logic does
lint_off -rule SYNCASYNCNET
// each variant leaves open the core's stream ready of the other variant, and the encoder
// leaves open the record writer's header checks, the engine's run stall, which only the unit
// testbench counts, and the H.265 walk's checked pulse, which only the slp_rdo port counts
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/slp_cabac_*.sv"
// the stall cause leaves the engine only for the testbench's throughput probe
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/slp_cabac_*.sv" -match "*'stall_cause'*"
// slp_rdo leaves open the walks' done flag and count, which its port does not use, and the
// H.264 walk's line buffer request, because the unit item carries the neighbor flags
lint_off -rule PINCONNECTEMPTY -file "*rtl/rdo/slp_rdo.sv"
// the port's stall cause has no load in slp_rdo; only a testbench reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/slp_rdo.sv" -match "*'stall_cause'*"
