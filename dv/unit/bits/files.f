+incdir+rtl/include
rtl/pkg/slp_pkg.sv
rtl/bits/slp_bits_dec.sv
rtl/bits/slp_bits_enc.sv
dv/unit/bits/bits_dec_test.sv
dv/unit/bits/bits_enc_test.sv
dv/unit/bits/tb_bits.sv
