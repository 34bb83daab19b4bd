"""Builds agt_ksw_pass per build and runs its phase step review cases one by one."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import agt_runner  # noqa: E402

SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "cmd/agt_cmd_pkg.sv",
    "cmd/agt_ksw_pass.sv",
) + [HERE / "tb_ksw_pass.sv"]

# Cases that fail on the current RTL, with the reason
FAILING = {
    "grant_in_step_cycle": "agt_ksw_pass takes a granted pass's earlier flag from older_i alone, so "
                           "a pass granted in the cycle of a phase step counts as of the new phase",
}
CASES = ["grant_before_step", "grant_in_step_cycle"]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=FAILING[name]))
    if name in FAILING else name for name in CASES])
@pytest.mark.parametrize("build", ["small"])
def test_ksw_pass_step_review(build, testcase, monkeypatch):
    name = f"ksw_pass_step_review_{build}"
    defines = {"AGT_BUILD_SMALL": 1} if build == "small" else {}
    monkeypatch.setenv("AGT_BUILD", build)
    runner = agt_runner.build(name, SOURCES, "tb_ksw_pass", defines=defines)
    agt_runner.run(runner, name, "tb_ksw_pass", "ksw_pass_step_review_tests", seed=51,
                   testcase=testcase, test_dirs=[HERE])
