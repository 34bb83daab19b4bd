"""KEYSWITCH jobs on the full build, on the design and on the model alone.

Set AGT_KSW_LONG=1 for the long shapes, which stay out of make test.
"""

import pytest

import top_runner

import ksw_tests  # after top_runner, which puts the model on the path

BUILD = "full"
# The sliced shape alone takes about 14 minutes here, so the tests that the small
# build runs in make test wait for AGT_KSW_LONG=1 on this build
TESTS = ["ksw_sliced", "ksw_field_faults", "ksw_digits", "ksw_beside_ntt"]
LONG_TESTS = ["ksw_levels", "ksw_kill", "ksw_key_error", "ksw_work_write_error",
              "ksw_ecc_error", "ksw_bounds_error", "ksw_sliced_long", "ksw_late_accumulator",
              "ksw_kill_alu_wait", "ksw_kill_transform"]
PLANS = ["ksw_field_faults", "ksw_digits", "ksw_levels", "ksw_sliced"]
if ksw_tests.LONG:
    TESTS += LONG_TESTS
    PLANS += ["ksw_sliced_long"]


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
