[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . slp_pkg.sv slp_fifo.sv fakeregfile_32x46.sv fakeregfile_128x64.sv slp_ram_2p.sv slp_axi_fifo.sv slp_axi_track.sv slp_axi_queue.sv slp_axi_rd.sv slp_axi_wr_issue.sv slp_axi_wr_rec.sv slp_axi_wr_slice.sv slp_axi_wr_cmpl.sv slp_axi_wr_snap.sv slp_axi_report.sv slp_axi.sv axi_props.sv --top axi_props
prep -top axi_props
async2sync

[files]
../../rtl/include/slp_assert.svh
../../rtl/pkg/slp_pkg.sv
../../rtl/common/slp_fifo.sv
../../rtl/common/model/fakeregfile_32x46.sv
../../rtl/common/model/fakeregfile_128x64.sv
../../rtl/common/slp_ram_2p.sv
../../rtl/job/slp_axi_fifo.sv
../../rtl/job/slp_axi_track.sv
../../rtl/job/slp_axi_queue.sv
../../rtl/job/slp_axi_rd.sv
../../rtl/job/slp_axi_wr_issue.sv
../../rtl/job/slp_axi_wr_rec.sv
../../rtl/job/slp_axi_wr_slice.sv
../../rtl/job/slp_axi_wr_cmpl.sv
../../rtl/job/slp_axi_wr_snap.sv
../../rtl/job/slp_axi_report.sv
../../rtl/job/slp_axi.sv
axi_props.sv
