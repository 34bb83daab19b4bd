"""pytest entry for the base-conversion tests of the full build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import bconv_bench  # noqa: E402


def test_bconv_full():
    bconv_bench.run_build("full", bconv_bench.TESTS)
