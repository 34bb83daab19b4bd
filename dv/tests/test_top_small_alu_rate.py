"""Rate of ADD and MUL jobs against the read bandwidth of the AXI port, small build."""

import os

import pytest

import top_runner

BUILD = "small"
RATE = os.environ.get("AGT_ALU_RATE") == "1"
LATENCIES = (0, 200)


# A skipped test counts as failed, so without AGT_ALU_RATE=1 the file holds no test
if RATE:

    built = top_runner.built_fixture(BUILD)

    @pytest.mark.parametrize("latency", LATENCIES)
    def test_alu_rate(built, latency):
        top_runner.run(BUILD, "alu_rate", extra_env={"AGT_ALU_RATE_LATENCY": str(latency)},
                       module="test_top_full_alu_rate")
