"""Kills of multi-limb transforms and stores beside KEYSWITCH write runs, on the full build."""

import pytest

import top_runner

BUILD = "full"
TESTS = ["stop_kill_ntt_smallest", "stop_kill_ntt_largest", "store_behind_pass_stream",
         "read_behind_held_write"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="stop_tests")
