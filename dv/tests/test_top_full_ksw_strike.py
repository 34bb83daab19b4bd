"""KEYSWITCH kills and key read errors where phases, slices and jobs meet, full build."""

import top_runner

import ksw_strike_tests  # after top_runner, which puts the model on the path

BUILD = "full"


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, list(ksw_strike_tests.TESTS)),
                                  module="ksw_strike_tests")
test_plan_on_model = top_runner.model_test(
    BUILD, ksw_strike_tests, ksw_strike_tests.MODEL_SCENARIOS, plan=ksw_strike_tests.model_plan)
