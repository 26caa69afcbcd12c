# Hook of a whole-build layout, after synthesis and after every step that repairs
# logic. A unit input that the unit never reads is a module pin with no cell behind
# it. When a repair rebuffers the net at such a pin, it moves the driver and the
# cells it reaches to a new net and leaves the unread pin on the old one, which then
# has no driver, so the routed glue is refused by its proof. The first call notes the
# driver of every unit input, and each later call puts an input that was left without
# a driver back on the net of its own driver. Cells and wires are not touched.

set module_pins_record $::env(RESULTS_DIR)/module_pins.txt

proc module_pins_insts {block} {
  set insts [dict create]
  foreach inst [$block getModInsts] {
    dict set insts [$inst getHierarchicalName] $inst
  }
  return $insts
}

# the driver of a module net: the parent's input port, a child's output pin or a cell output
proc module_pins_driver {net} {
  foreach port [$net getModBTerms] {
    if {[$port getIoType] eq "INPUT"} {
      return [list port [[$port getParent] getName] [$port getName]]
    }
  }
  foreach pin [$net getModITerms] {
    if {[[$pin getChildModBTerm] getIoType] eq "OUTPUT"} {
      return [list pin [[$pin getParent] getHierarchicalName] [$pin getName]]
    }
  }
  foreach term [$net getITerms] {
    if {[$term isOutputSignal]} {
      return [list cell [[$term getInst] getName] [[$term getMTerm] getName]]
    }
  }
  foreach term [$net getBTerms] {
    if {[$term getIoType] eq "INPUT"} {
      return [list top [$term getName] {}]
    }
  }
  return {}
}

proc module_pins_net_of {block insts driver} {
  lassign $driver kind owner name
  switch $kind {
    port {
      set module [$block findModule $owner]
      if {$module eq "NULL"} { return NULL }
      set port [$module findModBTerm $name]
      if {$port eq "NULL"} { return NULL }
      return [$port getModNet]
    }
    pin {
      if {![dict exists $insts $owner]} { return NULL }
      set pin [[dict get $insts $owner] findModITerm $name]
      if {$pin eq "NULL"} { return NULL }
      return [$pin getModNet]
    }
    cell {
      set inst [$block findInst $owner]
      if {$inst eq "NULL"} { return NULL }
      set term [$inst findITerm $name]
      if {$term eq "NULL"} { return NULL }
      return [$term getModNet]
    }
    top {
      set term [$block findBTerm $owner]
      if {$term eq "NULL"} { return NULL }
      return [$term getModNet]
    }
  }
  return NULL
}

proc module_pins_note {block file} {
  set fh [open $file w]
  set count 0
  foreach inst [$block getModInsts] {
    foreach pin [$inst getModITerms] {
      if {[[$pin getChildModBTerm] getIoType] ne "INPUT"} { continue }
      set net [$pin getModNet]
      if {$net eq "NULL" || $net eq ""} { continue }
      set driver [module_pins_driver $net]
      if {$driver eq {}} { continue }
      puts $fh [list [$inst getHierarchicalName] [$pin getName] {*}$driver]
      incr count
    }
  }
  close $fh
  puts "module_pins: noted the drivers of $count unit inputs"
}

# A unit output that nothing outside the unit reads (or no wire leaves) looks dead to the
# repair, which took the buffer before such an output out and left it undriven, and
# rebuilt the inverter before another so that it drove the complement. The net and its
# driver stay as synthesis wrote them.
proc module_pins_hold {block} {
  set count 0
  foreach inst [$block getModInsts] {
    foreach pin [$inst getModITerms] {
      if {[[$pin getChildModBTerm] getIoType] ne "OUTPUT"} { continue }
      set inner [$pin getChildModNet]
      if {$inner eq "NULL" || $inner eq ""} { continue }
      set net [$inner findRelatedNet]
      if {$net eq "NULL" || $net eq ""} { continue }
      if {[llength [$net getBTerms]] > 0} { continue }
      set read 0
      foreach term [$net getITerms] {
        if {![$term isOutputSignal] && ![$inst containsDbInst [$term getInst]]} {
          set read 1
          break
        }
      }
      if {$read} { continue }
      $net setDoNotTouch 1
      foreach term [$net getITerms] {
        if {[$term isOutputSignal]} {
          [$term getInst] setDoNotTouch 1
        }
      }
      incr count
    }
  }
  puts "module_pins: kept $count unit outputs that no other unit reads"
}

proc module_pins_mend {block file} {
  set insts [module_pins_insts $block]
  set fh [open $file]
  set lines [split [read $fh] "\n"]
  close $fh
  set mended 0
  set lost 0
  foreach line $lines {
    if {$line eq ""} { continue }
    lassign $line owner name kind driver_owner driver_name
    if {![dict exists $insts $owner]} { continue }
    set pin [[dict get $insts $owner] findModITerm $name]
    if {$pin eq "NULL"} { continue }
    set net [$pin getModNet]
    if {$net ne "NULL" && $net ne "" && [module_pins_driver $net] ne {}} { continue }
    set target [module_pins_net_of $block $insts [list $kind $driver_owner $driver_name]]
    if {$target eq "NULL" || $target eq ""} {
      puts "module_pins: $owner/$name has no driver and its driver $kind $driver_owner $driver_name is gone"
      incr lost
      continue
    }
    set flat [$target findRelatedNet]
    if {$flat eq "NULL" || $flat eq ""} {
      puts "module_pins: $owner/$name has no driver and the net of its driver has no wire"
      incr lost
      continue
    }
    if {![connect_pin [$flat getName] [$pin getHierarchicalName]]} {
      puts "module_pins: $owner/$name could not be put on [$flat getName]"
      incr lost
      continue
    }
    puts "module_pins: $owner/$name put back on [$flat getName]"
    incr mended
  }
  puts "module_pins: $mended unit inputs put back on their driver, $lost without one"
}

set module_pins_block [ord::get_db_block]
if {[file exists $module_pins_record]} {
  module_pins_mend $module_pins_block $module_pins_record
} else {
  module_pins_note $module_pins_block $module_pins_record
  module_pins_hold $module_pins_block
}
