RDO_TEST_FILES += dv/rdo/tests/slp_rdo_test_chain.sv
RDO_TESTS += rdo_chain_hevc rdo_chain_avc rdo_partition rdo_wavefront
