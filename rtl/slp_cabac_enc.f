+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_fifo.sv
rtl/common/slp_rst_sync.sv
rtl/common/slp_ram_1p.sv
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
rtl/job/slp_job_regs.sv
rtl/job/slp_job_fetch.sv
rtl/job/slp_job_seq.sv
rtl/job/slp_job_srst.sv
rtl/job/slp_job_gate.sv
rtl/job/slp_job_sets.sv
rtl/job/slp_job.sv
rtl/err/slp_err.sv
rtl/ctx/slp_ctx_bank.sv
rtl/ctx/slp_ctx.sv
rtl/bits/slp_bits_enc.sv
rtl/arith/slp_arith_rows.sv
rtl/arith/slp_arith_code_enc.sv
rtl/arith/slp_arith_out_enc.sv
rtl/arith/slp_arith_enc.sv
rtl/arith/slp_port_rob.sv
rtl/arith/slp_port_check.sv
rtl/arith/slp_port_snap.sv
rtl/arith/slp_port_front.sv
rtl/arith/slp_port_enc.sv
rtl/avc/slp_avc_pkg.sv
rtl/avc/slp_avc_cbf.sv
rtl/avc/slp_avc_enc.sv
rtl/nbr/slp_nbr.sv
rtl/hevc/slp_hevc_pkg.sv
rtl/hevc/slp_hevc_enc_read.sv
rtl/hevc/slp_hevc_enc_prep.sv
rtl/hevc/slp_hevc_enc_emit.sv
rtl/hevc/slp_hevc_enc.sv
rtl/top/slp_core.sv
rtl/top/slp_cabac_enc.sv
