"""Builds the agt_csr and agt_param testbench once per build and runs the cocotb tests."""

from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
SOURCES = [
    ROOT / "rtl/pkg/agt_pkg.sv",
    ROOT / "rtl/common/agt_ram_1r1w.sv",
    ROOT / "rtl/common/agt_rr_arb.sv",
    ROOT / "rtl/common/agt_reset_sync.sv",
    ROOT / "rtl/param/agt_param.sv",
    ROOT / "rtl/csr/agt_csr_ctx.sv",
    ROOT / "rtl/csr/agt_csr.sv",
    HERE / "agt_csr_tb.sv",
]
SEEDS = {"full": 11, "small": 12}


@pytest.mark.parametrize("build", ["full", "small"])
def test_csr(build):
    build_dir = ROOT / "build" / f"csr_{build}"
    defines = ["+define+AGT_BUILD_SMALL"] if build == "small" else []
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel="agt_csr_tb",
        build_dir=build_dir,
        build_args=[*defines, "--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
                    "-j", "0"],
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="csr_tests",
        hdl_toplevel="agt_csr_tb",
        build_dir=build_dir,
        test_dir=HERE,
        results_xml=str(build_dir / "results.xml"),
        plusargs=["+verilator+rand+reset+2"],
        seed=SEEDS[build],
        extra_env={"AGT_BUILD": build, "PYTHONPATH": str(HERE)},
    )
    assert results.exists()
