"""Concurrent forms of the formal properties on the small build, under random stimulus."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import formal_sva_runner  # noqa: E402

SMALL = {"AGT_BUILD_SMALL": 1}


def test_cmd_alloc_small():
    formal_sva_runner.check(
        "formal_sva_alloc_small",
        "agt_cmd_alloc_check",
        "alloc_random",
        seed=17,
        defines=SMALL,
    )


def test_param_small():
    formal_sva_runner.check(
        "formal_sva_param_small",
        "agt_param_check",
        "param_random",
        seed=19,
        defines=SMALL,
    )


def test_strm_rd_port_small():
    formal_sva_runner.check(
        "formal_sva_strm_small",
        "agt_strm_rd_port_check",
        "strm_random",
        seed=21,
        defines=SMALL,
    )
