+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_fifo.sv
rtl/common/model/fakeregfile_32x46.sv
rtl/common/model/fakeregfile_128x64.sv
rtl/common/slp_ram_2p.sv
rtl/job/slp_axi_fifo.sv
rtl/job/slp_axi_track.sv
rtl/job/slp_axi_queue.sv
rtl/job/slp_axi_rd.sv
rtl/job/slp_axi_wr_issue.sv
rtl/job/slp_axi_wr_rec.sv
rtl/job/slp_axi_wr_slice.sv
rtl/job/slp_axi_wr_cmpl.sv
rtl/job/slp_axi_wr_snap.sv
rtl/job/slp_axi_report.sv
rtl/job/slp_axi.sv
dv/unit/axi/axi_tb_pkg.sv
dv/unit/axi/axi_mem.sv
dv/unit/axi/tb_axi.sv
