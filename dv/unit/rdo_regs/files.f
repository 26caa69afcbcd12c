+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/rdo/slp_rdo_pkg.sv
rtl/rdo/slp_rdo_regs.sv
dv/unit/rdo_regs/tb_rdo_regs.sv
