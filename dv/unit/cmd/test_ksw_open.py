"""Builds the pass openings of every job slot per build and runs their cocotb tests."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import agt_runner  # noqa: E402

SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "cmd/agt_cmd_pkg.sv",
    "common/agt_rr_arb.sv",
    "common/agt_hold_mux.sv",
    "cmd/agt_ksw_pass.sv",
    "cmd/agt_cmd_open.sv",
) + [HERE / "tb_ksw_open.sv"]


@pytest.mark.parametrize("build", ["full", "small"])
def test_ksw_open(build, monkeypatch):
    name = f"ksw_open_{build}"
    defines = {"AGT_BUILD_SMALL": 1} if build == "small" else {}
    monkeypatch.setenv("AGT_BUILD", build)
    runner = agt_runner.build(name, SOURCES, "tb_ksw_open", defines=defines)
    agt_runner.run(runner, name, "tb_ksw_open", "ksw_open_tests", seed=37, test_dirs=[HERE])
