# layout, equivalence and gate-level simulation commands

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_256x32.lib \
  fakeregfile_32x46.lib \
  fakeregfile_128x64.lib)

# stock OpenROAD-flow-scripts with laypnr in place of openroad. The flow gets none
# of the caller's make options, because -k and a shared job server break its stages.
PNR_FLOW = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE) \
  NUM_CORES=$(PNR_CORES)
PNR_CORES ?= $(JOBS)

# A whole build is linked with its hierarchy, and laypnr keeps the ports of every module
# as synthesis wrote them (keep_modules.tcl): buffers, clock trees, ties and new logic stay
# on one side of a port, so that the routed module of each unit can be proved alone.
# PNR_KEEP_MODULES=1 of its notes changed nothing in the stock flow.
# pnr/module_pins.tcl notes the driver of every unit input after synthesis and, after each
# step that repairs logic and before the netlist is written, puts back an input left off it.
PNR_PIN_HOOK = $(CURDIR)/pnr/module_pins.tcl
PNR_HIER_ARGS = OPENROAD_HIERARCHICAL=1 PRE_FLOORPLAN_TCL=$(CURDIR)/tools/keep_modules.tcl \
  SKIP_REPAIR_TIE_FANOUT=1 \
  $(foreach step,POST_SYNTH POST_FLOORPLAN POST_GLOBAL_PLACE POST_RESIZE POST_CTS \
    POST_GLOBAL_ROUTE POST_DETAIL_ROUTE PRE_FINAL_REPORT,$(step)_TCL=$(PNR_PIN_HOOK))

# one OpenROAD script under the flow's variables
PNR_SCRIPT = $(PNR_FLOW) run RUN_SCRIPT=$(1)

# equivalence job in folder $(1) for top $(2): reference $(3), netlist $(4), hints $(5) if
# given, wall budget $(6) in s if given, one more job line $(7) if given
# eqcheck refuses inputs in its working folder, so they are copied one folder below
EQUIV_RUN = rm -rf $(1) && mkdir -p $(1)/in && \
  cp $(3) $(1)/in/reference.v && cp $(3).boxes $(1)/in/reference.v.boxes && \
  cp $(4) $(1)/in/netlist.v $(if $(5),&& cp -r $(5) $(1)/in/stages) && \
  { echo "input_paths:"; \
    echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
    echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
    echo "verilog_design1_top: '$(2)'"; \
    echo "verilog_design2_top: '$(2)'"; \
    echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(patsubst %,'%',$(ASAP7_SLOW_LIBS))))]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk_i']"; \
    echo "reset: {rst_ni: 0}"; \
    echo "reset_cycles: $(EQUIV_RESET_CYCLES)"; \
    $(if $(5),echo "hints: ['in/stages']";) \
    $(if $(7),echo "$(7)";) \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'equiv.log'"; \
    echo "threads: $(PNR_CORES)"; \
    echo "budget_wall_s: $(or $(6),$(EQUIV_BUDGET))"; } > $(1)/job.yaml && \
  cd $(1) && $(EQUIV_CMD) --config job.yaml > run.log 2>&1

# equivalence job in folder $(1) for top $(2) between two netlists of cells: the earlier
# netlist $(3) and the later one $(4), wall budget $(5) in s
EQUIV_GATES_RUN = rm -rf $(1) && mkdir -p $(1)/in && cp $(3) $(1)/in/golden.v && cp $(4) $(1)/in/netlist.v && \
  { echo "input_paths:"; \
    echo "  - ['in/golden.v']"; \
    echo "  - ['in/netlist.v']"; \
    echo "verilog_design1_top: '$(2)'"; \
    echo "verilog_design2_top: '$(2)'"; \
    echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(patsubst %,'%',$(ASAP7_SLOW_LIBS))))]"; \
    echo "mode: replace"; \
    echo "clock: ['clk_i']"; \
    echo "reset: {rst_ni: 0}"; \
    echo "reset_cycles: $(EQUIV_RESET_CYCLES)"; \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'equiv.log'"; \
    echo "threads: $(PNR_CORES)"; \
    echo "budget_wall_s: $(5)"; } > $(1)/job.yaml && \
  cd $(1) && $(EQUIV_CMD) --config job.yaml > run.log 2>&1

# The glue of a whole build holds the reset synchronizers, whose last stage clears other
# registers. The only ASAP7 register with a clear pin (DFFASRHQNx1) stores the complement,
# so it has no partner of the same polarity in the reference and eqcheck's control rule
# always reports a control hazard. The glue proof drops that rule.
EQUIV_GLUE_LINE = control_rule: off

# reference of top $(1) with parameters $(2) and black boxes $(3) from file list $(4), written
# to $(5), for a proof through the hierarchy; the macros are cells of their libraries
REF_RUN = gatesyn ref --top $(1) $(addprefix -G ,$(2)) $(addprefix --blackbox ,$(3)) \
  $(addprefix --lib ,$(filter %fakeram7_256x32.lib %fakeregfile_32x46.lib %fakeregfile_128x64.lib,$(ASAP7_SLOW_LIBS))) \
  -f $(4) -o $(5) --findings $(5).findings > $(5).log 2>&1

EQUIV_BUDGET ?= 3600
EQUIV_BUILD_BUDGET ?= 3600
EQUIV_RESET_CYCLES ?= 4
comma := ,
empty :=
space := $(empty) $(empty)

# gate-level simulation from unknown values: kit cell models without timing
GATE_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_SIM_RUN = $(SIM_RUN) -nospecify

# short results of a synthesis folder and of an equivalence folder
SYNTH_SUMMARY = grep -h "FLOW-040" $(1)/synth.log; grep -h "^cells\|^registers\|^area" $(1)/results.rpt
SYNTH_PATHS = grep -h "^path group\|^Endpoint" $(1)/named_paths.rpt || test ! -s $(1)/named_paths.rpt
EQUIV_SUMMARY = grep -h "Verdict\|^proof " $(1)/run.log
