# named paths and macro placement expected of each build
set paths [dict create]
set macros [dict create]

# paths as lists of -from, -through and -to cell patterns
# the arithmetic submodules stay modules in synthesis, so their cells are named
# behind a slash. In the whole-build layout the units stay modules too
# (SYN_UNITS_KEPT), so a slash also follows the unit's instance name.
set unit_sep [expr {[info exists ::env(SYN_UNITS_KEPT)] && $::env(SYN_UNITS_KEPT) ? "/" : "."}]
dict set paths slp_cabac_dec [subst -nocommands {
  decision_loop {-from {u_arith${unit_sep}range_q* u_arith${unit_sep}offset_q*} -to {u_arith${unit_sep}range_q* u_arith${unit_sep}offset_q*}}
  two_bin_decision {-through {u_arith${unit_sep}u_pair/*} -to {u_arith${unit_sep}range_q* u_arith${unit_sep}offset_q* u_arith${unit_sep}result_q*}}
  context_read {-from {u_core.u_ctx${unit_sep}u_active.*} -to {u_arith${unit_sep}u_ctx/*}}
  context_stage {-to {u_arith${unit_sep}u_ctx/*}}
  bypass_commit {-through {u_arith${unit_sep}u_bypass/*}}
}]
dict set paths slp_arith_dec {
  decision_loop {-from {range_q* offset_q*} -to {range_q* offset_q*}}
  two_bin_decision {-through {u_pair/*} -to {range_q* offset_q* result_q*}}
  context_stage {-to {u_ctx/*}}
  bypass_commit {-through {u_bypass/*}}
}

# instances that only wrap units; the area by unit reports the units inside them
set unit_wrappers {u_core}

# every macro of a build, as instance pattern and cell; nothing else may be one
# bus buffers are given as stream path, cell and column count, one macro per column;
# ? stands for each bracket of an index, which string match would read as a set
proc buffer_macros {buffers} {
  set list {}
  foreach {path cell columns} $buffers {
    for {set column 0} {$column < $columns} {incr column} {
      lappend list [list "*u_axi.$path.*g_column?$column?.*" $cell]
    }
  }
  return $list
}

set dec_buffers [buffer_macros {
  g_rd?1?.u_rd fakeregfile_32x46 3
  g_rd?2?.u_rd fakeregfile_128x64 2
}]
set enc_buffers [buffer_macros {
  g_rd?1?.u_rd fakeregfile_32x46 3
  g_rd?3?.u_rd fakeregfile_128x64 2
  u_wr_slice fakeregfile_32x46 3
}]

dict set macros slp_cabac_dec [list {u_core.u_nbr?* fakeram7_256x32} {*}$dec_buffers]
dict set macros slp_cabac_enc [list {u_core.u_nbr?* fakeram7_256x32} {*}$enc_buffers]
dict set macros slp_job $dec_buffers
dict set macros slp_nbr {{* fakeram7_256x32}}
