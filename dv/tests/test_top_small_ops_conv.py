"""Rescale, mod-switch and base-conversion jobs on the small build."""

import top_runner

import ops_tests  # after top_runner, which puts the model on the path

BUILD = "small"
TESTS = ["rescale_both_domains", "modswitch_both_domains", "bconv_shapes"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ops_tests")
test_plan_on_model = top_runner.model_test(BUILD, ops_tests, TESTS)
