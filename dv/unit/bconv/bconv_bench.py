"""Build and run of the base-conversion testbench, shared by both builds."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))

import unit_bench  # noqa: E402

SOURCES = unit_bench.sources([
    "bconv/agt_bconv_pkg.sv",
    "bconv/agt_bconv_intake.sv",
    "bconv/agt_bconv_recip.sv",
    "bconv/agt_bconv_prod.sv",
    "bconv/agt_bconv_mac_lane.sv",
    "bconv/agt_bconv_mac.sv",
    "bconv/agt_bconv_red_est.sv",
    "bconv/agt_bconv_red_back.sv",
    "bconv/agt_bconv_red.sv",
    "bconv/agt_bconv_wbuf.sv",
    "bconv/agt_bconv.sv",
], HERE / "agt_bconv_tb.sv")

TESTS = [
    "widths_and_edges",
    "group_sizes",
    "sequencers_back_to_back",
    "backpressure_and_contention",
    "crt_definition",
    "reset_in_traffic",
    "record_offsets",
    "rate",
    "factor_faults",
]


def run_build(build, testcases):
    # AGT_BUILD_JOBS, when set, caps the compile jobs of this bench
    unit_bench.run_build("bconv", build, testcases, SOURCES, "agt_bconv_tb", "bconv_tests",
                         seed=9, test_dir=HERE, jobs=os.environ.get("AGT_BUILD_JOBS"))
