"""KEYSWITCH jobs on the full build, on the design and on the model alone.

Set AGT_KSW_LONG=1 for the long shapes, which stay out of make test.
"""

import top_runner

import ksw_tests  # after top_runner, which puts the model on the path

BUILD = "full"
# The sliced shape alone takes about 14 minutes here, so the tests that the small
# build runs in make test wait for AGT_KSW_LONG=1 on this build
TESTS = ["ksw_sliced", "ksw_field_faults", "ksw_digits", "ksw_beside_ntt"]
LONG_TESTS = ["ksw_levels", "ksw_kill", "ksw_key_error", "ksw_work_write_error",
              "ksw_ecc_error", "ksw_bounds_error", "ksw_sliced_long", "ksw_late_accumulator",
              "ksw_kill_alu_wait", "ksw_kill_transform", "ksw_kill_ar_stall"]
PLANS = ["ksw_field_faults", "ksw_digits", "ksw_levels", "ksw_sliced"]
if ksw_tests.LONG:
    TESTS += LONG_TESTS
    PLANS += ["ksw_sliced_long"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ksw_tests",
                                  plusargs=ksw_tests.plusargs)
test_plan_on_model = top_runner.model_test(BUILD, ksw_tests, PLANS)
