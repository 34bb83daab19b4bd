"""Interface specification rules without another test, on the small build."""

import pytest

import top_runner

BUILD = "small"
TESTS = ["apb_rules", "ring_rules", "check_rules", "intt_n_inv", "commit_rules",
         "same_cycle_writes", "bconv_record_zero", "bconv_sliced_destination",
         "ksw_unchecked_records", "event_order"]

@pytest.fixture(scope="module")
def built():
    top_runner.build(BUILD)


@pytest.mark.parametrize("testcase", TESTS)
def test_top(built, testcase):
    top_runner.run(BUILD, testcase, module="rules_tests")
