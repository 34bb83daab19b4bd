"""KEYSWITCH one-digit shapes, ModDown in place and faults, random shapes, full build.

AGT_KSW_SEED sets the draw of ksw_random_shapes, and AGT_KSW_LONG=1 adds phases and
a sliced shape to it.
"""

import pytest

import top_runner

import ksw_sched_tests  # after top_runner, which puts the model on the path

BUILD = "full"
TESTS = ["ksw_single_digit", "ksw_sliced_single", "ksw_sched_in_place", "ksw_sched_two_at_once",
         "ksw_random_shapes", "ksw_moddown_kill", "ksw_moddown_read_errors",
         "ksw_moddown_single_digit"]
PLANS = ["ksw_single_digit", "ksw_sliced_single", "ksw_sched_in_place",
         "ksw_sched_two_at_once", "ksw_random_shapes"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="ksw_sched_tests")


@pytest.mark.parametrize("testcase", PLANS)
def test_plan_on_model(testcase):
    build = top_runner.model_build(BUILD)
    failures = ksw_sched_tests.run_on_model(build, ksw_sched_tests.PLANS[testcase](build))
    assert not failures, failures[:4]
