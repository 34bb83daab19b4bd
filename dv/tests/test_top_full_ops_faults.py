"""Faults of the new opcodes on the full build, on the design and on the model alone."""

import top_runner

import ops_tests  # after top_runner, which puts the model on the path

BUILD = "full"
TESTS = ["ops_field_faults", "ops_data_errors"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS), module="ops_tests")
test_plan_on_model = top_runner.model_test(BUILD, ops_tests, TESTS)
