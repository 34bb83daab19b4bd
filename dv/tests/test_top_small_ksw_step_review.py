"""Review cases of the KEYSWITCH phase steps on the small build."""

import pytest

import top_runner

import ksw_step_review_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_step_late_write", "ksw_step_late_older", "ksw_step_min_kill",
         "ksw_step_mout_kill", "ksw_step_kill_twice"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", TESTS)
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="ksw_step_review_tests")


@pytest.mark.parametrize("testcase", sorted(ksw_step_review_tests.PLANS))
def test_plan_on_model(testcase):
    build = top_runner.model_build(BUILD)
    failures = ksw_step_review_tests.run_on_model(
        build, ksw_step_review_tests.PLANS[testcase](build))
    assert not failures, failures[:4]
