-include tools/flow.mk

SYN_SDC := syn/slp_cabac.sdc
SYN_CHECKS := syn/checks.tcl

# arithmetic submodules kept in place, so the timing report can name their paths
SYN_KEEP_dec := slp_arith_bypass_dec slp_arith_pair_dec slp_arith_ctx_dec
SYN_KEEP_slp_arith_dec := $(SYN_KEEP_dec)

# units laid out alone besides the whole builds; shared units once
PNR_UNITS_common := slp_job slp_err slp_ctx slp_nbr
PNR_UNITS_dec := slp_bits_dec slp_arith_dec slp_port_dec slp_avc_dec slp_hevc_dec
PNR_UNITS_enc := slp_bits_enc slp_arith_enc slp_port_enc slp_avc_enc slp_hevc_enc

PNR_UNITS := $(PNR_UNITS_common) $(PNR_UNITS_dec) $(PNR_UNITS_enc)

# a unit takes the decoder list if that list holds its file
unit_list = $(if $(shell grep -l '/$(1)\.sv$$' $(RTL_F_dec)),$(RTL_F_dec),$(if $(shell grep -l '/$(1)\.sv$$' $(RTL_F_enc)),$(RTL_F_enc),$(RTL_F_rdo)))

.PHONY: synth synth-unit pnr gate-sim

# synthesis of one build, or of one unit with UNIT=name
synth: $(addprefix synth-,$(VARIANTS))

synth-%:
	@mkdir -p $(BUILD)/synth/$*
	SYNTH_THREADS=$(JOBS) $(SYNTH_CMD) $(TOP_$*) $(RTL_F_$*) $(SYN_SDC) $(BUILD)/synth/$* \
	  "$(SYN_KEEP_$*)" $(SYN_CHECKS) > $(BUILD)/synth/$*/synth.log 2>&1 \
	  || { tail -30 $(BUILD)/synth/$*/synth.log; echo "FAIL synth $*"; exit 1; }
	@$(call SYNTH_SUMMARY,$(BUILD)/synth/$*)
	@cat $(BUILD)/synth/$*/macros.rpt
	@$(call SYNTH_PATHS,$(BUILD)/synth/$*)
	SYNTH_THREADS=$(JOBS) $(SYNTH_CMD) $(TOP_$*) $(RTL_F_$*) $(SYN_SDC) $(BUILD)/synth/$*/units \
	  "" $(SYN_CHECKS) units > $(BUILD)/synth/$*/units.log 2>&1 \
	  || { tail -30 $(BUILD)/synth/$*/units.log; echo "FAIL synth $*: area by unit"; exit 1; }
	@cat $(BUILD)/synth/$*/units/units.rpt

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=module"; exit 1; }
	@mkdir -p $(BUILD)/synth/unit/$(UNIT)
	SYNTH_THREADS=$(JOBS) $(SYNTH_CMD) $(UNIT) $(call unit_list,$(UNIT)) $(SYN_SDC) \
	  $(BUILD)/synth/unit/$(UNIT) "$(SYN_KEEP_$(UNIT))" $(SYN_CHECKS) \
	  > $(BUILD)/synth/unit/$(UNIT)/synth.log 2>&1 \
	  || { tail -30 $(BUILD)/synth/unit/$(UNIT)/synth.log; echo "FAIL synth $(UNIT)"; exit 1; }
	@$(call SYNTH_SUMMARY,$(BUILD)/synth/unit/$(UNIT))

# Each whole build and each unit is laid out, timed at both corners and proved equal to
# its RTL. make pnr runs PNR_JOBS of them side by side on PNR_JOB_CORES threads each,
# the builds first because they take longest, and goes on past a failed one, so that
# every layout ends with a verdict; it fails if any did.
PNR_BUILDS := $(VARIANTS)
PNR_JOBS ?= 3
PNR_JOB_CORES ?= 3

pnr:
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) PNR_CORES=$(PNR_JOB_CORES) \
	  $(addprefix pnr-build-,$(PNR_BUILDS)) $(addprefix pnr-,$(PNR_UNITS)); status=$$?; \
	for layout in $(addprefix build_,$(PNR_BUILDS)) $(PNR_UNITS); do \
	  head -1 $(BUILD)/pnr/$$layout/summary.txt 2>/dev/null || echo "pnr $$layout: fail (no verdict)"; \
	done; exit $$status

