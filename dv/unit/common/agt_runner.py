"""Verilator builds and cocotb runs shared by the unit tests."""

import fcntl
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"

# Random initial state, assertions on, default C++ optimisation. Large
# combinational functions are split, because the compiler takes minutes on a
# single function of a full-build datapath.
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-j",
    "0",
    "--output-split-cfuncs",
    "2000",
]
PLUSARGS = ["+verilator+rand+reset+2", "+verilator+seed+11"]


def rtl(*names):
    return [RTL / name for name in names]


# agt_cmd with its sequencers, for the benches of agt_cmd and of its KEYSWITCH tasks
CMD_SOURCES = rtl(
    "pkg/agt_pkg.sv",
    "common/agt_fifo.sv",
    "common/agt_ram_1r1w.sv",
    "common/agt_rr_arb.sv",
    "common/agt_hold_mux.sv",
    "cmd/agt_cmd_pkg.sv",
    "cmd/agt_cmd_ring.sv",
    "cmd/agt_cmd_disp.sv",
    "cmd/agt_cmd_alloc.sv",
    "cmd/agt_cmd_issue.sv",
    "cmd/agt_cmd_plan.sv",
    "cmd/agt_ksw_size.sv",
    "cmd/agt_ksw_setup.sv",
    "cmd/agt_ksw.sv",
    "cmd/agt_ksw_pass.sv",
    "cmd/agt_cmd_seq_const.sv",
    "cmd/agt_cmd_seq_fault.sv",
    "cmd/agt_cmd_seq_data.sv",
    "cmd/agt_cmd_seq_slots.sv",
    "cmd/agt_cmd_seq.sv",
    "cmd/agt_cmd_const.sv",
    "cmd/agt_cmd_end.sv",
    "cmd/agt_cmd_open.sv",
    "cmd/agt_cmd.sv",
)


# Folders held by this process, from a build to the end of its run
_HELD = {}


def hold(name):
    """Lock build/<name> against builds of other processes until release(name).

    pytest-xdist may run two entries that share a folder at once, and a rebuild
    under a running simulation fails on a busy binary or a stale header.
    """
    if name in _HELD:
        return
    path = ROOT / "build" / f"{name}.runlock"
    path.parent.mkdir(parents=True, exist_ok=True)
    handle = path.open("w")
    fcntl.flock(handle, fcntl.LOCK_EX)
    _HELD[name] = handle


def release(name):
    handle = _HELD.pop(name, None)
    if handle is not None:
        handle.close()


def build(name, sources, toplevel, defines=None):
    """Build one configuration into build/<name> and return its runner."""
    hold(name)
    runner = get_runner("verilator")
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=ROOT / "build" / name,
            build_args=BUILD_ARGS,
            defines=defines or {},
            timescale=("1ns", "1ps"),
        )
    except BaseException:
        release(name)
        raise
    return runner


def run(runner, name, toplevel, test_module, seed, testcase=None, test_dirs=()):
    """Run cocotb tests against a build; failures raise under pytest."""
    for folder in test_dirs:
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))
    build_dir = ROOT / "build" / name
    hold(name)
    try:
        return runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            test_dir=build_dir,
            testcase=testcase,
            seed=seed,
            plusargs=PLUSARGS,
            results_xml=str(build_dir / f"{test_module}.xml"),
        )
    finally:
        release(name)
