"""Random kills, faults, clears and doorbells on several contexts, full build."""

import pytest

import top_runner

BUILD = "full"
TESTS = ["stress_1", "stress_2", "stress_3"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="stress_tests")
