+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_ram_1p.sv
rtl/common/model/fakeram7_256x32.sv
rtl/nbr/slp_nbr.sv
dv/unit/nbr/tb_nbr.sv
