"""Interface specification rules without another test, on the small build."""

import top_runner

BUILD = "small"
TESTS = ["apb_rules", "ring_rules", "check_rules", "intt_n_inv", "commit_rules",
         "same_cycle_writes", "bconv_record_zero", "bconv_sliced_destination",
         "ksw_unchecked_records", "event_order"]

built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, TESTS, module="rules_tests")
