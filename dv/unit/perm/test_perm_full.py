"""pytest entry for the automorphism unit and its network, full build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import perm_bench  # noqa: E402


def test_unit_full():
    perm_bench.run_unit("full", perm_bench.UNIT_TESTS)


def test_omega_full():
    perm_bench.run_omega("full")
