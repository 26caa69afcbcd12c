[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . slp_pkg.sv slp_ram_1p.sv fakeram7_256x32.sv slp_nbr.sv nbr_props.sv --top nbr_props
prep -top nbr_props
async2sync

[files]
../../rtl/include/slp_assert.svh
../../rtl/pkg/slp_pkg.sv
../../rtl/common/slp_ram_1p.sv
../../rtl/nbr/slp_nbr.sv
fakeram7_256x32.sv
nbr_props.sv
