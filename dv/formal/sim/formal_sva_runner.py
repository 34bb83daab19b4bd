"""Verilator builds of the property wrappers, with their concurrent assertions on."""

import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
FORMAL = HERE.parent
sys.path.insert(0, str(HERE.parents[1] / "unit" / "common"))

import agt_runner  # noqa: E402

ROOT = agt_runner.ROOT
# Two compile jobs per build
BUILD_ARGS = [arg if arg != "0" else "2" for arg in agt_runner.BUILD_ARGS]
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

SOURCES = {
    "agt_fifo_check": ["common/agt_fifo.sv"],
    "agt_rr_arb_check": ["common/agt_rr_arb.sv"],
    "agt_cmd_alloc_check": ["pkg/agt_pkg.sv", "cmd/agt_cmd_pkg.sv", "cmd/agt_cmd_alloc.sv"],
    "agt_param_check": [
        "pkg/agt_pkg.sv",
        "common/agt_ram_1r1w.sv",
        "common/agt_rr_arb.sv",
        "param/agt_param.sv",
    ],
    "agt_strm_rd_port_check": [
        "pkg/agt_pkg.sv",
        "strm/agt_strm_pkg.sv",
        "common/agt_fifo.sv",
        "common/agt_rr_arb.sv",
        "common/agt_ram_1r1w.sv",
        "strm/agt_strm_rd_port.sv",
    ],
}

# Checkers that a wrapper instantiates beside its unit
CHECKERS = {"agt_strm_rd_port_check": ["agt_strm_route_check.sv"]}


def check(name, toplevel, testcase, seed, defines=None, parameters=None):
    """Build one wrapper into build/<name> and run one random test on it."""
    checkers = [FORMAL / name for name in CHECKERS.get(toplevel, [])]
    sources = agt_runner.rtl(*SOURCES[toplevel]) + checkers + [FORMAL / f"{toplevel}.sv"]
    build_dir = ROOT / "build" / name
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=BUILD_ARGS,
        defines=defines or {},
        parameters=parameters or {},
        timescale=("1ns", "1ps"),
    )
    agt_runner.run(
        runner, name, toplevel, "formal_sva_tests", seed=seed, testcase=testcase, test_dirs=[HERE]
    )
