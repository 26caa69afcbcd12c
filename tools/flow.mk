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

# one OpenROAD script under the flow's variables
PNR_SCRIPT = $(PNR_FLOW) run RUN_SCRIPT=$(1)

# equivalence job in folder $(1) for top $(2): reference $(3), netlist $(4), hints $(5),
# wall budget $(6) in s if given
# eqcheck refuses inputs in its working folder, so they are copied one folder below
EQUIV_RUN = rm -rf $(1) && mkdir -p $(1)/in && \
  cp $(3) $(1)/in/reference.v && cp $(3).boxes $(1)/in/reference.v.boxes && \
  cp $(4) $(1)/in/netlist.v && cp -r $(5) $(1)/in/stages && \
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
    echo "hints: ['in/stages']"; \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'equiv.log'"; \
    echo "threads: $(PNR_CORES)"; \
    echo "budget_wall_s: $(or $(6),$(EQUIV_BUDGET))"; } > $(1)/job.yaml && \
  cd $(1) && $(EQUIV_CMD) --config job.yaml > run.log 2>&1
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
EQUIV_SUMMARY = grep -h "Verdict" $(1)/run.log
