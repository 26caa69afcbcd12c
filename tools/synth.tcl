# synthesis of one shipped build at the slow corner
# argv: top file_list sdc out_dir
lassign $argv top file_list sdc out_dir
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set vt RVT
foreach pattern [list \
    asap7sc7p5t_AO_${vt}_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_${vt}_SS_nldm_220122.lib.gz \
    asap7sc7p5t_OA_${vt}_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_${vt}_SS_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_${vt}_SS_nldm_211120.lib.gz \
    fakeram7_256x32.lib] {
  read_liberty $lib_dir/$pattern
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
read_rtl -top $top {*}$include_args $sources
read_sdc $sdc
synthesize -effort 2
file mkdir $out_dir
report_checks -path_count 20 -group_path_count 20 > $out_dir/timing.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
write_netlist $out_dir/$top.v
