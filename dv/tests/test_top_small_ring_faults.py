"""Doorbell faults and CTRL.CLEAR_FAULT against context faults on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["doorbell_past_ring", "doorbell_job_pending", "clear_fault_status_b",
         "clear_fault_fetch_error"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="ring_fault_tests")
