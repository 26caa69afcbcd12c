# named paths and macro placement expected of each build
set paths [dict create]
set macros [dict create]

# paths as lists of -from, -through and -to cell patterns
# the arithmetic submodules stay modules in synthesis, so their cells are named
# behind a slash
dict set paths slp_cabac_dec {
  decision_loop {-from {u_arith.range_q* u_arith.offset_q*} -to {u_arith.range_q* u_arith.offset_q*}}
  two_bin_decision {-through {u_arith.u_pair/*} -to {u_arith.range_q* u_arith.offset_q* u_arith.res_q*}}
  context_read {-from {u_core.u_ctx.u_active.*} -to {u_arith.u_ctx/*}}
  context_stage {-to {u_arith.u_ctx/*}}
  bypass_commit {-through {u_arith.u_bypass/*}}
}
dict set paths slp_arith_dec {
  decision_loop {-from {range_q* offset_q*} -to {range_q* offset_q*}}
  two_bin_decision {-through {u_pair/*} -to {range_q* offset_q* res_q*}}
  context_stage {-to {u_ctx/*}}
  bypass_commit {-through {u_bypass/*}}
}

# every macro of a build, as instance pattern and cell; nothing else may be one
dict set macros slp_cabac_dec {{u_core.u_nbr.* fakeram7_256x32}}
dict set macros slp_cabac_enc {{u_core.u_nbr.* fakeram7_256x32}}
dict set macros slp_nbr {{* fakeram7_256x32}}
