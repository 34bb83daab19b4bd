"""pytest entry for the element-wise unit tests of the full build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import alu_bench  # noqa: E402


def test_alu_full():
    alu_bench.run_build("full", alu_bench.TESTS)
