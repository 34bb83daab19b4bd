"""Transforms at every ring degree and limb count on the small build."""

import top_runner

BUILD = "small"
TESTS = ["every_ring_degree"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS))
