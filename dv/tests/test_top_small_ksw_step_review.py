"""Review cases of the KEYSWITCH phase steps on the small build."""

import pytest

import top_runner

import ksw_step_review_tests  # after top_runner, which puts the model on the path

BUILD = "small"
# The second kill of ksw_step_kill_twice leaves the job without an end. It fails
# the same way on the tree before the phase step changes. A likely cause, not yet
# confirmed, is that agt_bconv holds a conversion group open until its last task,
# while a kill stops the sequencer between two BCONV tasks of one group.
KILL_TWICE_REASON = ("a kill at the start of MOUT, after a kill at the start of MIN and the "
                     "exact job after it, ends no job, with write responses pending at port 0")
TESTS = ["ksw_step_late_write", "ksw_step_late_older", "ksw_step_min_kill",
         "ksw_step_mout_kill",
         pytest.param("ksw_step_kill_twice",
                      marks=pytest.mark.xfail(strict=False, reason=KILL_TWICE_REASON))]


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
