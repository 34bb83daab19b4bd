"""Review cases of the KEYSWITCH streaming schedule on the small build."""

import top_runner

import ksw_review_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_review_digits_alone", "ksw_review_edge_shapes", "ksw_review_table_limbs",
         "ksw_review_ring_release", "ksw_review_accumulator_error",
         "ksw_review_stalled_kill", "ksw_review_beside_loads"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, TESTS, module="ksw_review_tests")
test_plan_on_model = top_runner.model_test(BUILD, ksw_review_tests, sorted(ksw_review_tests.PLANS))
