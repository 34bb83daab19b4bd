"""Interface specification rules without another test, on the full build.

Set AGT_RULES_LONG=1 for the tests that the small build runs in make test.
"""

import os

# The runner puts the model on the import path first
import top_runner  # noqa: I001
import rules_tests

BUILD = "full"
TESTS = ["apb_rules", "ring_rules", "event_order", "fetch_order", "failed_check_holds_slot",
         "ecc_corrected", "ecc_corrected_pair", "ecc_uncorrectable_pair",
         "ecc_clear_meets_pair", "ecc_mixed_vector", "ecc_read_run", "ecc_after_kill"]
LONG_TESTS = ["check_rules", "intt_n_inv", "commit_rules", "same_cycle_writes",
              "bconv_record_zero", "bconv_sliced_destination", "ksw_unchecked_records"]
if os.environ.get("AGT_RULES_LONG") == "1":
    TESTS += LONG_TESTS

built = top_runner.built_fixture(BUILD)
cases = top_runner.strict_cases(TESTS, rules_tests.KNOWN_FAILURES)
test_top = top_runner.design_test(BUILD, cases, module="rules_tests",
                                  plusargs=rules_tests.plusargs)
