# slp_rdo top-level tests. Each simulator builds the testbench once and runs the list;
# every run leaves a result line through tb_result of dv/tb.mk, and the summary fails on
# any line that is not a PASS.

RDO_BUILD := $(BUILD)/rdo
RDO_SEED ?= 1

RDO_TESTS :=
RDO_TEST_FILES :=
-include dv/rdo/tests/*.mk

RDO_FILES = \
	dv/model/slp_model_pkg.sv \
	dv/tb/slp_tb_pkg.sv \
	dv/rdo/slp_rdo_tb_pkg.sv \
	dv/tb/slp_tb_axi_mem.sv \
	dv/tb/slp_tb_apb_host.sv \
	dv/rdo/slp_rdo_tb_req.sv \
	dv/rdo/slp_rdo_tb_rsp.sv \
	dv/rdo/slp_rdo_tb_env.sv \
	dv/rdo/tb_rdo.sv \
	$(RDO_TEST_FILES)

# the concurrent forms of the formal properties, bound into every run
RDO_FILES += formal/rdo/slp_rdo_props_bind.sv
RDO_INCS := +incdir+rtl/include +incdir+dv/model +incdir+dv/tb +incdir+dv/rdo
RDO_DEPS = $(RDO_FILES) $(wildcard dv/model/*.svh dv/rdo/*.svh) $(wildcard rtl/*/*.sv) $(RTL_F_rdo)

RDO_RESULTS_SIM = $(addprefix $(RDO_BUILD)/sim/,$(addsuffix .res,$(RDO_TESTS)))
RDO_RESULTS_VL = $(addprefix $(RDO_BUILD)/vl/,$(addsuffix .res,$(RDO_TESTS)))

.PHONY: rdo-ci rdo-vl rdo-model-check

# the model alone: single-bin costs, the encoder model's bins, R independence
rdo-model-check:
	@mkdir -p $(RDO_BUILD)
	@( timeout $(TB_TIME_LIMIT) $(SIM_RUN) +incdir+rtl/include +incdir+dv/model rtl/pkg/slp_pkg.sv \
	  rtl/rdo/slp_rdo_pkg.sv dv/model/slp_model_pkg.sv dv/tb/slp_tb_pkg.sv dv/rdo/slp_rdo_tb_pkg.sv \
	  dv/rdo/rdo_model_check.sv --top rdo_model_check; echo "exit status $$?" ) \
	  > $(RDO_BUILD)/model_check.log 2>&1
	@grep -q '^PASS rdo_model_check' $(RDO_BUILD)/model_check.log \
	  && grep -qx 'exit status 0' $(RDO_BUILD)/model_check.log \
	  || { tail -30 $(RDO_BUILD)/model_check.log; echo "FAIL rdo-model-check"; exit 1; }
	@grep -E '^[0-9]+ passed' $(RDO_BUILD)/model_check.log; echo "PASS rdo-model-check"

rdo-ci: rdo-model-check $(RDO_RESULTS_SIM)
	@dv/tests/summary.sh $(RDO_RESULTS_SIM)

rdo-vl: $(RDO_RESULTS_VL)
	@dv/tests/summary.sh $(RDO_RESULTS_VL)

# the simulator compiles and runs in one step, from a random start of the design
$(RDO_BUILD)/sim/%.res: $(RDO_DEPS)
	$(call tb_result,$(SIM_RUN) $(call SIM_RANDOM_INIT,$(RDO_SEED),$(TOP_rdo)) \
	  -f $(RTL_F_rdo) $(RDO_INCS) $(RDO_FILES) --top tb_rdo +TEST=$* +SEED=$(RDO_SEED) \
	  $(RDO_ARGS_$*),simulator rdo)

# Verilator builds once; runs start from random register values
$(RDO_BUILD)/vl/vtb: $(RDO_DEPS)
	@mkdir -p $(dir $@)
	$(TB_VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(TB_VL_OPTS) \
	  --x-initial unique --x-assign unique -f $(RTL_F_rdo) $(RDO_INCS) $(RDO_FILES) \
	  --top-module tb_rdo -Mdir $(dir $@) -o vtb -j 2 > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; rm -f $@; }
	@touch $(dir $@)build.log

$(RDO_BUILD)/vl/%.res: $(RDO_BUILD)/vl/vtb
	$(call tb_result,$(RDO_BUILD)/vl/vtb +verilator+rand+reset+2 +verilator+seed+$(RDO_SEED) \
	  +TEST=$* +SEED=$(RDO_SEED) $(RDO_ARGS_$*),Verilator rdo)
