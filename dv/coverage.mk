# A build or run that fails, or coverage data that cannot be read, fails the
# target whatever the figures.

COV_BUILD := $(BUILD)/coverage
COV_VERILATOR ?= verilator
COV_REPORT_TOOL ?= verilator_coverage
COV_UNITS ?= $(UNIT_TESTS)
COV_FLAGS := --coverage-line --coverage-user dv/coverage/scope.vlt

# The models are compiled without optimization. The top-level testbench takes
# about 15 minutes to compile at the default level and its runs are short.
COV_CXX_OPT ?= -O0
COV_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique $(COV_FLAGS) \
	-MAKEFLAGS "OPT_FAST=$(COV_CXX_OPT) OPT_SLOW=$(COV_CXX_OPT) OPT_GLOBAL=$(COV_CXX_OPT)"
COV_DATA_FLAG = +verilator+coverage+file+$(@:.res=.dat)

# Top-level runs start from random register values, as in the top-level target.
# COV_RAND_RESET=0 starts them from zero to measure a build that fails from a
# random start, and the report then fails whatever the figures.
COV_RAND_RESET ?= 2
COV_RTL_DEPS = $(wildcard rtl/*/*.sv rtl/*/*/*.sv rtl/include/*.svh) dv/coverage/scope.vlt

# Top-level runs listed in dv/tests/known_failures.txt as top-<variant>/<test> fail on the
# design and are left out, each named with its reason in the output.
COV_KNOWN := $(shell sed -n 's|^\(top-[a-z]*/[a-z0-9_]*\) .*|\1|p' dv/tests/known_failures.txt)

COV_RESULTS := \
	$(filter-out $(addprefix $(COV_BUILD)/,$(addsuffix .res,$(COV_KNOWN))), \
	  $(foreach v,$(VARIANTS),$(addprefix $(COV_BUILD)/top-$(v)/,$(addsuffix .res,$(TB_TESTS_$(v)))))) \
	$(foreach u,$(COV_UNITS),$(COV_BUILD)/unit-$(u)/tb_$(u).res)

# slp_rdo: its testbench with the property and cover probes bound in, and the cross-block
# test, whose top level carries the property probe only; a probe that the test lists
# already name is compiled once
COV_RDO_TESTS := $(filter-out rdo_cross,$(RDO_TESTS))
COV_RDO_BINDS := formal/rdo/slp_rdo_props_bind.sv dv/coverage/slp_rdo_cov.sv
COV_RESULTS += $(addprefix $(COV_BUILD)/top-rdo/,$(addsuffix .res,$(COV_RDO_TESTS))) \
	$(if $(filter rdo_cross,$(RDO_TESTS)),$(COV_BUILD)/top-rdo_cross/rdo_cross.res)

.PHONY: coverage coverage-clean

coverage: $(COV_RESULTS)
	@for run in $(COV_KNOWN); do \
	  echo "KNOWN $$run left out: $$(grep "^$$run " dv/tests/known_failures.txt | cut -d' ' -f2-)"; done
	@status=0; \
	  python3 dv/coverage/cov_report.py --build $(COV_BUILD) --exclude dv/coverage \
	    --package rtl/pkg/slp_pkg.sv --rand-reset $(COV_RAND_RESET) $^ || status=1; \
	  rm -rf $(COV_BUILD)/annotated; \
	  $(COV_REPORT_TOOL) --annotate $(COV_BUILD)/annotated --annotate-all --annotate-points \
	    $(COV_BUILD)/rtl.dat > $(COV_BUILD)/annotate.log 2>&1 \
	    || { cat $(COV_BUILD)/annotate.log; echo "FAIL coverage: no annotated report"; status=1; }; \
	  exit $$status

# The unit testbenches run unoptimised for coverage, and the slp_rdo cost engine's ran
# past 900 s when every run shared a loaded machine, so units get twice that.
COV_UNIT_TIME_LIMIT ?= 1800

# Unit runs pass on their own PASS line, no FAIL line and a zero exit. They start
# from zero, as in the unit target, because some of their testbenches wait on
# flags that are not yet set at time zero.
define cov_unit_result
	@mkdir -p $(dir $@)
	@rm -f $(@:.res=.dat)
	@( timeout $(COV_UNIT_TIME_LIMIT) $(1); echo "exit status $$?" ) 2>&1 | head -c $(TB_LOG_BYTES) \
	  > $(@:.res=.log); \
	  if grep -qx 'exit status 0' $(@:.res=.log) && grep -qw PASS $(@:.res=.log) \
	    && ! grep -Eqw 'FAIL|%Error' $(@:.res=.log); then \
	    echo "PASS $(notdir $(basename $@))"; \
	  else echo "FAIL $(notdir $(basename $@)): $$(grep -Ew -m1 'FAIL|%Error' $(@:.res=.log) \
	    || echo no PASS line, crashed or timed out) [Verilator coverage]"; fi > $@; cat $@
endef

