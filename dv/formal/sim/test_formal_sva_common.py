"""Concurrent forms of the formal properties of the common units, under random stimulus."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import formal_sva_runner  # noqa: E402


@pytest.mark.parametrize("depth", [1, 3, 4])
def test_fifo(depth):
    formal_sva_runner.check(
        f"formal_sva_fifo{depth}",
        "agt_fifo_check",
        "fifo_random",
        seed=depth,
        parameters={"DEPTH": depth, "DATA_W": 8},
    )


def test_rr_arb():
    formal_sva_runner.check(
        "formal_sva_arb5", "agt_rr_arb_check", "arb_random", seed=5, parameters={"N": 5}
    )
