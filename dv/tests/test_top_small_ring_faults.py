"""Doorbell faults and CTRL.CLEAR_FAULT against context faults on the small build."""

import top_runner

BUILD = "small"
TESTS = ["doorbell_past_ring", "doorbell_job_pending", "clear_fault_status_b",
         "clear_fault_fetch_error"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ring_fault_tests")
