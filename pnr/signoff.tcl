# timing and wiring of one routed layout at the slow and fast corners
set results $::env(RESULTS_DIR)
set out $::env(SIGNOFF_DIR)
set corners {WC BC}

define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]

# one extraction serves both corners, because the kit has one set of wire rules
read_spef $results/6_final.spef

file mkdir $out
set fh [open $out/signoff.rpt w]
set failures 0

# a figure passes if it is a number on the right side of its limit
proc judge {fh name value compare limit} {
  upvar failures failures
  if {![string is double -strict $value]} {
    puts $fh [format "%-28s %12s  FAIL (no value)" $name $value]
    incr failures
  } elseif {($compare eq "min" && $value < $limit) || ($compare eq "max" && $value > $limit)} {
    puts $fh [format "%-28s %12.1f  FAIL (%s %s)" $name $value $compare $limit]
    incr failures
  } else {
    puts $fh [format "%-28s %12.1f  pass" $name $value]
  }
}

# slack at both corners
foreach corner $corners {
  judge $fh "setup wns $corner (ps)" [worst_slack -max -corner $corner] min 0
  judge $fh "setup tns $corner (ps)" [total_negative_slack -max -corner $corner] min 0
  judge $fh "hold wns $corner (ps)" [worst_slack -min -corner $corner] min 0
  judge $fh "hold tns $corner (ps)" [total_negative_slack -min -corner $corner] min 0
}

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
}
judge $fh "unrouted nets" $unrouted max 0

set drc_count 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  set drc_count ""
} else {
  set drc_fh [open $drc_file]
  foreach line [split [read $drc_fh] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} { incr drc_count }
  }
  close $drc_fh
}
judge $fh "router drc violations" $drc_count max 0

# cells without fill, decap and tap cells
set logic_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && ![string match "*WELLTAP" [$master getType]] &&
      ![string match "ENDCAP*" [$master getType]]} {
    incr logic_cells
  }
}
puts $fh "cells $logic_cells"
puts $fh "cells with fill and tap cells [llength [get_cells *]]"
puts $fh "failures $failures"
close $fh

foreach corner $corners {
  report_checks -path_delay max -corner $corner -group_path_count 5 > $out/setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 > $out/hold_$corner.rpt
}

# named paths of synthesis, at the slow corner
set paths [dict create]
set macros [dict create]
source [file dirname [info script]]/../syn/checks.tcl
set fh [open $out/named_paths.rpt w]
close $fh
if {[dict exists $paths $::env(DESIGN_NAME)]} {
  foreach {name spec} [dict get $paths $::env(DESIGN_NAME)] {
    set args {}
    foreach {option patterns} $spec {
      lappend args $option [get_cells $patterns]
    }
    set fh [open $out/named_paths.rpt a]
    puts $fh "path group $name"
    close $fh
    report_checks -corner WC -format end {*}$args >> $out/named_paths.rpt
  }
}

if {$failures > 0} {
  puts "sign-off: $failures checks failed, see $out/signoff.rpt"
  exit 1
}
puts "sign-off: every check passed"
