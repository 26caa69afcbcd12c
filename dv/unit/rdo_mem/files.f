+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/rdo/slp_rdo_pkg.sv
rtl/common/slp_fifo.sv
rtl/common/model/fakeregfile_32x46.sv
rtl/common/model/fakeregfile_128x64.sv
rtl/common/slp_ram_2p.sv
rtl/rdo/slp_rdo_mem_age.sv
rtl/rdo/slp_rdo_mem_wr.sv
rtl/rdo/slp_rdo_mem.sv
dv/unit/rdo_mem/rdo_axi_mem.sv
dv/unit/rdo_mem/tb_rdo_mem.sv
