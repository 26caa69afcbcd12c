# Top-level tests. Each variant is built once per simulator and runs its list;
# every run leaves a result line, and the summary fails on any line that is not
# a PASS, so a missing tool, a crash or a time-out counts as a failure.

TB_BUILD := $(BUILD)/tb
TB_SEED ?= 1
TB_TIME_LIMIT ?= 900
TB_LOG_BYTES := 20000000
TB_VERILATOR ?= verilator

TB_FILES := \
	dv/model/slp_model_pkg.sv \
	dv/tb/slp_tb_pkg.sv \
	dv/tb/slp_tb_axi_mem.sv \
	dv/tb/slp_tb_apb_host.sv \
	dv/tb/slp_tb_syn_driver.sv \
	dv/tb/slp_tb_ctx_probe.sv \
	dv/tb/slp_tb_stall_probe.sv \
	dv/tb/slp_tb_env.sv \
	dv/tb/slp_tb_cov.sv \
	dv/tb/slp_tb_cov_probe.sv \
	dv/tb/slp_tb_cov_bind.sv \
	dv/tb/slp_tb_bind.sv \
	dv/tests/slp_test_basic.sv \
	dv/tests/slp_test_func.sv \
	dv/tests/slp_test_err.sv \
	dv/tests/slp_test_reset.sv \
	dv/tests/slp_test_perf.sv \
	dv/tests/slp_test_enc.sv \
	dv/tests/slp_test_saved.sv \
	dv/tests/slp_test_perf_avc.sv \
	dv/tests/slp_test_bursts.sv \
	dv/tests/slp_test_cover.sv \
	dv/tests/slp_test_review.sv \
	dv/tests/slp_test_stress.sv \
	dv/tests/slp_test_repair_bus.sv \
	dv/tests/slp_test_repair_order.sv \
	dv/tests/slp_test_repair_err.sv \
	dv/tests/slp_test_repair_walk.sv \
	dv/tests/slp_test_repair_range.sv \
	dv/tests/slp_test_repair_unit.sv \
	dv/tests/slp_test_repair_abort.sv \
	dv/tb/tb_top.sv
TB_INCS := +incdir+rtl/include +incdir+dv/model +incdir+dv/tb
TB_C := dv/tb/slp_regs_dpi.c
TB_DEPS = $(TB_FILES) $(TB_C) $(wildcard dv/model/*.svh dv/tb/*.svh) $(wildcard rtl/*/*.sv rtl/*/*/*.sv) \
	$(RTL_F_dec) $(RTL_F_enc)

TB_DEFINE_dec :=
TB_DEFINE_enc := +define+SLP_ENC

# the concurrent forms of the formal properties, bound into every top-level run
TB_BINDS_enc := formal/fifo/slp_fifo_props_bind.sv formal/nbr/slp_nbr_props_bind.sv \
	formal/ctx/slp_ctx_props_bind.sv formal/axi/slp_axi_props_bind.sv
TB_BINDS_dec := $(TB_BINDS_enc) formal/port_dec/slp_port_dec_props_bind.sv

TB_TESTS_BOTH := smoke regs regs_header random thesis avc_ctx hevc_sizes sign_hiding \
	last_final escape same_ctx all_coded ring wavefront avc_widths terminate_pcm stalls \
	long_outstanding err_axi_read err_axi_write err_watchdog err_bus_timeout err_desc \
	err_tables err_snapshot err_request err_parser_abort err_host_abort err_prefetch_slice \
	err_prefetch_init err_late_write err_cmpl_write reset_pin reset_soft reset_soft_parser
TB_TESTS_BOTH += saved_wpp_dep saved_interleaved saved_write_error saved_raw_hazard saved_reset \
	saved_notrun_between
TB_TESTS_BOTH += bursts_rd bursts_wr reset_phases escape_lengths avc_dc_neighbors hevc_shapes axi_error_kinds cmpl_ring_full
TB_TESTS_BOTH += stress_bus stress_port stress_host_abort stress_parser_abort \
	stress_soft_reset stress_end_buffered stress_watchdog_hold stress_mix
