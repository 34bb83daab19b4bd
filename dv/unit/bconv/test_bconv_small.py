"""pytest entry for the base-conversion tests of the small build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import bconv_bench  # noqa: E402


def test_bconv_small():
    bconv_bench.run_build("small", bconv_bench.TESTS)
