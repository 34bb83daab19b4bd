"""Runs the KEYSWITCH review cases on the agt_cmd bench of the dependency rules."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import agt_runner  # noqa: E402

SOURCES = agt_runner.CMD_SOURCES

BUILD_ARGS = [arg if previous != "-j" else "1"
              for previous, arg in zip([None] + agt_runner.BUILD_ARGS, agt_runner.BUILD_ARGS)]

# The sliced shapes run at N = 2^14, so make unit-long runs them (-k small_long)
TESTS = ["ksw_review_two_forms", "ksw_review_late_kills",
         pytest.param("ksw_review_sliced_digits", id="small_long-ksw_review_sliced_digits")]


@pytest.mark.parametrize("testcase", TESTS)
def test_ksw_rules_review(testcase, monkeypatch):
    name = "ksw_unit_small"
    monkeypatch.setenv("AGT_BUILD", "small")
    monkeypatch.setattr(agt_runner, "BUILD_ARGS", BUILD_ARGS)
    runner = agt_runner.build(name, SOURCES + [HERE / "tb_ksw.sv"], "tb_ksw",
                              defines={"AGT_BUILD_SMALL": 1})
    agt_runner.run(runner, name, "tb_ksw", "ksw_rules_review_tests", seed=91, testcase=[testcase],
                   test_dirs=[HERE, HERE.parent / "cmd", HERE.parent / "common"])