TB_TESTS_dec := $(TB_TESTS_BOTH) err_arith_range err_egk_prefix err_level_range err_underrun \
	err_trailing err_term_value err_record_overflow corrupt perf_dec
TB_TESTS_enc := $(TB_TESTS_BOTH) enc_random enc_roundtrip enc_capacity enc_record_errors perf_enc
TB_TESTS_dec += perf_avc_dec
TB_TESTS_enc += perf_avc_enc
TB_TESTS_enc += enc_term_value
TB_TESTS_dec += wdog_skip_slice count_blocks count_terminates axi_error_pairs err_prefetch_unbegun \
	err_stop_bit
TB_TESTS_enc += wdog_skip_slice count_blocks count_terminates axi_error_pairs err_prefetch_unbegun
TB_TESTS_enc += slice_beat_race
TB_TESTS_enc += slice_beat_sweep
TB_TESTS_enc += slice_burst_abort
TB_TESTS_dec += record_beat_sweep
TB_TESTS_dec += record_overflow_fit
TB_TESTS_dec += record_overflow_sweep
TB_TESTS_dec += order_request_cut
TB_TESTS_enc += order_request_cut
TB_TESTS_dec += order_block_cut
TB_TESTS_enc += order_block_cut
TB_TESTS_enc += order_record_cut
TB_TESTS_enc += order_record_count
TB_TESTS_dec += order_random
TB_TESTS_enc += order_random
TB_TESTS_dec += errpos_init
TB_TESTS_dec += errpos_steps
TB_TESTS_dec += wdog_block_budget
TB_TESTS_enc += wdog_block_budget
TB_TESTS_dec += wdog_block_random
TB_TESTS_enc += wdog_block_random
TB_TESTS_dec += walk_done_cut
TB_TESTS_dec += walk_done_sweep
TB_TESTS_dec += range_order_cut
TB_TESTS_dec += range_order_random
TB_TESTS_dec += unit_init_cut
TB_TESTS_dec += unit_init_offset
TB_TESTS_dec += unit_raw_reinit
TB_TESTS_dec += unit_cut_random
TB_TESTS_enc += unit_record_cut
TB_TESTS_enc += unit_cut_random
TB_TESTS_dec += abort_after_done
TB_TESTS_dec += abort_after_done_reset
TB_TESTS_dec += abort_after_done_timeout

# the regular list runs a tenth of the corruption campaign; make corrupt runs all of it
TB_ARGS_corrupt ?= +JOBS=100
TB_SIMS := sim vl

TB_RESULTS := $(foreach s,$(TB_SIMS),$(foreach v,$(VARIANTS),\
	$(addprefix $(TB_BUILD)/$(s)-$(v)/,$(addsuffix .res,$(TB_TESTS_$(v))))))

.PHONY: top top-sim top-vl corrupt tb-clean

top: $(TB_RESULTS)
	@dv/tests/summary.sh $^

top-sim: $(filter $(TB_BUILD)/sim-%,$(TB_RESULTS))
	@dv/tests/summary.sh $^

top-vl: $(filter $(TB_BUILD)/vl-%,$(TB_RESULTS))
	@dv/tests/summary.sh $^

# the whole corruption campaign of the decoder, in the simulator
corrupt:
	@rm -f $(TB_BUILD)/sim-dec/corrupt.res
	$(MAKE) --no-print-directory TB_ARGS_corrupt=+JOBS=1000 TB_TIME_LIMIT=3600 \
	  $(TB_BUILD)/sim-dec/corrupt.res
	@dv/tests/summary.sh $(TB_BUILD)/sim-dec/corrupt.res

# one run: the log, then a result line from its PASS or FAIL line
define tb_result
	@mkdir -p $(dir $@)
	@( timeout $(TB_TIME_LIMIT) $(1); echo "exit status $$?" ) 2>&1 | head -c $(TB_LOG_BYTES) \
	  > $(@:.res=.log); \
	  line=$$(grep -E '^(PASS|FAIL) ' $(@:.res=.log) | tail -1); \
	  if [ "$$line" = "PASS $(notdir $(basename $@))" ] && ! grep -qx 'exit status 0' $(@:.res=.log); then \
	    line="FAIL $(notdir $(basename $@)): an assertion or error of the design"; fi; \
	  case "$$line" in \
	    "PASS $(notdir $(basename $@))") echo "$$line" > $@ ;; \
	    FAIL*) echo "$$line [$(2)]" > $@ ;; \
	    *) echo "FAIL $(notdir $(basename $@)): no result, crashed or timed out [$(2)]" > $@ ;; \
	  esac; cat $@
