+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_fifo.sv
rtl/hevc/slp_hevc_pkg.sv
rtl/hevc/slp_hevc_dec_candidate.sv
rtl/hevc/slp_hevc_dec_ctx.sv
rtl/hevc/slp_hevc_dec_form.sv
rtl/hevc/slp_hevc_dec_req.sv
rtl/hevc/slp_hevc_dec_res.sv
rtl/hevc/slp_hevc_dec_rec.sv
rtl/hevc/slp_hevc_dec.sv
rtl/hevc/slp_hevc_enc_read.sv
rtl/hevc/slp_hevc_enc_prep.sv
rtl/hevc/slp_hevc_enc_emit.sv
rtl/hevc/slp_hevc_enc.sv
dv/unit/hevc/tb_hevc_pkg.sv
dv/unit/hevc/tb_hevc.sv
