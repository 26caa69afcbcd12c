RDO_TEST_FILES += dv/rdo/tests/slp_rdo_test_err.sv dv/rdo/tests/slp_rdo_test_reset.sv
RDO_TESTS += rdo_err_stray rdo_err_framing rdo_err_candidate rdo_err_record rdo_err_setup \
	rdo_err_axi rdo_err_bus_timeout rdo_err_counters rdo_result_hold rdo_save_setup \
	rdo_reset_decision rdo_reset_load rdo_reset_save
