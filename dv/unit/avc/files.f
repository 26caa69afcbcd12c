+incdir+rtl/include
+incdir+dv/model
rtl/pkg/slp_pkg.sv
dv/model/slp_model_pkg.sv
rtl/common/slp_fifo.sv
rtl/common/slp_ram_1p.sv
rtl/common/model/fakeram7_256x32.sv
rtl/avc/slp_avc_pkg.sv
rtl/avc/slp_avc_cbf.sv
rtl/avc/slp_avc_dec_req.sv
rtl/avc/slp_avc_dec_desc.sv
rtl/avc/slp_avc_dec.sv
rtl/avc/slp_avc_enc.sv
rtl/nbr/slp_nbr.sv
dv/unit/avc/tb_avc.sv
