"""Build and run of the transform datapath testbench, shared by both builds."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))

import unit_bench  # noqa: E402

SOURCES = unit_bench.sources([
    "ntt/agt_ntt_pkg.sv",
    "ntt/agt_mulred.sv",
    "ntt/agt_ntt_bfly.sv",
    "ntt/agt_ntt_ring.sv",
    "ntt/agt_ntt_addr.sv",
    "ntt/agt_ntt.sv",
    "ntt/agt_twid_derive.sv",
    "ntt/agt_twid_seed.sv",
    "ntt/agt_twid.sv",
    "perm/agt_perm_lanes.sv",
    "perm/agt_perm_turn.sv",
    "perm/agt_perm.sv",
], HERE / "agt_ntt_tb.sv")

TRANSFORM_TESTS = [
    "forward_inverse_each_n",
    "largest_operands",
    "mixed_degrees_back_to_back",
    "backpressure_and_contention",
    "reset_in_traffic",
    "pass_order",
    "sets_follow_copy",
]
RATE_TESTS = ["rate_forward", "rate_inverse", "rate_forward_smallest", "rate_inverse_smallest"]


def run_build(build, testcases):
    # AGT_BUILD_JOBS, when set, caps the compile jobs of this bench
    unit_bench.run_build("ntt", build, testcases, SOURCES, "agt_ntt_tb", "ntt_tests", seed=5,
                         test_dir=HERE, jobs=os.environ.get("AGT_BUILD_JOBS"))
