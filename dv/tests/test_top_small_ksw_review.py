"""Review cases of the KEYSWITCH streaming schedule on the small build."""

import pytest

import top_runner

import ksw_review_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_review_digits_alone", "ksw_review_edge_shapes", "ksw_review_table_limbs",
         "ksw_review_ring_release", "ksw_review_accumulator_error",
         "ksw_review_stalled_kill", "ksw_review_beside_loads"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", TESTS)
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="ksw_review_tests")


@pytest.mark.parametrize("testcase", sorted(ksw_review_tests.PLANS))
def test_plan_on_model(testcase):
    build = top_runner.model_build(BUILD)
    failures = ksw_review_tests.run_on_model(build, ksw_review_tests.PLANS[testcase](build))
    assert not failures, failures[:4]
