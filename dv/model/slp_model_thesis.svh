// Rows typed in from the CABAC appendix (appendix B) of the Ghent thesis
// "Hardware/Software Co-design van de H.264/AVC-codec", for directed checks of the
// binarizers and context selection.

// Table B.2, EG0 codes of 0 to 5
function automatic void thesis_eg0_rows(output int unsigned value[$], output string code[$]);
  value = '{0, 1, 2, 3, 4, 5};
  code  = '{"0", "100", "101", "11000", "11001", "11010"};
endfunction

// Table B.3, UEG0 codes (TU prefix with cMax 14, EG0 suffix)
function automatic void thesis_ueg0_rows(output int unsigned value[$], output string code[$]);
  value = '{0, 1, 2, 11, 12, 13, 14, 15, 16, 17};
  code = '{
      "0",
      "10",
      "110",
      "111111111110",
      "1111111111110",
      "11111111111110",
      "111111111111110",
      "11111111111111100",
      "11111111111111101",
      "1111111111111111000"
  };
endfunction

// Section B.4.2, the worked intra 4x4 luma block (category 2), raster order
function automatic void thesis_example_block(output int coef[16]);
  coef = '{7, -9, -8, -4, 2, -2, 1, 0, 2, -1, -1, 1, 0, 0, 0, 0};
endfunction

// significant and last flags of the example in coding order (25 bins)
function automatic string thesis_example_sigmap();
  return "1010101010101010100010011";
endfunction

// Table B.10, levels in coding order with their UEG0 code and sign bin
function automatic void thesis_example_levels(output int level[$], output string code[$],
                                              output string sign[$]);
  level = '{1, -1, -1, 1, -4, -8, -2, 2, 2, -9, 7};
  code  = '{"0", "0", "0", "0", "1110", "11111110", "10", "10", "10", "111111110", "1111110"};
  sign  = '{"0", "1", "1", "0", "1", "1", "1", "0", "0", "1", "0"};
endfunction

// the level part of the example (49 bins)
function automatic string thesis_example_level_bins();
  return "0001010011101111111101101100100111111110111111100";
endfunction

// Table B.11, ctxIdx of significant_coeff_flag and last_significant_coeff_flag by
// raster position; the last position has none (-1)
function automatic void thesis_example_ctx(output int sig_ctx[16], output int last_ctx[16]);
  sig_ctx  = '{134, 135, 139, 140, 136, 138, 141, 146, 137, 142, 145, 147, 143, 144, 148, -1};
  last_ctx = '{195, 196, 200, 201, 197, 199, 202, 207, 198, 203, 206, 208, 204, 205, 209, -1};
endfunction

// Table B.12, initial states of the example's contexts as (ctxIdx, valMPS, pStateIdx).
// They match an I slice at slice QP 30.
function automatic void thesis_example_init(output int unsigned ctx[$], output bit mps[$],
                                            output int unsigned p_state[$]);
  ctx = '{
      134,
      135,
      136,
      137,
      138,
      139,
      140,
      141,
      142,
      143,
      144,
      145,
      146,
      147,
      148,
      195,
      196,
      197,
      198,
      199,
      200,
      201,
      202,
      203,
      204,
      205,
      206,
      207,
      208,
      209,
      247,
      248,
      249,
      250,
      251,
      252,
      253,
      254,
      255,
      256
  };
  mps = '{
      1,
      1,
      1,
      1,
      1,
      1,
      0,
      1,
      1,
      0,
      0,
      1,
      1,
      1,
      1,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      1
  };
  p_state = '{
      19,
      7,
      12,
      2,
      7,
      5,
      9,
      3,
      5,
      1,
      5,
      7,
      8,
      0,
      28,
      34,
      39,
      32,
      32,
      31,
      25,
      21,
      25,
      16,
      9,
      13,
      3,
      6,
      8,
      29,
      5,
      37,
      22,
      13,
      6,
      13,
      2,
      2,
      7,
      14
  };
endfunction

localparam int unsigned ThesisInitQp = 30;
