`verilator_config
// package constants serve both variants and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*slp_pkg.sv"
// assertion disable conditions sample the asynchronous reset; no logic does
lint_off -rule SYNCASYNCNET
// each variant leaves the other variant's streams of slp_job open
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/slp_cabac_*.sv"
// stall causes leave the engine only for the testbench's throughput probe
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/slp_cabac_*.sv" -match "*stall_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'stall_cause'*"
// each variant leaves the ready of the other variant's output stream unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'sout_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'rec_ready'*"

