+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/rdo/slp_rdo_pkg.sv
rtl/common/slp_fifo.sv
rtl/common/slp_rst_sync.sv
rtl/avc/slp_avc_pkg.sv
rtl/avc/slp_avc_cbf.sv
rtl/avc/slp_avc_enc.sv
rtl/hevc/slp_hevc_pkg.sv
rtl/hevc/slp_hevc_enc_read.sv
rtl/hevc/slp_hevc_enc_prep.sv
rtl/hevc/slp_hevc_enc_emit.sv
rtl/hevc/slp_hevc_enc.sv
rtl/rdo/slp_rdo_regs.sv
rtl/common/slp_ram_2p.sv
rtl/rdo/slp_rdo_mem_age.sv
rtl/rdo/slp_rdo_mem_wr.sv
rtl/rdo/slp_rdo_mem.sv
rtl/rdo/slp_rdo_store.sv
rtl/rdo/slp_rdo_cost_rows.sv
rtl/rdo/slp_rdo_cost.sv
rtl/rdo/slp_rdo_pick.sv
rtl/rdo/slp_rdo_port_queue.sv
rtl/rdo/slp_rdo_port.sv
rtl/rdo/slp_rdo.sv
