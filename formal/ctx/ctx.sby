[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I . slp_pkg.sv slp_ctx_bank.sv slp_ctx.sv ctx_props.sv --top ctx_props
prep -top ctx_props
async2sync

[files]
../../rtl/include/slp_assert.svh
../../rtl/pkg/slp_pkg.sv
../../rtl/ctx/slp_ctx_bank.sv
../../rtl/ctx/slp_ctx.sv
ctx_props.sv
