"""Transforms of top operands and of many contexts at once on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["top_operands", "many_contexts"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase)
