"""Build and run of the element-wise unit testbench, shared by both builds."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))

import agt_runner  # noqa: E402

SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "common/agt_secded_pkg.sv",
    "common/agt_secded_enc.sv",
    "common/agt_secded_dec.sv",
    "common/agt_fifo.sv",
    "common/agt_ram_1r1w.sv",
    "common/agt_rr_arb.sv",
    "spad/agt_spad_bank.sv",
    "spad/agt_spad.sv",
    "ntt/agt_mulred.sv",
    "alu/agt_alu_pkg.sv",
    "alu/agt_alu_lanes.sv",
    "alu/agt_alu_fetch.sv",
    "alu/agt_alu_store.sv",
    "alu/agt_alu.sv",
) + [HERE / "agt_alu_tb.sv"]

BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}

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
    name = f"alu_{build}"
    os.environ["AGT_ALU_BUILD"] = build
    runner = agt_runner.build(name, SOURCES, "agt_alu_tb", defines=BUILDS[build])
    agt_runner.run(runner, name, "agt_alu_tb", "alu_tests", seed=7, testcase=testcases, test_dirs=[HERE])
