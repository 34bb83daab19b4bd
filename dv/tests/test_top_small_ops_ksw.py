"""KEYSWITCH jobs on the small build, on the design and on the model alone.

Set AGT_KSW_LONG=1 for the long shapes, which stay out of make test.
"""

import pytest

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


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="ksw_tests", plusargs=ksw_tests.plusargs(testcase))


@pytest.mark.parametrize("testcase", PLANS)
def test_plan_on_model(testcase):
    build = top_runner.model_build(BUILD)
    failures = ksw_tests.run_on_model(build, ksw_tests.PLANS[testcase](build))
    assert not failures, failures[:4]
