"""Transforms at every ring degree and limb count on the full build."""

import top_runner

BUILD = "full"
TESTS = ["every_ring_degree"]


built = top_runner.built_fixture(BUILD)
test_top = top_runner.design_test(BUILD, top_runner.cases(BUILD, TESTS))