# verdict of folder $(1) for target $(2): sign-off and proof must both have passed
define pnr_verdict
signoff=$$(cat $(1)/signoff.status); equiv=$$(cat $(1)/equiv.status); \
  if [ "$$signoff" = 0 ] && [ "$$equiv" = 0 ]; then verdict=pass; else verdict=fail; fi; \
  { echo "$(2): $$verdict (sign-off exit $$signoff, equivalence exit $$equiv, wall time $$(( $$(date +%s) - $$(cat $(1)/start) )) s)"; \
    $(call SYNTH_SUMMARY,$(1)/synth); cat $(1)/signoff/signoff.rpt; \
    $(call EQUIV_SUMMARY,$(1)/equiv) || echo "equivalence: no verdict in the log"; } \
  > $(1)/summary.txt; \
  head -1 $(1)/summary.txt; tail -1 $(1)/summary.txt; \
  test $$verdict = pass
endef

pnr-%:
	rm -rf $(BUILD)/pnr/$*
	@mkdir -p $(BUILD)/pnr/$*/synth
	@date +%s > $(BUILD)/pnr/$*/start
	SYNTH_THREADS=$(PNR_CORES) $(SYNTH_CMD) $* $(call unit_list,$*) $(SYN_SDC) $(BUILD)/pnr/$*/synth \
	  "$(SYN_KEEP_$*)" $(SYN_CHECKS) > $(BUILD)/pnr/$*/synth/synth.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/synth/synth.log; echo "FAIL pnr $*: synthesis"; exit 1; }
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(abspath $(BUILD)/pnr/$*/flow) \
	  DESIGN_NAME=$* PNR_NETLIST=$(abspath $(BUILD)/pnr/$*/synth/$*.v) finish \
	  > $(BUILD)/pnr/$*/layout.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/layout.log; echo "FAIL pnr $*: layout"; exit 1; }
	$(call PNR_SCRIPT,$(CURDIR)/pnr/signoff.tcl) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	  WORK_HOME=$(abspath $(BUILD)/pnr/$*/flow) DESIGN_NAME=$* \
	  PNR_NETLIST=$(abspath $(BUILD)/pnr/$*/synth/$*.v) SIGNOFF_DIR=$(abspath $(BUILD)/pnr/$*/signoff) \
	  > $(BUILD)/pnr/$*/signoff.log 2>&1; echo $$? > $(BUILD)/pnr/$*/signoff.status
	@cat $(BUILD)/pnr/$*/signoff/signoff.rpt
	@$(MAKE) --no-print-directory pnr-equiv-$*

# The proof of a routed unit runs whatever its timing gave, so that every unit
# ends with an answer. The unit passes only if both passed.
pnr-equiv-%:
	@test -f $(BUILD)/pnr/$*/signoff.status || { echo "FAIL pnr $*: no layout, run make pnr-$*"; exit 1; }
	@$(call EQUIV_RUN,$(abspath $(BUILD)/pnr/$*/equiv),$*,$(abspath $(BUILD)/pnr/$*/synth/ref/$*.ref.v),$(abspath $(BUILD)/pnr/$*/flow/results/asap7/$*/base/6_final.v),$(abspath $(BUILD)/pnr/$*/synth/stages)); \
	  echo $$? > $(abspath $(BUILD)/pnr/$*/equiv.status)
	@$(call pnr_verdict,$(BUILD)/pnr/$*,pnr $*)

# A whole build keeps its units as modules through synthesis and layout, so that the
# routed netlist is proved unit by unit and its glue with the units as boxes. It is
# laid out and timed at both corners, for the paths between units.
BUILD_UNITS_dec := $(PNR_UNITS_common) $(PNR_UNITS_dec)
BUILD_UNITS_enc := $(PNR_UNITS_common) $(PNR_UNITS_enc)
BUILD_PARAMS_slp_job_dec := Encoder=0
BUILD_PARAMS_slp_job_enc := Encoder=1

