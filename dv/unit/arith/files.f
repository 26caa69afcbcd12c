+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/common/slp_fifo.sv
rtl/arith/slp_arith_rows.sv
rtl/arith/slp_arith_pair_dec.sv
rtl/arith/slp_arith_bypass_dec.sv
rtl/arith/slp_arith_ctx_dec.sv
rtl/arith/slp_arith_dec.sv
rtl/arith/slp_arith_code_enc.sv
rtl/arith/slp_arith_out_enc.sv
rtl/arith/slp_arith_enc.sv
dv/unit/arith/tb_arith_pkg.sv
dv/unit/arith/tb_arith_dec.sv
dv/unit/arith/tb_arith_enc.sv
dv/unit/arith/tb_arith.sv
