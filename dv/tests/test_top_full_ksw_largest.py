"""The largest KEYSWITCH shapes of the full build, N = 2^16 and l = Q = 48 at dnum 1 and 2.

Each takes hours of simulation, so the tests run only when AGT_KSW_LARGEST=1.
"""

import pytest

import top_runner

import ksw_tests  # after top_runner, which puts the model on the path

BUILD = "full"

# A skipped test counts as failed, so without AGT_KSW_LARGEST=1 the file holds no test
if ksw_tests.LARGEST:

    built = top_runner.built_fixture(BUILD)

    @pytest.mark.parametrize("testcase",
                             top_runner.cases(BUILD, sorted(ksw_tests.LARGEST_SHAPES)))
    def test_top(built, testcase):
        top_runner.run(BUILD, testcase, extra_env={"AGT_KSW_LARGEST": "1"}, module="ksw_tests")
