[tasks]
dec
enc
dec_cover
enc_cover

[options]
dec: mode prove
dec: depth 8
enc: mode prove
enc: depth 8
dec_cover: mode cover
dec_cover: depth 12
enc_cover: mode cover
enc_cover: depth 12

[engines]
smtbmc yices

[script]
dec: read_slang -I . slp_pkg.sv slp_fifo.sv rows_free.sv arith_wr_check.sv slp_arith_pair_dec.sv slp_arith_bypass_dec.sv slp_arith_ctx_dec.sv slp_arith_dec.sv arith_wr_dec_props.sv --top arith_wr_dec_props
dec_cover: read_slang -I . slp_pkg.sv slp_fifo.sv rows_free.sv arith_wr_check.sv slp_arith_pair_dec.sv slp_arith_bypass_dec.sv slp_arith_ctx_dec.sv slp_arith_dec.sv arith_wr_dec_props.sv --top arith_wr_dec_props
enc: read_slang -I . slp_pkg.sv slp_fifo.sv rows_free.sv arith_wr_check.sv slp_arith_code_enc.sv slp_arith_out_enc.sv slp_arith_enc.sv arith_wr_enc_props.sv --top arith_wr_enc_props
enc_cover: read_slang -I . slp_pkg.sv slp_fifo.sv rows_free.sv arith_wr_check.sv slp_arith_code_enc.sv slp_arith_out_enc.sv slp_arith_enc.sv arith_wr_enc_props.sv --top arith_wr_enc_props
dec: prep -top arith_wr_dec_props
dec_cover: prep -top arith_wr_dec_props
enc: prep -top arith_wr_enc_props
enc_cover: prep -top arith_wr_enc_props
async2sync
setundef -undriven -anyseq

[files]
../../rtl/include/slp_assert.svh
../../rtl/pkg/slp_pkg.sv
../../rtl/common/slp_fifo.sv
../../rtl/arith/slp_arith_pair_dec.sv
../../rtl/arith/slp_arith_bypass_dec.sv
../../rtl/arith/slp_arith_ctx_dec.sv
../../rtl/arith/slp_arith_dec.sv
../../rtl/arith/slp_arith_code_enc.sv
../../rtl/arith/slp_arith_out_enc.sv
../../rtl/arith/slp_arith_enc.sv
rows_free.sv
arith_wr_check.sv
arith_wr_dec_props.sv
arith_wr_enc_props.sv
