# synthesis of one shipped build or one unit at the slow corner
# argv: top file_list sdc out_dir ?keep_modules? ?checks? ?mode? ?unit_modules?
lassign $argv top file_list sdc out_dir keep_modules checks mode unit_modules
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
set vt RVT
foreach pattern [list \
    asap7sc7p5t_AO_${vt}_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_${vt}_SS_nldm_220122.lib.gz \
    asap7sc7p5t_OA_${vt}_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz \
    fakeram7_256x32.lib \
    fakeregfile_32x46.lib \
    fakeregfile_128x64.lib] {
  read_liberty $lib_dir/$pattern
}
read_lef [list \
    $platform_dir/lef/asap7_tech_1x_201209.lef \
    $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef \
    $platform_dir/lef/fakeram7_256x32.lef \
    $platform_dir/lef/fakeregfile_32x46.lef \
    $platform_dir/lef/fakeregfile_128x64.lef]
flow_source $platform_dir/setRC.tcl

# cells that the layout platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# registers hold the value of the source, never its complement, so that the
# gate-level simulation shows the stored values of the RTL
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Mode units only counts cells by the unit that holds them. Every module is kept
# with logic optimised over its borders, which leaves the totals of the flat run,
# and no netlist is written.
if {$mode eq "units"} {
  set_keep_hierarchy -all -across
} else {
  # small combinational units stay modules so that the timing report can name them
  if {$keep_modules ne ""} {
    set_keep_hierarchy -in_place {*}$keep_modules
  }
  # The units of a whole build keep the ports of their text and nothing passes their
  # borders, so that the routed netlist can be proved unit by unit. -in_place drops
  # inputs that a build never reads, such as nbr_i of the encoder's H.264 walk.
  if {$unit_modules ne ""} {
    set_keep_hierarchy -ports {*}$unit_modules
  }
}

set sources {}
set incdirs {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line]} { continue }
  if {[string match "+incdir+*" $line]} {
    lappend incdirs [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $fh

set include_args {}
foreach dir $incdirs { lappend include_args -include $dir }
set param_args {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach param $::env(SYNTH_PARAMS) { lappend param_args -parameter $param }
}
# A unit of a whole build may come as the netlist of its own synthesis (SYN_PRESYNTH,
# words of module, instance and netlist). Its cells stay as they are, so that the
# stages of that synthesis guide the proof of the unit in the build.
set presynth_insts {}
if {[info exists ::env(SYN_PRESYNTH)]} {
  foreach {module inst netlist} $::env(SYN_PRESYNTH) {
    set sources [lsearch -all -inline -not -glob $sources "*/$module.sv"]
    lappend sources $netlist
    lappend presynth_insts $inst
  }
}
read_rtl -top $top {*}$param_args {*}$include_args $sources
read_sdc $sdc
foreach inst $presynth_insts {
  set_dont_touch [get_cells $inst]
}
file mkdir $out_dir

# Mode hints writes only the inner stages, which guide the proof of a unit of a whole
# build against its RTL; the stages of the whole build are one flat module.
if {$mode eq "hints"} {
  synthesize -effort 2 -stages $out_dir/stages
  write_netlist $out_dir/$top.v
  # the netlist stands in for the unit's text in a whole build, whose instance names
  # the parameters of the text
  if {[info exists ::env(SYNTH_PARAMS)] && $::env(SYNTH_PARAMS) ne ""} {
    set fh [open $out_dir/$top.v]
    set text [read $fh]
    close $fh
    set start [string first "module $top\(" $text]
    set end [expr {[string first ");" $text $start] + 2}]
    set declarations ""
    foreach param $::env(SYNTH_PARAMS) {
      lassign [split $param =] name value
      append declarations "\n  parameter $name = $value;"
    }
    set fh [open $out_dir/$top.v w]
    puts -nonewline $fh "[string range $text 0 [expr {$end - 1}]]$declarations[string range $text $end end]"
    close $fh
  }
  exit 0
}

if {$mode eq "units"} {
  synthesize -effort 2
  set unit_wrappers {}
  if {$checks ne ""} {
    source $checks
  }
  source [file dirname [info script]]/units.tcl
  write_unit_report $out_dir/units.rpt $unit_wrappers
  exit 0
}
synthesize -effort 2 -stages $out_dir/stages

report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 20 -group_path_count 20 > $out_dir/timing.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_check_types > $out_dir/limits.rpt
report_memories > $out_dir/memories.rpt

set paths [dict create]
set macros [dict create]
if {$checks ne ""} {
  source $checks
}

# macros found against those expected
set found {}
foreach cell [get_cells -quiet -filter {ref_name =~ fake*} *] {
  lappend found [list [get_full_name $cell] [get_property $cell ref_name]]
}
set expected {}
if {[dict exists $macros $top]} {
  set expected [dict get $macros $top]
}
set macro_errors 0
set fh [open $out_dir/macros.rpt w]
foreach macro $found {
  puts $fh "macro [join $macro { }]"
}
if {[llength $found] != [llength $expected]} {
  puts $fh "error: [llength $found] macros, [llength $expected] expected"
  incr macro_errors
}
foreach want $expected {
  lassign $want pattern ref
  set hits 0
  foreach macro $found {
    if {[string match $pattern [lindex $macro 0]] && [lindex $macro 1] eq $ref} { incr hits }
  }
  if {$hits != 1} {
    puts $fh "error: $hits macros match $pattern ($ref), 1 expected"
    incr macro_errors
  }
}
# no flop array may pass the macro limit of the flow
set mem_fh [open $out_dir/memories.rpt]
foreach line [split [read $mem_fh] "\n"] {
  if {[regexp {^(\S+ \S+): .* = (\d+) bits} $line -> array bits] && $bits > 4096} {
    puts $fh "error: $array holds $bits bits in flops"
    incr macro_errors
  }
}
close $mem_fh
puts $fh "macro check: [expr {$macro_errors ? {fail} : {pass}}]"
close $fh

# named paths
set fh [open $out_dir/named_paths.rpt w]
close $fh
if {[dict exists $paths $top]} {
  foreach {name spec} [dict get $paths $top] {
    set args {}
    foreach {option patterns} $spec {
      lappend args $option [get_cells $patterns]
    }
    set fh [open $out_dir/named_paths.rpt a]
    puts $fh "path group $name"
    close $fh
    report_checks -path_count 3 {*}$args >> $out_dir/named_paths.rpt
  }
}

# worst path into each instance below the top
set units [dict create]
foreach cell [get_cells *] {
  if {[regexp {^(u_[^./]+)[./]} [get_full_name $cell] -> unit]} {
    dict set units $unit 1
  }
}
set fh [open $out_dir/unit_paths.rpt w]
close $fh
foreach unit [lsort [dict keys $units]] {
  set fh [open $out_dir/unit_paths.rpt a]
  puts $fh "unit $unit"
  close $fh
  report_checks -path_count 1 -to [get_cells -quiet [list $unit.* $unit/*]] >> $out_dir/unit_paths.rpt
}

write_netlist $out_dir/$top.v
file mkdir $out_dir/ref
write_reference $out_dir/ref/$top.ref.v -findings $out_dir/ref/findings.txt

if {$macro_errors} {
  puts stderr "macro placement differs from $checks, see $out_dir/macros.rpt"
  exit 1
}
