+incdir+rtl/include
+incdir+dv/model
rtl/pkg/slp_pkg.sv
rtl/rdo/slp_rdo_pkg.sv
rtl/common/slp_fifo.sv
rtl/avc/slp_avc_pkg.sv
rtl/avc/slp_avc_cbf.sv
rtl/avc/slp_avc_enc.sv
rtl/hevc/slp_hevc_pkg.sv
rtl/hevc/slp_hevc_enc_read.sv
rtl/hevc/slp_hevc_enc_prep.sv
rtl/hevc/slp_hevc_enc_emit.sv
rtl/hevc/slp_hevc_enc.sv
rtl/rdo/slp_rdo_port_queue.sv
rtl/rdo/slp_rdo_port.sv
dv/model/slp_model_pkg.sv
dv/unit/rdo_port/tb_rdo_port.sv