endef

# the simulator compiles and runs in one step
define tb_sim_rules
$(TB_BUILD)/sim-$(1)/%.res: $$(TB_DEPS)
	$$(call tb_result,$$(SIM_RUN) $$(call SIM_RANDOM_INIT,$$(TB_SEED),$$(TOP_$(1))) \
	  $$(TB_DEFINE_$(1)) -f $$(RTL_F_$(1)) -f rtl/sim_models.f $$(TB_INCS) $$(TB_FILES) \
	  $$(TB_BINDS_$(1)) $$(TB_C) --top tb_top +TEST=$$* +SEED=$$(TB_SEED) $$(TB_ARGS_$$*),simulator $(1))
endef

# Verilator builds each variant once; runs start from random register values
TB_VL_OPTS :=

define tb_vl_rules
$(TB_BUILD)/vl-$(1)/vtb: $$(TB_DEPS)
	@mkdir -p $$(dir $$@)
	$$(TB_VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $$(TB_VL_OPTS) \
	  --x-initial unique --x-assign unique $$(TB_DEFINE_$(1)) -f $$(RTL_F_$(1)) \
	  -f rtl/sim_models.f $$(TB_INCS) $$(TB_FILES) $$(TB_BINDS_$(1)) $$(abspath $$(TB_C)) \
	  --top-module tb_top -Mdir $$(dir $$@) -o vtb -j $$(JOBS) > $$(dir $$@)build.log 2>&1 \
	  || { tail -30 $$(dir $$@)build.log; rm -f $$@; }
	@touch $$(dir $$@)build.log

$(TB_BUILD)/vl-$(1)/%.res: $(TB_BUILD)/vl-$(1)/vtb
	$$(call tb_result,$(TB_BUILD)/vl-$(1)/vtb +verilator+rand+reset+2 \
	  +verilator+seed+$$(TB_SEED) +TEST=$$* +SEED=$$(TB_SEED) $$(TB_ARGS_$$*),Verilator $(1))
endef

$(foreach v,$(VARIANTS),$(eval $(call tb_sim_rules,$(v))))
$(foreach v,$(VARIANTS),$(eval $(call tb_vl_rules,$(v))))

tb-clean:
	rm -rf $(TB_BUILD)

# Deliberate test bugs: each fault is planted in a copy of the RTL, and the random
# test must fail on it with the message that names it.
TB_PLANTED := coefficient context bins
TB_PLANTED_MSG_coefficient := record beat [0-9]+ at
TB_PLANTED_MSG_context := context (read|states)
TB_PLANTED_MSG_bins := regular bins [0-9]+ in the completion record

.PHONY: planted
planted: $(addprefix $(TB_BUILD)/planted-,$(addsuffix .res,$(TB_PLANTED)))
	@cat $^
	@! grep -q '^MISSED' $^

$(TB_BUILD)/planted-%.res: $(TB_DEPS) dv/tests/plant_fault.sh
	@mkdir -p $(TB_BUILD)
	@dv/tests/plant_fault.sh $* $(abspath $(TB_BUILD))/planted-$*
	@cd $(TB_BUILD)/planted-$* && ( timeout $(TB_TIME_LIMIT) $(SIM_RUN) -f rtl/slp_cabac_dec.f \
	  -f rtl/sim_models.f $(TB_INCS) $(TB_FILES) $(TB_C) --top tb_top +TEST=random \
	  +SEED=$(TB_SEED) +JOBS=8 2>&1 | head -c $(TB_LOG_BYTES) ) > run.log; \
	  if grep -Eq '$(TB_PLANTED_MSG_$*)' run.log; then \
	    echo "CAUGHT $*: $$(grep -E -m1 '$(TB_PLANTED_MSG_$*)' run.log)"; \
	  else echo "MISSED $*"; fi > $(abspath $@)
