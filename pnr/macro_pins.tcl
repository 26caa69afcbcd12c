# Every signal pin of the fake macros is a 24 nm M4 stub on one edge, two or three tracks apart,
# next to wide M4 power straps inside the macro. Where an M5 track crosses the pin column the
# router can drop a via onto the pin, and its M4 enclosure then reaches the strap. Or it steps
# down to M3 right at the edge, where the vias of neighboring pins collide. A strip along the
# pin edge is therefore closed to M3, M5 and cells, so that each pin leaves on its own M4
# track and changes layer only past the strip.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set depth [ord::microns_to_dbu $::env(MACRO_PIN_STRIP)]
set overlap [ord::microns_to_dbu 0.1]
set die [$block getDieArea]
set strips 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} { continue }
  set box [$inst getBBox]

  # pin column of the signal pins
  set pins {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} { continue }
    set pin [$iterm getBBox]
    if {$pin eq "NULL" || [$pin dx] == 0} { continue }
    lappend pins [list [$pin xMin] [$pin yMin] [$pin xMax] [$pin yMax]]
  }
  if {$pins eq {}} { continue }
  set x_min [tcl::mathfunc::min {*}[lmap pin $pins { lindex $pin 0 }]]
  set y_min [tcl::mathfunc::min {*}[lmap pin $pins { lindex $pin 1 }]]
  set x_max [tcl::mathfunc::max {*}[lmap pin $pins { lindex $pin 2 }]]
  set y_max [tcl::mathfunc::max {*}[lmap pin $pins { lindex $pin 3 }]]

  # the strip reaches past the column into the core, on the side the pins face
  if {$x_min == [$box xMin] && $x_max < [$box xMax]} {
    set strip [list [expr {$x_min - $depth}] $y_min [expr {$x_max + $overlap}] $y_max]
  } elseif {$x_max == [$box xMax] && $x_min > [$box xMin]} {
    set strip [list [expr {$x_min - $overlap}] $y_min [expr {$x_max + $depth}] $y_max]
  } elseif {$y_min == [$box yMin] && $y_max < [$box yMax]} {
    set strip [list $x_min [expr {$y_min - $depth}] $x_max [expr {$y_max + $overlap}]]
  } elseif {$y_max == [$box yMax] && $y_min > [$box yMin]} {
    set strip [list $x_min [expr {$y_min - $overlap}] $x_max [expr {$y_max + $depth}]]
  } else {
    utl::error FLW 1 "pins of [$inst getName] are not on one edge"
  }
  lassign $strip x1 y1 x2 y2
  set x1 [expr {max($x1, [$die xMin])}]
  set y1 [expr {max($y1, [$die yMin])}]
  set x2 [expr {min($x2, [$die xMax])}]
  set y2 [expr {min($y2, [$die yMax])}]

  foreach layer {M3 M5} {
    odb::dbObstruction_create $block [$tech findLayer $layer] $x1 $y1 $x2 $y2
  }
  odb::dbBlockage_create $block $x1 $y1 $x2 $y2
  incr strips
}
puts "macro pin strips: $strips"