# Units that enter a build as the netlist of their own synthesis, with the instance that
# holds them. slp_job as the build's synthesis shapes it had no proof against its RTL
# within an hour in either build. Its own netlist, with the stages of that synthesis as
# hints, was proved in under a minute. Its ports are then synthesized against the port
# delays of the constraints, and the whole-build layout times the paths between units.
BUILD_PRESYNTH_dec := slp_job
BUILD_PRESYNTH_enc := slp_job
BUILD_INST_slp_job := u_core.u_job

pnr-build-%:
	rm -rf $(BUILD)/pnr/build_$*
	@mkdir -p $(BUILD)/pnr/build_$*/synth
	@date +%s > $(BUILD)/pnr/build_$*/start
	@$(foreach unit,$(BUILD_PRESYNTH_$*),\
	  SYNTH_PARAMS="$(BUILD_PARAMS_$(unit)_$*)" SYNTH_THREADS=$(PNR_CORES) $(SYNTH_CMD) $(unit) $(RTL_F_$*) \
	    $(SYN_SDC) $(BUILD)/pnr/build_$*/presynth/$(unit) "$(SYN_KEEP_$(unit))" "" hints \
	    > $(BUILD)/pnr/build_$*/synth/$(unit).log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/build_$*/synth/$(unit).log; echo "FAIL pnr-build $*: synthesis of $(unit)"; exit 1; };)
	SYN_PRESYNTH="$(foreach unit,$(BUILD_PRESYNTH_$*),$(unit) $(BUILD_INST_$(unit)) $(abspath $(BUILD)/pnr/build_$*/presynth/$(unit)/$(unit).v))" \
	SYN_UNITS_KEPT=1 SYNTH_THREADS=$(PNR_CORES) $(SYNTH_CMD) $(TOP_$*) $(RTL_F_$*) $(SYN_SDC) \
	  $(BUILD)/pnr/build_$*/synth "$(SYN_KEEP_$*)" $(SYN_CHECKS) "" "$(BUILD_UNITS_$*)" \
	  > $(BUILD)/pnr/build_$*/synth/synth.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/build_$*/synth/synth.log; echo "FAIL pnr-build $*: synthesis"; exit 1; }
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(abspath $(BUILD)/pnr/build_$*/flow) \
	  DESIGN_NAME=$(TOP_$*) PNR_NETLIST=$(abspath $(BUILD)/pnr/build_$*/synth/$(TOP_$*).v) \
	  $(PNR_HIER_ARGS) finish > $(BUILD)/pnr/build_$*/layout.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/build_$*/layout.log; echo "FAIL pnr-build $*: layout"; exit 1; }
	SYN_UNITS_KEPT=1 $(call PNR_SCRIPT,$(CURDIR)/pnr/signoff.tcl) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	  WORK_HOME=$(abspath $(BUILD)/pnr/build_$*/flow) DESIGN_NAME=$(TOP_$*) \
	  PNR_NETLIST=$(abspath $(BUILD)/pnr/build_$*/synth/$(TOP_$*).v) $(PNR_HIER_ARGS) \
	  SIGNOFF_DIR=$(abspath $(BUILD)/pnr/build_$*/signoff) > $(BUILD)/pnr/build_$*/signoff.log 2>&1; \
	  echo $$? > $(BUILD)/pnr/build_$*/signoff.status
	@cat $(BUILD)/pnr/build_$*/signoff/signoff.rpt
	@$(MAKE) --no-print-directory pnr-build-equiv-$*

# The routed netlist of a whole build is proved through its hierarchy. The module of each
# unit in the synthesized netlist is proved against the unit's RTL, and the same module
# of the routed netlist against the synthesized one. The first proof takes the stages of
# a synthesis of the unit alone as hints, and only if it fails within EQUIV_HINT_BUDGET
# does it run again without them; rtl_hints.log keeps the first log then. The units are
# proved side by side, each on PNR_CORES threads. The top and slp_core are proved against their RTL with the units
# as boxes. The build passes only if every one of these proofs passes.
EQUIV_HINT_BUDGET ?= 600
BUILD_PROOFS = $(foreach unit,$(BUILD_UNITS_$(1)),$(unit)/rtl $(unit)/layout) glue

