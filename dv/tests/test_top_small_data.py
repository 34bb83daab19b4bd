"""Transforms of top operands and of many contexts at once on the small build."""

import top_runner

BUILD = "small"
TESTS = ["top_operands", "many_contexts"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS))
