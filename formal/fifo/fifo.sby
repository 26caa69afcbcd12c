[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . slp_pkg.sv slp_fifo.sv fifo_props.sv --top fifo_props
prep -top fifo_props
async2sync

[files]
../../rtl/include/slp_assert.svh
../../rtl/pkg/slp_pkg.sv
../../rtl/common/slp_fifo.sv
fifo_props.sv
