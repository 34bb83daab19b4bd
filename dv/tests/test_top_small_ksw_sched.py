"""KEYSWITCH one-digit shapes, ModDown in place and faults, random shapes, small build.

AGT_KSW_SEED sets the draw of ksw_random_shapes, and AGT_KSW_LONG=1 adds phases and
a sliced shape to it.
"""

import top_runner

import ksw_sched_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_single_digit", "ksw_sliced_single", "ksw_sched_in_place", "ksw_sched_two_at_once",
         "ksw_random_shapes", "ksw_moddown_kill", "ksw_moddown_read_errors",
         "ksw_moddown_single_digit"]
PLANS = ["ksw_single_digit", "ksw_sliced_single", "ksw_sched_in_place",
         "ksw_sched_two_at_once", "ksw_random_shapes"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ksw_sched_tests")
test_plan_on_model = top_runner.model_test(BUILD, ksw_sched_tests, PLANS)
