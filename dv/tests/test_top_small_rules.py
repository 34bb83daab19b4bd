"""Interface specification rules without another test, on the small build."""

# The runner puts the model on the import path first
import top_runner  # noqa: I001
import rules_tests

BUILD = "small"
TESTS = ["apb_rules", "ring_rules", "check_rules", "intt_n_inv", "commit_rules",
         "same_cycle_writes", "bconv_record_zero", "bconv_sliced_destination",
         "ksw_unchecked_records", "event_order", "fetch_order", "failed_check_holds_slot",
         "ecc_corrected", "ecc_corrected_pair", "ecc_uncorrectable_pair",
         "ecc_clear_meets_pair", "ecc_mixed_vector", "ecc_read_run", "ecc_after_kill"]

built = top_runner.built_fixture(BUILD)
cases = top_runner.strict_cases(TESTS, rules_tests.KNOWN_FAILURES)
test_top = top_runner.design_test(BUILD, cases, module="rules_tests",
                                  plusargs=rules_tests.plusargs)
