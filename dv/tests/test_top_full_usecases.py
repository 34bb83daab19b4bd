"""Use case acceptance on the full build: relinearization and rotation, fault containment.

Set AGT_KSW_LONG=1 for the fault containment tests, which stay out of make test here
like the other mid-job KEYSWITCH tests of this build.
"""

import pytest

import top_runner

import ksw_tests  # after top_runner, which puts the model on the path
import usecase_tests

BUILD = "full"
TESTS = ["uc1_relinearize", "uc1_rotate"]
LONG_TESTS = ["uc3_key_error", "uc3_kill"]
PLANS = ["uc1_relinearize", "uc1_rotate"]
if ksw_tests.LONG:
    TESTS += LONG_TESTS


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
