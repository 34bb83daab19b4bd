"""Concurrent forms of the formal properties on the full build, under random stimulus."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import formal_sva_runner  # noqa: E402


def test_cmd_alloc_full():
    formal_sva_runner.check("formal_sva_alloc_full", "agt_cmd_alloc_check", "alloc_random", seed=7)


def test_param_full():
    formal_sva_runner.check("formal_sva_param_full", "agt_param_check", "param_random", seed=9)


def test_strm_rd_port_full():
    formal_sva_runner.check(
        "formal_sva_strm_full",
        "agt_strm_rd_port_check",
        "strm_random",
        seed=11,
    )
