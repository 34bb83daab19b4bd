"""KEYSWITCH jobs on the small build, on the design and on the model alone.

Set AGT_KSW_LONG=1 for the long shapes, which stay out of make test.
"""

import top_runner

import ksw_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_field_faults", "ksw_digits", "ksw_levels", "ksw_sliced", "ksw_kill",
         "ksw_key_error", "ksw_own_key_error", "ksw_work_write_error", "ksw_ecc_error",
         "ksw_bounds_error", "ksw_late_accumulator", "ksw_beside_ntt", "ksw_kill_alu_wait",
         "ksw_kill_transform", "ksw_phase_overlap"]
LONG_TESTS = ["ksw_sliced_long", "ksw_sliced_late_inputs"]
PLANS = ["ksw_field_faults", "ksw_digits", "ksw_levels", "ksw_sliced"]
if ksw_tests.LONG:
    TESTS += LONG_TESTS
    PLANS += LONG_TESTS


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ksw_tests",
                                  plusargs=ksw_tests.plusargs)
test_plan_on_model = top_runner.model_test(BUILD, ksw_tests, PLANS)
