"""Random kills, faults, clears and doorbells on several contexts, full build."""

import top_runner

BUILD = "full"
TESTS = ["stress_1", "stress_2", "stress_3"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="stress_tests")
