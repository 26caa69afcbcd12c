# the caller names the design and its netlist
export PLATFORM = asap7
export DESIGN_NAME ?= slp_cabac_dec
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))../syn/slp_cabac.sdc

# both timing corners, slow first so that repair works at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# neighbor line buffer macro and the register files of the bus buffers; the flow's
# macro placer places them
MACRO_CELLS = fakeram7_256x32 fakeregfile_32x46 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lef/$(cell).lef)
export ADDITIONAL_LIBS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(cell).lib)

# The macros have every signal pin on M4 along one edge. Cells keep 4 um off that edge, and
# a strip of 0.5 um along it is closed to M3, M5 and cells, so that the router leaves each pin
# on its own M4 track (see macro_pins.tcl).
export MACRO_PLACE_HALO = 4 4
export MACRO_PIN_STRIP = 0.5
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl
# the fakeram macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# the line buffer alone is smaller than its macro (8.4 um by 42 um), so its die is given
ifeq ($(DESIGN_NAME),slp_nbr)
export DIE_AREA = 0 0 64 64
export CORE_AREA = 2 2 62 62
else
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY_LB_ADDON = 0.10

# pins on every track, because small units have several hundred ports
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair hold past zero, because extraction after routing moves early paths by a few ps
export HOLD_SLACK_MARGIN = 10
