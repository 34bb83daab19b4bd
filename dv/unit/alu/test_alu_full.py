"""pytest entry for the element-wise unit tests of the full build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import alu_bench  # noqa: E402

# Every degree and modulus width on streams, which the small build runs per landing
FULL_LONG = ["stream_degrees_and_moduli"]


def test_alu_full():
    alu_bench.run_build("full", [name for name in alu_bench.TESTS if name not in FULL_LONG])


def test_alu_full_degrees():
    alu_bench.run_build("full", FULL_LONG)
