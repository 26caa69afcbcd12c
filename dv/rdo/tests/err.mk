RDO_TEST_FILES += dv/rdo/tests/slp_rdo_test_err.sv dv/rdo/tests/slp_rdo_test_reset.sv
RDO_TESTS += rdo_err_stray rdo_err_framing rdo_err_candidate rdo_err_record rdo_err_setup \
	rdo_err_axi rdo_err_bus_timeout rdo_err_counters rdo_result_hold rdo_save_setup \
	rdo_reset_decision rdo_reset_load rdo_reset_save rdo_table_base rdo_err_saturate

# The cross-block test runs slp_rdo and slp_cabac_enc over one memory in a top level of
# its own. Both file lists name the shared packages and walks, so each file is kept once.
RDO_TESTS += rdo_cross
RDO_CROSS_FILES := dv/model/slp_model_pkg.sv dv/tb/slp_tb_pkg.sv dv/rdo/slp_rdo_tb_pkg.sv \
	dv/tb/slp_tb_axi_mem.sv dv/tb/slp_tb_apb_host.sv dv/tb/slp_tb_syn_driver.sv \
	dv/rdo/slp_rdo_tb_req.sv dv/rdo/slp_rdo_tb_rsp.sv dv/rdo/tests/slp_rdo_test_cross.sv \
	dv/rdo/tb_rdo_cross.sv
RDO_CROSS_FILES += formal/rdo/slp_rdo_props_bind.sv
RDO_CROSS_DEPS := $(RDO_CROSS_FILES) $(wildcard dv/model/*.svh) $(wildcard rtl/*/*.sv) \
	$(RTL_F_rdo) $(RTL_F_enc)

$(RDO_BUILD)/cross.f: $(RTL_F_enc) $(RTL_F_rdo)
	@mkdir -p $(dir $@)
	awk '!seen[$$0]++' $(RTL_F_enc) rtl/sim_models.f $(RTL_F_rdo) > $@

$(RDO_BUILD)/sim/rdo_cross.res: $(RDO_CROSS_DEPS) $(RDO_BUILD)/cross.f
	$(call tb_result,$(SIM_RUN) $(call SIM_RANDOM_INIT,$(RDO_SEED),$(TOP_rdo)) \
	  -f $(RDO_BUILD)/cross.f $(RDO_INCS) $(RDO_CROSS_FILES) --top tb_rdo_cross \
	  +TEST=rdo_cross +SEED=$(RDO_SEED),simulator rdo cross)

$(RDO_BUILD)/vl-cross/vtb: $(RDO_CROSS_DEPS) $(RDO_BUILD)/cross.f
	@mkdir -p $(dir $@)
	$(TB_VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(TB_VL_OPTS) \
	  --x-initial unique --x-assign unique -f $(RDO_BUILD)/cross.f $(RDO_INCS) $(RDO_CROSS_FILES) \
	  --top-module tb_rdo_cross -Mdir $(dir $@) -o vtb -j 2 > $(dir $@)build.log 2>&1 \
	  || { tail -30 $(dir $@)build.log; rm -f $@; }
	@touch $(dir $@)build.log

$(RDO_BUILD)/vl/rdo_cross.res: $(RDO_BUILD)/vl-cross/vtb
	$(call tb_result,$(RDO_BUILD)/vl-cross/vtb +verilator+rand+reset+2 +verilator+seed+$(RDO_SEED) \
	  +TEST=rdo_cross +SEED=$(RDO_SEED),Verilator rdo cross)
