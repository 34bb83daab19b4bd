"""Use case acceptance on the small build: relinearization and rotation, fault containment."""

import pytest

import top_runner

import usecase_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["uc1_relinearize", "uc1_rotate", "uc3_key_error", "uc3_kill"]
PLANS = ["uc1_relinearize", "uc1_rotate"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="usecase_tests")


@pytest.mark.parametrize("testcase", PLANS)
def test_plan_on_model(testcase):
    build = top_runner.model_build(BUILD)
    failures = usecase_tests.run_on_model(build, usecase_tests.PLANS[testcase](build))
    assert not failures, failures[:4]
