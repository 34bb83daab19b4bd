"""Late scratchpad faults, table factors, aborted reads and the stop bound on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["late_ecc_store", "late_ecc_units", "factor_bconv", "factor_keyswitch",
         "prefetch_key_limbs", "checked_no_workspace", "stop_bound_bconv",
         "read_error_drain", "kill_drain"]


@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", top_runner.cases(BUILD, TESTS))
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="fault_tests", plusargs=["+agt_fault_hooks"])
