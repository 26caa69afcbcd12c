`ifndef SLP_TB_DUT_SVH
`define SLP_TB_DUT_SVH

// the variant under test
`ifdef SLP_ENC
`define SLP_TB_DUT slp_cabac_enc
`else
`define SLP_TB_DUT slp_cabac_dec
`endif

`endif