# the netlist $(1) without the modules of units $(2), which stay instances of boxes
define strip_units
awk -v units="$(2)" 'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) box[list[i]] = 1 } \
  /^module / { name = $$2; sub(/\(.*/, "", name); skip = (name in box) } \
  !skip { print } /^endmodule/ { skip = 0 }' $(1)
endef

# one proof of folder $(1), run by command $(2); its exit status goes beside its log
define build_proof
( $(2) ); echo $$? > $(1)/status; echo "proof $(1): exit $$(cat $(1)/status)"
endef

pnr-build-equiv-%:
	@test -f $(BUILD)/pnr/build_$*/signoff.status || { echo "FAIL pnr-build $*: no layout, run make pnr-build-$*"; exit 1; }
	@rm -rf $(BUILD)/pnr/build_$*/equiv $(BUILD)/pnr/build_$*/refs $(BUILD)/pnr/build_$*/hints
	@mkdir -p $(BUILD)/pnr/build_$*/equiv $(BUILD)/pnr/build_$*/refs
	@$(foreach unit,$(BUILD_UNITS_$*),$(call REF_RUN,$(unit),$(BUILD_PARAMS_$(unit)_$*),,$(RTL_F_$*),$(abspath $(BUILD)/pnr/build_$*/refs/$(unit).ref.v)) \
	  || { echo "FAIL pnr-build $*: reference of $(unit)"; exit 1; };)
	@$(call REF_RUN,$(TOP_$*),,$(BUILD_UNITS_$*),$(RTL_F_$*),$(abspath $(BUILD)/pnr/build_$*/refs/glue.ref.v)) \
	  || { echo "FAIL pnr-build $*: reference of the glue"; exit 1; }
	@$(call strip_units,$(BUILD)/pnr/build_$*/flow/results/asap7/$(TOP_$*)/base/6_final.v,$(BUILD_UNITS_$*)) \
	  > $(BUILD)/pnr/build_$*/refs/glue.v
	@$(foreach unit,$(BUILD_UNITS_$*),\
	  { SYNTH_PARAMS="$(BUILD_PARAMS_$(unit)_$*)" SYNTH_THREADS=$(PNR_CORES) $(SYNTH_CMD) $(unit) $(RTL_F_$*) \
	    $(SYN_SDC) $(BUILD)/pnr/build_$*/hints/$(unit) "$(SYN_KEEP_$(unit))" "" hints \
	    > $(BUILD)/pnr/build_$*/refs/$(unit).hints.log 2>&1; \
	  $(call build_proof,$(abspath $(BUILD)/pnr/build_$*/equiv/$(unit)/rtl),{ $(call EQUIV_RUN,$(abspath $(BUILD)/pnr/build_$*/equiv/$(unit)/rtl),$(unit),$(abspath $(BUILD)/pnr/build_$*/refs/$(unit).ref.v),$(abspath $(BUILD)/pnr/build_$*/synth/$(TOP_$*).v),$(abspath $(BUILD)/pnr/build_$*/hints/$(unit)/stages),$(EQUIV_HINT_BUDGET)); } \
	    || { cp $(BUILD)/pnr/build_$*/equiv/$(unit)/rtl/run.log $(BUILD)/pnr/build_$*/equiv/$(unit)/rtl_hints.log; \
	    $(call EQUIV_RUN,$(abspath $(BUILD)/pnr/build_$*/equiv/$(unit)/rtl),$(unit),$(abspath $(BUILD)/pnr/build_$*/refs/$(unit).ref.v),$(abspath $(BUILD)/pnr/build_$*/synth/$(TOP_$*).v),,$(EQUIV_BUDGET)); }); \
	  $(call build_proof,$(abspath $(BUILD)/pnr/build_$*/equiv/$(unit)/layout),$(call EQUIV_GATES_RUN,$(abspath $(BUILD)/pnr/build_$*/equiv/$(unit)/layout),$(unit),$(abspath $(BUILD)/pnr/build_$*/synth/$(TOP_$*).v),$(abspath $(BUILD)/pnr/build_$*/flow/results/asap7/$(TOP_$*)/base/6_final.v),$(EQUIV_BUDGET))); } &) \
	  wait
	@$(call build_proof,$(abspath $(BUILD)/pnr/build_$*/equiv/glue),$(call EQUIV_RUN,$(abspath $(BUILD)/pnr/build_$*/equiv/glue),$(TOP_$*),$(abspath $(BUILD)/pnr/build_$*/refs/glue.ref.v),$(abspath $(BUILD)/pnr/build_$*/refs/glue.v),,$(EQUIV_BUILD_BUDGET),$(EQUIV_GLUE_LINE)))
	@failed=0; for proof in $(call BUILD_PROOFS,$*); do \
	  status=$$(cat $(BUILD)/pnr/build_$*/equiv/$$proof/status 2>/dev/null || echo missing); \
	  verdict=$$(grep -h "Verdict" $(BUILD)/pnr/build_$*/equiv/$$proof/run.log 2>/dev/null | tail -1); \
	  echo "proof $$proof: exit $$status: $${verdict:-no verdict in the log}"; \
	  test "$$status" = 0 || failed=1; \
	done > $(BUILD)/pnr/build_$*/equiv/run.log; echo $$failed > $(BUILD)/pnr/build_$*/equiv.status
	@$(call pnr_verdict,$(BUILD)/pnr/build_$*,pnr-build $*)

