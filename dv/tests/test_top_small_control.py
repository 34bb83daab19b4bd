"""Register, fault, kill and reset tests on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["register_map", "single_ntt", "bad_descriptors", "reset_in_traffic", "kill_contexts", "status_write_error"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase)
