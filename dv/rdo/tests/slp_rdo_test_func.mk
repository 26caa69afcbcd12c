RDO_TEST_FILES += dv/rdo/tests/slp_rdo_test_func.sv
RDO_TESTS += rdo_smoke rdo_single_bins rdo_bypass_term rdo_same_ctx rdo_rd1 rdo_random \
	rdo_avc_neighbors rdo_backpressure
