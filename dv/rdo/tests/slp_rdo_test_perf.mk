RDO_TEST_FILES += dv/rdo/tests/slp_rdo_test_perf.sv
RDO_TESTS += rdo_perf
