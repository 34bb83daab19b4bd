"""pytest entry for the limb context tests of the transform datapath."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ntt_bench  # noqa: E402
import unit_bench  # noqa: E402

TESTS = ["large_then_four_small", "contexts_reused_under_backpressure", "reset_with_four_limbs"]


STOP_TESTS = ["stop_bound_limbs_ahead"]


def run(build, tests):
    unit_bench.run_build("ntt", build, tests, ntt_bench.SOURCES, "agt_ntt_tb", "ntt_review_tests",
                         seed=5, test_dir=HERE, jobs=os.environ.get("AGT_BUILD_JOBS"))


@pytest.mark.parametrize("build", ["small", "full"])
def test_limb_contexts(build):
    run(build, TESTS)


@pytest.mark.parametrize("build", ["small", "full"])
def test_stop_bound_limbs_ahead(build):
    run(build, STOP_TESTS)
