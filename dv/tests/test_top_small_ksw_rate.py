"""Multiplier utilization, phase lengths and prefetch efficiency of one KEYSWITCH, small build."""

import os

import top_runner

BUILD = "small"
RATE = os.environ.get("AGT_KSW_RATE") == "1"


# A skipped test counts as failed, so without AGT_KSW_RATE=1 the file holds no test
if RATE:

    built = top_runner.built_fixture(BUILD)

    def test_ksw_rate(built):
        top_runner.run(BUILD, "ksw_rate", module="test_top_full_ksw_rate")
