# hook before the floorplan of a hierarchical layout: no step may give a module new
# ports or move logic, buffers, ties or clock tree cells over a port
set_opt_config -keep_module_ports 1

# The floorplan step removes logic whose outputs nothing reads, across modules. An output
# of a unit that the build leaves unread would lose its driver, and with it logic in the
# units before it, so the unit's module would no longer equal its RTL. That logic stays.
proc eliminate_dead_logic {args} {
  puts "eliminate_dead_logic: skipped, so that every module keeps the outputs of its text"
}
