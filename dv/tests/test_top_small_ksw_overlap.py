"""KEYSWITCH digit overlap, in-place ModDown and two key switches at once, small build.

Set AGT_KSW_LONG=1 for the longer shape lists, which stay out of make test.
"""

import top_runner

import ksw_overlap_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_overlap_kill", "ksw_overlap_key_error", "ksw_in_place_moddown", "ksw_two_at_once",
         "ksw_in_place_late_keys"]
PLANS = ["ksw_in_place_moddown", "ksw_two_at_once", "ksw_in_place_late_keys"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ksw_overlap_tests")
test_plan_on_model = top_runner.model_test(BUILD, ksw_overlap_tests, PLANS)
