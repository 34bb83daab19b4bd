"""Interface specification rules without another test, on the full build."""

import pytest

import top_runner

BUILD = "full"
TESTS = ["apb_rules", "ring_rules", "check_rules", "intt_n_inv", "commit_rules"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="rules_tests")
