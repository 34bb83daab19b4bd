"""pytest entry: the synthesized agt_top netlist of the small build, made by syn/netlist.sh."""

import os
import re
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import top_runner  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

BUILD = "small"
WORK = Path(os.environ.get("AGT_NETLIST_WORK", ROOT / "build" / f"syn_{BUILD}_agt_top"))
BASE = WORK / "results" / "asap7" / f"agt_top_{BUILD}" / "base"
SIM_DIR = ROOT / "build" / f"netlist_{BUILD}"
BUILD_JOBS = os.environ.get("AGT_BUILD_JOBS", str(len(os.sched_getaffinity(0))))


def netlist_files():
    """The netlist, its lanes, the macro models and the platform's cell models."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        pytest.fail("FLOW_HOME is not set, so the ASAP7 cell models cannot be found")
    cells = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    files = [BASE / "1_2_yosys.v", BASE / "netlist_lanes.v"]
    files += sorted((ROOT / "syn" / "models").glob("fakeregfile_*.sv"))
    files += sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    for path in files:
        if not path.is_file():
            pytest.fail(f"{path} is missing (make netlist-check makes the netlist)")
    return files


def port_params():
    """Port widths and control bit positions of the build, from the package."""
    directory = SIM_DIR / "ports"
    directory.mkdir(parents=True, exist_ok=True)
    subprocess.run(
        ["verilator", "--binary", "--quiet", "-Wno-fatal", "-DAGT_BUILD_SMALL", "-Mdir", str(directory),
         "--top-module", "agt_netlist_ports", str(ROOT / "rtl" / "pkg" / "agt_pkg.sv"),
         str(HERE / "agt_netlist_ports.sv")],
        check=True, capture_output=True, text=True)
    result = subprocess.run([str(directory / "Vagt_netlist_ports")], check=True, capture_output=True,
                            text=True)
    lines = [line for line in result.stdout.splitlines() if line.startswith("localparam")]
    if len(lines) != 13:
        pytest.fail(f"agt_netlist_ports printed {len(lines)} of 13 port figures:\n{result.stdout}")
    header = SIM_DIR / "agt_netlist_ports.vh"
    header.write_text("\n".join(lines) + "\n")
    return header


def test_reset_known():
    """From X in Icarus, every control output is known at and after the release of reset."""
    files = netlist_files()
    header = port_params()
    binary = SIM_DIR / "reset_tb.vvp"
    subprocess.run(
        ["iverilog", "-g2012", "-gno-specify", "-o", str(binary), "-I", str(header.parent),
         "-s", "agt_netlist_reset_tb", str(HERE / "agt_netlist_reset_tb.v")] + [str(f) for f in files],
        check=True)
    result = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True)
    (SIM_DIR / "reset_tb.log").write_text(result.stdout + result.stderr)
    verdict = re.findall(r"^netlist reset check: (\w+)", result.stdout, re.M)
    assert result.returncode == 0 and verdict == ["pass"], result.stdout[-4000:] + result.stderr[-2000:]


def test_ntt_job():
    """One NTT job from doorbell to status write-back, checked against the model, on the netlist."""
    files = netlist_files()
    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / "rtl" / "pkg" / "agt_pkg.sv", ROOT / "dv" / "tb" / "agt_tb_top.sv"] + files,
        build_args=["--build-jobs", BUILD_JOBS, "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
                    "-Wno-UNOPTFLAT", "-Wno-PINMISSING", "-Wno-IMPLICIT"] + top_runner.BUILD_ARGS,
        defines={"AGT_BUILD_SMALL": 1, "AGT_NETLIST": 1},
        hdl_toplevel=top_runner.TOPLEVEL,
        build_dir=SIM_DIR,
        timescale=("1ns", "1ps"),
    )
    results = SIM_DIR / "results"
    results.mkdir(exist_ok=True)
    runner.test(
        test_module="top_tests",
        hdl_toplevel=top_runner.TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase="single_ntt",
        build_dir=SIM_DIR,
        test_dir=results,
        seed=top_runner.SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{top_runner.SEED % 1000 + 1}"],
        extra_env={"AGT_BUILD": BUILD, "AGT_RESULTS_DIR": str(SIM_DIR)},
        results_xml=str(results / "single_ntt.xml"),
    )
