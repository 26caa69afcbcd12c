-include tools/rdo.mk

synth: synth-rdo

# The block is past 40,000 cells, so it is laid out unit by unit with the config and
# constraints of the CABAC units.
PNR_UNITS_rdo := slp_rdo_store slp_rdo_cost slp_rdo_mem slp_rdo_pick slp_rdo_port slp_rdo_regs

# The walks take parameters of the block, so each is laid out in a folder of its own,
# apart from the encoder's unit of the same module.
PNR_PARAM_UNITS_rdo := slp_hevc_enc_rdo slp_avc_enc_rdo
UNIT_TOP_slp_hevc_enc_rdo := slp_hevc_enc
UNIT_PARAMS_slp_hevc_enc_rdo := DrainOnHalt=1 BlockGroups=1
UNIT_TOP_slp_avc_enc_rdo := slp_avc_enc
UNIT_PARAMS_slp_avc_enc_rdo := NbrFromUnit=1

.PHONY: pnr-rdo gate-sim-rdo $(addprefix pnr-,$(PNR_PARAM_UNITS_rdo)) \
  $(addprefix pnr-equiv-,$(PNR_PARAM_UNITS_rdo))

PNR_UNITS += $(PNR_UNITS_rdo) $(PNR_PARAM_UNITS_rdo)
PNR_BUILDS += rdo

# The whole block is also laid out with its units kept as modules, as the CABAC builds
# are, so that its top level and the paths between units are laid out, timed and proved.
BUILD_UNITS_rdo := $(PNR_UNITS_rdo) slp_hevc_enc slp_avc_enc
BUILD_PARAMS_slp_hevc_enc_rdo := $(UNIT_PARAMS_slp_hevc_enc_rdo)
BUILD_PARAMS_slp_avc_enc_rdo := $(UNIT_PARAMS_slp_avc_enc_rdo)

pnr-rdo: $(addprefix pnr-,$(PNR_UNITS_rdo) $(PNR_PARAM_UNITS_rdo))
	@for unit in $(PNR_UNITS_rdo) $(PNR_PARAM_UNITS_rdo); do head -1 $(BUILD)/pnr/$$unit/summary.txt; done

$(addprefix pnr-,$(PNR_PARAM_UNITS_rdo)): pnr-%:
	rm -rf $(BUILD)/pnr/$*
	@mkdir -p $(BUILD)/pnr/$*/synth
	@date +%s > $(BUILD)/pnr/$*/start
	SYNTH_THREADS=$(PNR_CORES) $(call SYNTH_PARAM_CMD,$(UNIT_PARAMS_$*)) $(UNIT_TOP_$*) $(RTL_F_rdo) \
	  $(SYN_SDC) $(BUILD)/pnr/$*/synth "" $(SYN_CHECKS) > $(BUILD)/pnr/$*/synth/synth.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/synth/synth.log; echo "FAIL pnr $*: synthesis"; exit 1; }
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(abspath $(BUILD)/pnr/$*/flow) \
	  DESIGN_NAME=$(UNIT_TOP_$*) PNR_NETLIST=$(abspath $(BUILD)/pnr/$*/synth/$(UNIT_TOP_$*).v) finish \
	  > $(BUILD)/pnr/$*/layout.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/layout.log; echo "FAIL pnr $*: layout"; exit 1; }
	$(call PNR_SCRIPT,$(CURDIR)/pnr/signoff.tcl) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	  WORK_HOME=$(abspath $(BUILD)/pnr/$*/flow) DESIGN_NAME=$(UNIT_TOP_$*) \
	  PNR_NETLIST=$(abspath $(BUILD)/pnr/$*/synth/$(UNIT_TOP_$*).v) \
	  SIGNOFF_DIR=$(abspath $(BUILD)/pnr/$*/signoff) > $(BUILD)/pnr/$*/signoff.log 2>&1; \
	  echo $$? > $(BUILD)/pnr/$*/signoff.status
	@cat $(BUILD)/pnr/$*/signoff/signoff.rpt
	@$(MAKE) --no-print-directory pnr-equiv-$*

$(addprefix pnr-equiv-,$(PNR_PARAM_UNITS_rdo)): pnr-equiv-%:
	@test -f $(BUILD)/pnr/$*/signoff.status || { echo "FAIL pnr $*: no layout, run make pnr-$*"; exit 1; }
	@$(call EQUIV_RUN,$(abspath $(BUILD)/pnr/$*/equiv),$(UNIT_TOP_$*),$(abspath $(BUILD)/pnr/$*/synth/ref/$(UNIT_TOP_$*).ref.v),$(abspath $(BUILD)/pnr/$*/flow/results/asap7/$(UNIT_TOP_$*)/base/6_final.v),$(abspath $(BUILD)/pnr/$*/synth/stages)); \
	  echo $$? > $(abspath $(BUILD)/pnr/$*/equiv.status)
	@$(call pnr_verdict,$(BUILD)/pnr/$*,pnr $*)

# The synthesized netlist of the whole block runs two top-level tests from unknown register
# values. SLP_GATES leaves out the testbench probes into the RTL hierarchy and checks that
# the control outputs stay known.
RDO_GATE_TESTS := rdo_smoke rdo_random
RDO_GATE_RESULTS = $(addprefix $(BUILD)/gate_sim/rdo/,$(addsuffix .res,$(RDO_GATE_TESTS)))

gate-sim: gate-sim-rdo

gate-sim-rdo: synth-rdo
	@rm -f $(RDO_GATE_RESULTS)
	@$(MAKE) --no-print-directory $(RDO_GATE_RESULTS)
	@dv/tests/summary.sh $(RDO_GATE_RESULTS)

$(BUILD)/gate_sim/rdo/%.res:
	@test -f $(BUILD)/synth/rdo/$(TOP_rdo).v || { echo "FAIL gate-sim rdo: no netlist, run make synth-rdo"; exit 1; }
	$(call tb_result,$(GATE_SIM_RUN) +define+SLP_GATES $(RDO_INCS) \
	  $(filter %_pkg.sv,$(shell cat $(RTL_F_rdo))) $(BUILD)/synth/rdo/$(TOP_rdo).v $(GATE_CELL_MODELS) \
	  $(RDO_FILES) --top tb_rdo +TEST=$* +SEED=$(RDO_SEED) $(RDO_ARGS_$*),netlist rdo)
