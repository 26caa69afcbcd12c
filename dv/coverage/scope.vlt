`verilator_config
// count the design only; covergroups of the testbench still record
coverage_off -file "dv/*"
