"""pytest entry for the landed-slot eviction test, both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))
sys.path.insert(0, str(HERE))

import agt_runner  # noqa: E402
from test_strm import BUILDS, SOURCES  # noqa: E402


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_strm_evict(build, monkeypatch):
    name = f"st_evict_{build}"
    arguments = list(agt_runner.BUILD_ARGS)
    arguments[arguments.index("-j") + 1] = "2"
    monkeypatch.setattr(agt_runner, "BUILD_ARGS", arguments)
    monkeypatch.setenv("AGT_STRM_BUILD", build)
    runner = agt_runner.build(name, SOURCES, "agt_strm_tb", defines=BUILDS[build])
    agt_runner.run(runner, name, "agt_strm_tb", "strm_evict_tests", seed=7,
                   test_dirs=[HERE, COMMON])
