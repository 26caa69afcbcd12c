[tasks]
prove
exclude_start_drain
cover

[options]
prove: mode prove
prove: depth 10
exclude_start_drain: mode prove
exclude_start_drain: depth 10
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -I . slp_pkg.sv slp_fifo.sv slp_port_rob.sv slp_port_check.sv slp_port_snap.sv slp_port_front.sv slp_port_dec.sv port_dec_props.sv --top port_dec_props
exclude_start_drain: read_slang -I . -D EXCLUDE_START_DRAIN slp_pkg.sv slp_fifo.sv slp_port_rob.sv slp_port_check.sv slp_port_snap.sv slp_port_front.sv slp_port_dec.sv port_dec_props.sv --top port_dec_props
cover: read_slang -I . slp_pkg.sv slp_fifo.sv slp_port_rob.sv slp_port_check.sv slp_port_snap.sv slp_port_front.sv slp_port_dec.sv port_dec_props.sv --top port_dec_props
prep -top port_dec_props
async2sync

[files]
../../rtl/include/slp_assert.svh
../../rtl/pkg/slp_pkg.sv
../../rtl/common/slp_fifo.sv
../../rtl/arith/slp_port_rob.sv
../../rtl/arith/slp_port_check.sv
../../rtl/arith/slp_port_snap.sv
../../rtl/arith/slp_port_front.sv
../../rtl/arith/slp_port_dec.sv
port_dec_props.sv
