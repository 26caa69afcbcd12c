+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_fifo.sv
rtl/arith/slp_port_rob.sv
rtl/arith/slp_port_check.sv
rtl/arith/slp_port_snap.sv
rtl/arith/slp_port_front.sv
rtl/arith/slp_port_dec.sv
rtl/arith/slp_port_enc.sv
dv/unit/port/tb_port.sv
