"""pytest entry for the element-wise unit tests of the small build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import alu_bench  # noqa: E402


def test_alu_small():
    alu_bench.run_build("small", alu_bench.TESTS)
