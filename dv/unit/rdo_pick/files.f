+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/rdo/slp_rdo_pkg.sv
rtl/common/slp_fifo.sv
rtl/rdo/slp_rdo_pick.sv
dv/unit/rdo_pick/tb_rdo_pick.sv
