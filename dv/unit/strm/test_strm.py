"""pytest entry for the streaming unit tests, both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
FORMAL = HERE.parents[1] / "formal"
sys.path.insert(0, str(COMMON))
sys.path.insert(0, str(HERE))

import agt_runner  # noqa: E402

SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "common/agt_fifo.sv",
    "common/agt_ram_1r1w.sv",
    "common/agt_rr_arb.sv",
    "strm/agt_strm_pkg.sv",
    "strm/agt_strm_gearbox.sv",
    "strm/agt_strm_row_buf.sv",
    "strm/agt_strm_rd_port.sv",
    "strm/agt_strm_wr_port.sv",
    "strm/agt_strm_load.sv",
    "strm/agt_strm_store.sv",
    "strm/agt_strm_unpack.sv",
    "strm/agt_strm_pack.sv",
    "strm/agt_strm_pf.sv",
    "strm/agt_strm_dfetch.sv",
    "strm/agt_strm_swb.sv",
    "strm/agt_strm_wstream.sv",
    "strm/agt_strm_share.sv",
    "strm/agt_strm_rstream.sv",
    "strm/agt_strm_pull.sv",
    "strm/agt_strm_rpool.sv",
    "strm/agt_strm_ctrl.sv",
    "strm/agt_strm.sv",
) + [
    FORMAL / "agt_strm_route_check.sv",
    FORMAL / "agt_strm_deliver_check.sv",
    FORMAL / "agt_strm_route_bind.sv",
    HERE / "agt_strm_tb.sv",
]

BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}


# One build per configuration and worker. test_strm_read runs after test_strm
# in the same worker and takes its model, because building again into the
# same folder makes Verilator regenerate the precompiled header while make
# still uses the old one.
_RUNNERS = {}


def strm_build(build, monkeypatch):
    name = f"st_strm_{build}"
    if build not in _RUNNERS:
        arguments = list(agt_runner.BUILD_ARGS)
        arguments[arguments.index("-j") + 1] = "2"
        monkeypatch.setattr(agt_runner, "BUILD_ARGS", arguments)
        _RUNNERS[build] = agt_runner.build(name, SOURCES, "agt_strm_tb", defines=BUILDS[build])
    return _RUNNERS[build], name


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_strm(build, monkeypatch):
    runner, name = strm_build(build, monkeypatch)
    failures = []
    for module in ("strm_tests", "strm_slot_tests", "strm_queue_tests", "strm_pass_tests"):
        try:
            agt_runner.run(runner, name, "agt_strm_tb", module, seed=5, test_dirs=[HERE, COMMON])
        # A cocotb failure raises SystemExit, which must not stop the second module
        except (Exception, SystemExit) as error:  # noqa: BLE001
            failures.append(f"{module}: {error!r}")
    assert not failures, "; ".join(failures)


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_strm_read(build, monkeypatch):
    runner, name = strm_build(build, monkeypatch)
    agt_runner.run(runner, name, "agt_strm_tb", "strm_read_tests", seed=5, test_dirs=[HERE, COMMON])


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_strm_order(build, monkeypatch):
    runner, name = strm_build(build, monkeypatch)
    agt_runner.run(runner, name, "agt_strm_tb", "strm_order_tests", seed=5, test_dirs=[HERE, COMMON])
