"""Rescale, mod-switch and base-conversion jobs on the full build."""

import pytest

import top_runner

import ops_tests  # after top_runner, which puts the model on the path

BUILD = "full"
TESTS = ["rescale_both_domains", "modswitch_both_domains", "bconv_shapes"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="ops_tests")


@pytest.mark.parametrize("testcase", TESTS)
def test_plan_on_model(testcase):
    build = top_runner.model_build(BUILD)
    failures = ops_tests.run_on_model(build, ops_tests.PLANS[testcase](build))
    assert not failures, failures[:4]
