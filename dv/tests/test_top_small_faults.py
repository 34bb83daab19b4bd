"""Late scratchpad faults, table factors, aborted reads and the stop bound on the small build."""

import top_runner

BUILD = "small"
TESTS = ["late_ecc_store", "late_ecc_units", "factor_bconv", "factor_keyswitch",
         "prefetch_key_limbs", "checked_no_workspace", "stop_bound_bconv",
         "read_error_drain", "kill_drain"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="fault_tests",
                                  plusargs=["+agt_fault_hooks"])
