"""pytest entry for the transform datapath tests of the full build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ntt_bench  # noqa: E402


def test_transforms_full():
    ntt_bench.run_build("full", ntt_bench.TRANSFORM_TESTS)


def test_rate_full():
    ntt_bench.run_build("full", ntt_bench.RATE_TESTS)
