`verilator_config
// package constants serve both variants and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*slp_pkg.sv"
// assertion disable conditions sample the asynchronous reset; no logic does
lint_off -rule SYNCASYNCNET
// each variant leaves the other variant's streams of slp_job open
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/slp_cabac_*.sv"
// stall causes leave the engine only for the testbench's throughput probe
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/slp_cabac_*.sv" -match "*stall_*"
// the testbench probes these nets of the core's outputs in each top
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'job_active'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'wait_mem'*"
// each variant leaves the ready of the other variant's output stream unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'sout_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'rec_ready'*"
// the snapshot kind field is served by the port once saved sets reach the engine
lint_off -rule UNUSEDSIGNAL -file "*rtl/arith/slp_port_*.sv" -match "*in_req*"
// the syntax port does not take the snapshot handshake of the context store yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'snapshot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'snap_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/include/slp_cabac_core.svh" -match "*'snap_busy'*"
