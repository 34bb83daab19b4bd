"""pytest entry for the transform datapath tests of the small build.

Each build has its own file, so the two compile in parallel under xdist.
"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ntt_bench  # noqa: E402


def test_transforms_small():
    ntt_bench.run_build("small", ntt_bench.TRANSFORM_TESTS)


def test_rate_small():
    ntt_bench.run_build("small", ntt_bench.RATE_TESTS)
