"""Builds agt_ksw_pass per build and runs its cocotb tests."""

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


@pytest.mark.parametrize("build", ["full", "small"])
def test_ksw_pass(build, monkeypatch):
    name = f"ksw_pass_{build}"
    defines = {"AGT_BUILD_SMALL": 1} if build == "small" else {}
    monkeypatch.setenv("AGT_BUILD", build)
    runner = agt_runner.build(name, SOURCES, "tb_ksw_pass", defines=defines)
    agt_runner.run(runner, name, "tb_ksw_pass", "ksw_pass_tests", seed=31, test_dirs=[HERE])
