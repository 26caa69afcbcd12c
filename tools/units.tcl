# cells, registers, macros and area of each instance below the top

# the unit of a cell: its first instance, or the second below a wrapper
proc unit_of {name wrappers} {
  set parts [split $name "./"]
  if {[llength $parts] <= 1} { return "(top)" }
  set first [lindex $parts 0]
  if {$first in $wrappers} {
    if {[llength $parts] <= 2} { return "$first/(top)" }
    return "$first/[lindex $parts 1]"
  }
  return $first
}

proc write_unit_report {file {wrappers {}}} {
  set registers [dict create]
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] 1
  }
  set cells [get_cells *]

  set units [dict create]
  set total [dict create cells 0 registers 0 macros 0 area 0.0]
  foreach cell $cells {
    set name [get_full_name $cell]
    set unit [unit_of $name $wrappers]
    if {![dict exists $units $unit]} {
      dict set units $unit [dict create cells 0 registers 0 macros 0 area 0.0]
    }
    set figures [dict get $units $unit]
    set area [get_property $cell area]
    dict incr figures cells
    dict set figures area [expr {[dict get $figures area] + $area}]
    dict set total area [expr {[dict get $total area] + $area}]
    dict incr total cells
    if {[dict exists $registers $name]} {
      dict incr figures registers
      dict incr total registers
    }
    if {[get_property $cell is_macro]} {
      dict incr figures macros
      dict incr total macros
    }
    dict set units $unit $figures
  }

  set fh [open $file w]
  puts $fh [format "%-24s %9s %9s %6s %12s" unit cells registers macros area_um2]
  foreach unit [lsort [dict keys $units]] {
    set figures [dict get $units $unit]
    puts $fh [format "%-24s %9d %9d %6d %12.1f" $unit [dict get $figures cells] \
        [dict get $figures registers] [dict get $figures macros] [dict get $figures area]]
  }
  puts $fh [format "%-24s %9d %9d %6d %12.1f" total [dict get $total cells] \
      [dict get $total registers] [dict get $total macros] [dict get $total area]]
  close $fh
}
