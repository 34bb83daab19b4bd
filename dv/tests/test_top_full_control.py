"""Register, fault, kill and reset tests on the full build."""

import top_runner

BUILD = "full"
TESTS = ["register_map", "single_ntt", "bad_descriptors", "reset_in_traffic", "kill_contexts", "status_write_error"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS))
