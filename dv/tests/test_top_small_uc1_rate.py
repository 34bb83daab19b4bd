"""Use case 1 with every job slot busy on the small build, run by make uc1-rate.

The test runs only when AGT_UC1_RATE=1, because it runs the whole use case
twice, one context at a time and with every job slot at once.
"""

import os

import top_runner

import uc1_rate_tests  # after top_runner, which puts the model on the path

BUILD = "small"
RATE = os.environ.get("AGT_UC1_RATE") == "1"

# A skipped test counts as failed, so without AGT_UC1_RATE=1 the file holds no test
if RATE:

    built = top_runner.built_fixture(BUILD)

    def test_uc1_rate(built):
        top_runner.run(BUILD, "uc1_rate", module="uc1_rate_tests")

    def test_uc1_rate_plan_on_model():
        build = top_runner.model_build(BUILD)
        failures = uc1_rate_tests.run_on_model(build, uc1_rate_tests.rate_plan(build))
        assert not failures, failures[:4]
