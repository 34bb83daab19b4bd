"""Build and run of the base-conversion testbench, shared by both builds."""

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
    "bconv/agt_bconv_pkg.sv",
    "bconv/agt_bconv_intake.sv",
    "bconv/agt_bconv_recip.sv",
    "bconv/agt_bconv_mac.sv",
    "bconv/agt_bconv_red.sv",
    "bconv/agt_bconv_wbuf.sv",
    "bconv/agt_bconv.sv",
) + [HERE / "agt_bconv_tb.sv"]

BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}

TESTS = [
    "widths_and_edges",
    "group_sizes",
    "sequencers_back_to_back",
    "backpressure_and_contention",
    "crt_definition",
    "reset_in_traffic",
    "record_offsets",
    "rate",
]


def build_jobs(args):
    """The shared build arguments, with AGT_BUILD_JOBS compile jobs when it is set."""
    jobs = os.environ.get("AGT_BUILD_JOBS")
    if jobs is None:
        return list(args)
    index = args.index("-j")
    return args[:index + 1] + [jobs] + args[index + 2:]


def run_build(build, testcases):
    name = f"bconv_{build}"
    os.environ["AGT_BCONV_BUILD"] = build
    shared = agt_runner.BUILD_ARGS
    agt_runner.BUILD_ARGS = build_jobs(shared)
    try:
        runner = agt_runner.build(name, SOURCES, "agt_bconv_tb", defines=BUILDS[build])
    finally:
        agt_runner.BUILD_ARGS = shared
    agt_runner.run(runner, name, "agt_bconv_tb", "bconv_tests", seed=9, testcase=testcases,
                   test_dirs=[HERE])
