BUILD ?= build
VARIANTS := dec enc
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F_dec := rtl/slp_cabac_dec.f
RTL_F_enc := rtl/slp_cabac_enc.f
TOP_dec := slp_cabac_dec
TOP_enc := slp_cabac_enc
RTL_F_rdo := rtl/slp_rdo.f
TOP_rdo := slp_rdo

UNIT_TESTS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

BUILD_TMP_FORMAT = $(BUILD)/format.sv

.PHONY: all ci lint lint-format format elab test unit top synth coverage formal mutants model pnr clean

all: lint elab test

# the continuous-integration run
ci:
	$(MAKE) lint elab
	$(MAKE) -j$(JOBS) test
	$(MAKE) -j$(JOBS) formal
	$(MAKE) -j$(JOBS) coverage
	$(MAKE) mutants

# lint: Verilator -Wall and slang on each shipped build, and the RTL's format
lint: $(addprefix lint-,$(VARIANTS) rdo) lint-format

# every file under rtl/ must equal Verible's format with the settings in .verible-format
FORMAT_CMD := verible-verilog-format
RTL_SOURCES = $(shell find rtl -name '*.sv' -o -name '*.svh' | sort)

lint-format:
	@command -v $(FORMAT_CMD) >/dev/null || { echo "FAIL lint-format: $(FORMAT_CMD) not found"; exit 1; }
	@mkdir -p $(BUILD); failed=0; for file in $(RTL_SOURCES); do \
	  $(FORMAT_CMD) --flagfile=.verible-format $$file > $(BUILD_TMP_FORMAT) 2> $(BUILD_TMP_FORMAT).err \
	    && test ! -s $(BUILD_TMP_FORMAT).err \
	    || { echo "FAIL lint-format: $$file does not parse"; failed=1; continue; }; \
	  cmp -s $(BUILD_TMP_FORMAT) $$file || { echo "FAIL lint-format: $$file differs from its format"; failed=1; }; \
	done; rm -f $(BUILD_TMP_FORMAT) $(BUILD_TMP_FORMAT).err; test $$failed = 0
	@echo "lint-format: $(words $(RTL_SOURCES)) files formatted"

format:
	@for file in $(RTL_SOURCES); do $(FORMAT_CMD) --flagfile=.verible-format --inplace $$file; done

lint-%:
	verilator --lint-only -Wall lint/waivers.vlt -f $(RTL_F_$*) -f rtl/sim_models.f --top-module $(TOP_$*)
	slang --lint-only -f $(RTL_F_$*) -f rtl/sim_models.f --top $(TOP_$*)

# elab: synthesis reads each build and refuses latches, loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(VARIANTS) rdo)

elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) --top $(TOP_$*) -f $(RTL_F_$*) > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

# test: unit tests, then top-level tests
test: model-check unit top-ci rdo-ci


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
-include dv/rdo.mk
-include formal/formal.mk
-include dv/coverage.mk
-include syn/flow.mk
-include syn/rdo.mk

# top-level tests in the simulator; Verilator runs them under make coverage
top-ci: $(filter $(TB_BUILD)/sim-%,$(TB_RESULTS))
	@dv/tests/summary.sh $^

# mutants: the drawn one-line faults of every admitted unit, each on its own copy
MUTANT_UNITS := axi job port arith bits ctx avc hevc nbr rdo_cost rdo_port rdo_pick rdo_mem rdo_regs

mutants:
	dv/mutants/run.sh dv/mutants/mutants.tsv "$(MUTANT_UNITS)" $(BUILD)/mutants

# equivalence proofs of mutants that no test can kill (about ten minutes each)
mutants-equiv:
	for proof in dv/mutants/equiv/*/prove.sh; do $$proof $(BUILD)/equiv/$$(basename $$(dirname $$proof)) || exit 1; done

clean:
	rm -rf $(BUILD)
