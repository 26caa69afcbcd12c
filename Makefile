BUILD ?= build
VARIANTS := dec enc
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F_dec := rtl/slp_cabac_dec.f
RTL_F_enc := rtl/slp_cabac_enc.f
TOP_dec := slp_cabac_dec
TOP_enc := slp_cabac_enc

UNIT_TESTS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

.PHONY: all ci lint elab test unit top synth coverage formal mutants model pnr clean

all: lint elab test

# the continuous-integration run
ci:
	$(MAKE) lint elab
	$(MAKE) -j$(JOBS) test
	$(MAKE) -j$(JOBS) formal
	$(MAKE) -j$(JOBS) coverage
	$(MAKE) mutants

# lint: Verilator -Wall and slang on each shipped build
lint: $(addprefix lint-,$(VARIANTS))

lint-%:
	verilator --lint-only -Wall lint/waivers.vlt -f $(RTL_F_$*) -f rtl/sim_models.f --top-module $(TOP_$*)
	slang --lint-only -f $(RTL_F_$*) -f rtl/sim_models.f --top $(TOP_$*)

# elab: synthesis reads each build and refuses latches, loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) --top $(TOP_$*) -f $(RTL_F_$*) > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

# test: unit tests, then top-level tests
test: model-check unit top-ci


# reference model self-test: model encoder against model decoder and the thesis tables
model-check:
	@mkdir -p $(BUILD)/model
	$(SIM_RUN) -f dv/model/files.f --top model_selftest +seed=1 +jobs=300 > $(BUILD)/model/run.log 2>&1 \
	  || { tail -20 $(BUILD)/model/run.log; echo "FAIL model-check"; exit 1; }
	@tail -1 $(BUILD)/model/run.log

unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(SIM_RUN) -f dv/unit/$*/files.f --top tb_$* > $(BUILD)/unit/$*/run.log 2>&1 \
	  && grep -q PASS $(BUILD)/unit/$*/run.log || { tail -40 $(BUILD)/unit/$*/run.log; echo "FAIL unit $*"; exit 1; }
	@echo "PASS unit $*"

-include dv/tb.mk
-include formal/formal.mk
-include dv/coverage.mk
-include syn/flow.mk

# top-level tests in the simulator; Verilator runs them under make coverage
top-ci: $(filter $(TB_BUILD)/sim-%,$(TB_RESULTS))
	@dv/tests/summary.sh $^

# mutants: the drawn one-line faults of every admitted unit, each on its own copy
MUTANT_UNITS := axi job port arith bits ctx avc hevc nbr

mutants:
	dv/mutants/run.sh dv/mutants/mutants.tsv "$(MUTANT_UNITS)" $(BUILD)/mutants

# equivalence proofs of mutants that no test can kill (about ten minutes each)
mutants-equiv:
	for proof in dv/mutants/equiv/*/prove.sh; do $$proof $(BUILD)/equiv/$$(basename $$(dirname $$proof)) || exit 1; done

clean:
	rm -rf $(BUILD)
