"""Build and run of the transform datapath testbench, shared by both builds."""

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
    "ntt/agt_ntt_pkg.sv",
    "ntt/agt_mulred.sv",
    "ntt/agt_ntt_bfly.sv",
    "ntt/agt_ntt_ring.sv",
    "ntt/agt_ntt_addr.sv",
    "ntt/agt_ntt.sv",
    "ntt/agt_twid.sv",
    "perm/agt_perm_lanes.sv",
    "perm/agt_perm_turn.sv",
    "perm/agt_perm.sv",
) + [HERE / "agt_ntt_tb.sv"]

BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}

TRANSFORM_TESTS = [
    "forward_inverse_each_n",
    "largest_operands",
    "mixed_degrees_back_to_back",
    "backpressure_and_contention",
    "reset_in_traffic",
]
RATE_TESTS = ["rate_forward", "rate_inverse"]


def run_build(build, testcases):
    name = f"ntt_{build}"
    os.environ["AGT_NTT_BUILD"] = build
    runner = agt_runner.build(name, SOURCES, "agt_ntt_tb", defines=BUILDS[build])
    agt_runner.run(runner, name, "agt_ntt_tb", "ntt_tests", seed=5, testcase=testcases, test_dirs=[HERE])
