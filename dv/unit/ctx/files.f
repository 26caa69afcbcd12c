+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/ctx/slp_ctx_bank.sv
rtl/ctx/slp_ctx.sv
dv/unit/ctx/tb_ctx.sv
