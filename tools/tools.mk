# tool commands; the rest of the build names only these variables

SIM_VERSION := $(shell poppy --version 2>/dev/null | head -1)
SYNTH_VERSION := $(shell gatesyn --version 2>/dev/null | head -1)

# simulator: compile and run in one step, exit 1 on $error or a failed assertion
SIM_RUN = poppy sim
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# synthesis read check: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --rules chip --no-latches $(addprefix --ours ,$(shell cat rtl/sim_models.f))

# synthesis at the slow corner: top, file list, constraints, output folder
SYNTH_CMD = gatesyn tools/synth.tcl

# equivalence of a netlist with its RTL
EQUIV_CMD = eqcheck

# place and route under the stock flow
PNR_EXE = /usr/local/bin/laypnr

tools-check:
	@command -v poppy >/dev/null || { echo "missing simulator"; exit 1; }
	@command -v gatesyn >/dev/null || { echo "missing synthesis"; exit 1; }