# The synthesized netlist of each build runs the smoke test and a random job mix of
# each standard from unknown register values. SLP_GATES leaves out the testbench
# probes into the RTL hierarchy and checks that the control outputs stay known.
GATE_RUNS := smoke random_avc random_hevc
GATE_TEST_smoke := smoke
GATE_TEST_random_avc := random
GATE_TEST_random_hevc := random
GATE_ARGS_random_avc := +STD=avc
GATE_ARGS_random_hevc := +STD=hevc
GATE_RESULTS := $(foreach v,$(VARIANTS),$(addprefix $(BUILD)/gate_sim/$(v)/,$(addsuffix .res,$(GATE_RUNS))))
.SECONDARY: $(GATE_RESULTS)

gate-sim: $(addprefix gate-sim-,$(VARIANTS))
	@dv/tests/summary.sh $(GATE_RESULTS)

gate-sim-%: synth-%
	@rm -f $(BUILD)/gate_sim/$*/*.res
	@$(MAKE) --no-print-directory gate-runs-$*

gate-runs-%: $(foreach r,$(GATE_RUNS),$(BUILD)/gate_sim/%/$(r).res)
	@cat $^

# a run passes on its PASS line and a clean exit, like a top-level test
define gate_sim_rules
$(BUILD)/gate_sim/$(1)/%.res:
	@test -n "$$(TB_FILES)" || { echo "FAIL gate-sim $(1): no testbench list from dv/tb.mk"; exit 1; }
	@test -f $(BUILD)/synth/$(1)/$$(TOP_$(1)).v || { echo "FAIL gate-sim $(1): no netlist, run make synth"; exit 1; }
	@mkdir -p $$(dir $$@)
	@( timeout $$(TB_TIME_LIMIT) $$(GATE_SIM_RUN) $$(TB_DEFINE_$(1)) +define+SLP_GATES $$(TB_INCS) \
	  $$(filter %_pkg.sv,$$(shell cat $$(RTL_F_$(1)))) $(BUILD)/synth/$(1)/$$(TOP_$(1)).v \
	  $$(GATE_CELL_MODELS) -f rtl/sim_models.f $$(TB_FILES) $$(TB_BINDS_$(1)) $$(TB_C) --top tb_top \
	  +TEST=$$(GATE_TEST_$$*) +SEED=$$(TB_SEED) $$(GATE_ARGS_$$*); echo "exit status $$$$?" ) \
	  > $$(@:.res=.log) 2>&1; \
	  if grep -qx "PASS $$(GATE_TEST_$$*)" $$(@:.res=.log) && grep -qx 'exit status 0' $$(@:.res=.log); then \
	    echo "PASS $$*" > $$@; \
	  else \
	    line=$$$$(grep -E '^FAIL ' $$(@:.res=.log) | tail -1); \
	    echo "FAIL $$*: $$$${line:-no result, crashed or timed out} [netlist $(1)]" > $$@; \
	  fi; cat $$@
endef

$(foreach v,$(VARIANTS),$(eval $(call gate_sim_rules,$(v))))
