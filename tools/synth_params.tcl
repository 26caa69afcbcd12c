# synth.tcl with parameters of the top module, as name=value words in SYNTH_PARAMETERS
foreach parameter $::env(SYNTH_PARAMETERS) {
  read_rtl -parameter $parameter
}
source [file join [file dirname [info script]] synth.tcl]
