# synthesis of a top module with parameters $(1), given as name=value words; the rest of
# the command line is that of SYNTH_CMD
SYNTH_PARAM_CMD = SYNTH_PARAMETERS="$(1)" gatesyn tools/synth_params.tcl
