"""Use case acceptance on the small build: relinearization and rotation, fault containment."""

import top_runner

import usecase_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["uc1_relinearize", "uc1_rotate", "uc3_key_error", "uc3_kill"]
PLANS = ["uc1_relinearize", "uc1_rotate"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="usecase_tests")
test_plan_on_model = top_runner.model_test(BUILD, usecase_tests, PLANS)
