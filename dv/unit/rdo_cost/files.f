+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/rdo/slp_rdo_pkg.sv
rtl/common/slp_fifo.sv
rtl/rdo/slp_rdo_cost_rows.sv
rtl/rdo/slp_rdo_cost.sv
rtl/rdo/slp_rdo_store.sv
dv/unit/rdo_cost/tb_rdo_cost.sv
