+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_fifo.sv
rtl/common/slp_rst_sync.sv
rtl/common/slp_ram_1p.sv
rtl/job/slp_axi_fifo.sv
rtl/job/slp_axi_track.sv
rtl/job/slp_axi_queue.sv
rtl/job/slp_axi_rd.sv
rtl/job/slp_axi_wr_rec.sv
rtl/job/slp_axi_wr_slice.sv
rtl/job/slp_axi_wr_cmpl.sv
rtl/job/slp_axi.sv
rtl/job/slp_job.sv
rtl/err/slp_err.sv
rtl/ctx/slp_ctx_bank.sv
rtl/ctx/slp_ctx.sv
rtl/bits/slp_bits_dec.sv
rtl/arith/slp_arith_dec.sv
rtl/arith/slp_port_dec.sv
rtl/avc/slp_avc_pkg.sv
rtl/avc/slp_avc_cbf.sv
rtl/avc/slp_avc_dec.sv
rtl/nbr/slp_nbr.sv
rtl/hevc/slp_hevc_dec.sv
rtl/top/slp_cabac_dec.sv
