"""pytest entry for the load stream rate and prefetch counters, full build."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))
sys.path.insert(0, str(HERE))

import agt_runner  # noqa: E402
from test_strm import BUILDS, SOURCES  # noqa: E402


def test_strm_rate_full(monkeypatch):
    arguments = list(agt_runner.BUILD_ARGS)
    arguments[arguments.index("-j") + 1] = "2"
    monkeypatch.setattr(agt_runner, "BUILD_ARGS", arguments)
    name = "st_rate_full"
    runner = agt_runner.build(name, SOURCES, "agt_strm_tb", defines=BUILDS["full"])
    agt_runner.run(runner, name, "agt_strm_tb", "strm_rate_tests", seed=5,
                   test_dirs=[HERE, COMMON])
