"""Review cases of the KEYSWITCH phase steps on the small build."""

import top_runner

import ksw_step_review_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["ksw_step_late_write", "ksw_step_late_older", "ksw_step_min_kill",
         "ksw_step_mout_kill", "ksw_step_kill_twice"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, TESTS, module="ksw_step_review_tests")
test_plan_on_model = top_runner.model_test(BUILD, ksw_step_review_tests,
                                           sorted(ksw_step_review_tests.PLANS))