define cov_top_rules
$(COV_BUILD)/top-$(1)/vtb: $$(TB_DEPS) $$(COV_RTL_DEPS)
	@mkdir -p $$(dir $$@)
	$$(COV_VERILATOR) $$(COV_VL_FLAGS) $$(TB_DEFINE_$(1)) -f $$(RTL_F_$(1)) \
	  -f rtl/sim_models.f $$(TB_INCS) $$(TB_FILES) $$(abspath $$(TB_C)) \
	  --top-module tb_top -Mdir $$(dir $$@) -o vtb -j $$(JOBS) > $$(dir $$@)build.log 2>&1 \
	  || { tail -30 $$(dir $$@)build.log; rm -f $$@; }
	@touch $$(dir $$@)build.log

$(COV_BUILD)/top-$(1)/%.res: $(COV_BUILD)/top-$(1)/vtb
	@rm -f $$(@:.res=.dat)
	$$(call tb_result,$(COV_BUILD)/top-$(1)/vtb +verilator+rand+reset+$$(COV_RAND_RESET) \
	  +verilator+seed+$$(TB_SEED) $$(COV_DATA_FLAG) +TEST=$$* +SEED=$$(TB_SEED) \
	  $$(TB_ARGS_$$*),Verilator coverage $(1))
endef

define cov_unit_rules
$(COV_BUILD)/unit-$(1)/vtb: dv/unit/$(1)/files.f $$(wildcard dv/unit/$(1)/*.sv) $$(COV_RTL_DEPS)
	@mkdir -p $$(dir $$@)
	$$(COV_VERILATOR) $$(COV_VL_FLAGS) -f dv/unit/$(1)/files.f --top-module tb_$(1) \
	  -Mdir $$(dir $$@) -o vtb -j $$(JOBS) > $$(dir $$@)build.log 2>&1 \
	  || { tail -30 $$(dir $$@)build.log; rm -f $$@; }
	@touch $$(dir $$@)build.log

$(COV_BUILD)/unit-$(1)/tb_$(1).res: $(COV_BUILD)/unit-$(1)/vtb
	$$(call cov_unit_result,$(COV_BUILD)/unit-$(1)/vtb +verilator+rand+reset+0 \
	  $$(COV_DATA_FLAG) +seed=$$(TB_SEED))
endef

$(COV_BUILD)/top-rdo/vtb: $(RDO_DEPS) $(COV_RDO_BINDS) $(COV_RTL_DEPS)
	@mkdir -p $(dir $@)
	$(COV_VERILATOR) $(COV_VL_FLAGS) -f $(RTL_F_rdo) $(RDO_INCS) $(RDO_FILES) \
	  $(filter-out $(RDO_FILES),$(COV_RDO_BINDS)) \
	  --top-module tb_rdo -Mdir $(dir $@) -o vtb -j $(JOBS) > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; rm -f $@; }
	@touch $(dir $@)build.log

$(COV_BUILD)/top-rdo/%.res: $(COV_BUILD)/top-rdo/vtb
	@rm -f $(@:.res=.dat)
	$(call tb_result,$(COV_BUILD)/top-rdo/vtb +verilator+rand+reset+$(COV_RAND_RESET) \
	  +verilator+seed+$(RDO_SEED) $(COV_DATA_FLAG) +TEST=$* +SEED=$(RDO_SEED) $(RDO_ARGS_$*), \
	  Verilator coverage rdo)

$(COV_BUILD)/top-rdo_cross/vtb: $(RDO_CROSS_DEPS) $(RDO_BUILD)/cross.f formal/rdo/slp_rdo_props_bind.sv \
	$(COV_RTL_DEPS)
	@mkdir -p $(dir $@)
	$(COV_VERILATOR) $(COV_VL_FLAGS) -f $(RDO_BUILD)/cross.f $(RDO_INCS) $(RDO_CROSS_FILES) \
	  $(filter-out $(RDO_CROSS_FILES),formal/rdo/slp_rdo_props_bind.sv) --top-module tb_rdo_cross -Mdir $(dir $@) -o vtb -j $(JOBS) \
	  > $(dir $@)build.log 2>&1 || { tail -30 $(dir $@)build.log; rm -f $@; }
	@touch $(dir $@)build.log

$(COV_BUILD)/top-rdo_cross/rdo_cross.res: $(COV_BUILD)/top-rdo_cross/vtb
	@rm -f $(@:.res=.dat)
	$(call tb_result,$(COV_BUILD)/top-rdo_cross/vtb +verilator+rand+reset+$(COV_RAND_RESET) \
	  +verilator+seed+$(RDO_SEED) $(COV_DATA_FLAG) +TEST=rdo_cross +SEED=$(RDO_SEED), \
	  Verilator coverage rdo cross)

$(foreach v,$(VARIANTS),$(eval $(call cov_top_rules,$(v))))
$(foreach u,$(COV_UNITS),$(eval $(call cov_unit_rules,$(u))))

coverage-clean:
	rm -rf $(COV_BUILD)
