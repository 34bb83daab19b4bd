"""Register, interrupt and request timing around job ends and kills on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["register_timing", "fault_timing", "context_fault_timing", "kill_timing",
         "first_completion_read"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="timing_tests")
