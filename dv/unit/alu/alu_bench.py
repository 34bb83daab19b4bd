"""Build and run of the element-wise unit testbench, shared by both builds."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))

import unit_bench  # noqa: E402

SOURCES = unit_bench.sources([
    "ntt/agt_mulred.sv",
    "alu/agt_alu_pkg.sv",
    "alu/agt_alu_lanes.sv",
    "alu/agt_alu_fetch.sv",
    "alu/agt_alu_store.sv",
    "alu/agt_alu.sv",
], HERE / "agt_alu_tb.sv")

TESTS = [
    "every_subop",
    "modulus_widths",
    "table_values_across_buffers",
    "mixed_traffic",
    "reset_in_traffic",
    "faulted_read_completes",
    "latency_single",
    "rate_add",
    "rate_modswitch",
]


def run_build(build, testcases):
    unit_bench.run_build("alu", build, testcases, SOURCES, "agt_alu_tb", "alu_tests", seed=7,
                         test_dir=HERE)
