"""pytest entry: the ASAP7 macro view of agt_ram_1r1w, one shape per test."""

import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "unit" / "common"))

import agt_runner  # noqa: E402

SOURCES = [
    ROOT / "rtl/common/agt_ram_1r1w_macro.sv",
    ROOT / "rtl/common/agt_ram_1r1w.sv",
    HERE / "fakeregfile_128x64.sv",
    HERE / "fakeregfile_64x64.sv",
    HERE / "fakeregfile_32x46.sv",
]

# Width and depth: a scratchpad bank (57 rows of 128x64), the write lane
# buffer (one row of 64x64), and three part-filled rows of 32x46
SHAPES = [(153, 7296), (512, 64), (70, 80)]


@pytest.mark.parametrize("width,depth", SHAPES)
def test_macro_view(width, depth):
    name = f"syn_macro_{width}x{depth}"
    build_dir = ROOT / "build" / name
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel="agt_ram_1r1w",
        build_dir=build_dir,
        build_args=agt_runner.BUILD_ARGS,
        defines={"AGT_ASAP7_MACROS": 1},
        parameters={"WIDTH": width, "DEPTH": depth},
        timescale=("1ns", "1ps"),
    )
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    runner.test(
        test_module="macro_tests",
        hdl_toplevel="agt_ram_1r1w",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
        plusargs=agt_runner.PLUSARGS,
        results_xml=str(build_dir / "macro_tests.xml"),
    )
