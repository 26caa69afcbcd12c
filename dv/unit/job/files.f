+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_fifo.sv
rtl/common/slp_rst_sync.sv
rtl/common/model/fakeregfile_32x46.sv
rtl/common/model/fakeregfile_128x64.sv
rtl/common/slp_ram_2p.sv
rtl/job/slp_axi_fifo.sv
rtl/job/slp_axi_queue.sv
rtl/job/slp_axi_track.sv
rtl/job/slp_axi_rd.sv
rtl/job/slp_axi_wr_issue.sv
rtl/job/slp_axi_wr_rec.sv
rtl/job/slp_axi_wr_slice.sv
rtl/job/slp_axi_wr_cmpl.sv
rtl/job/slp_axi_wr_snap.sv
rtl/job/slp_axi_report.sv
rtl/job/slp_axi.sv
rtl/job/slp_job_regs.sv
rtl/job/slp_job_fetch.sv
rtl/job/slp_job_seq.sv
rtl/job/slp_job_srst.sv
rtl/job/slp_job_gate.sv
rtl/job/slp_job_sets.sv
rtl/job/slp_job.sv
rtl/err/slp_err.sv
dv/unit/job/tb_job_pkg.sv
dv/unit/job/tb_job_mem.sv
dv/unit/job/tb_job_eng.sv
dv/unit/job/tb_job_env.sv
dv/unit/job/tb_job.sv
