"""Interface specification rules without another test, on the full build.

Set AGT_RULES_LONG=1 for the tests that the small build runs in make test.
"""

import os

import top_runner

BUILD = "full"
TESTS = ["apb_rules", "ring_rules", "event_order"]
LONG_TESTS = ["check_rules", "intt_n_inv", "commit_rules", "same_cycle_writes",
              "bconv_record_zero", "bconv_sliced_destination", "ksw_unchecked_records"]
if os.environ.get("AGT_RULES_LONG") == "1":
    TESTS += LONG_TESTS

built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, TESTS, module="rules_tests")
