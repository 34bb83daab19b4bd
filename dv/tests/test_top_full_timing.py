"""Register, interrupt and request timing around job ends and kills on the full build."""

import top_runner

BUILD = "full"
TESTS = ["register_timing", "fault_timing", "context_fault_timing", "kill_timing",
         "first_completion_read"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="timing_tests")
