RDO_TEST_FILES += dv/rdo/tests/slp_rdo_test_review.sv
RDO_TESTS += rdo_commit_hold rdo_avc_own_flags rdo_walk_error_next rdo_load_race
