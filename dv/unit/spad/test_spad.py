"""pytest entry for the scratchpad tests, both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))
sys.path.insert(0, str(HERE))

import agt_runner  # noqa: E402
from bankmap_check import test_bankmap, test_bankmap_rejects_unaligned_run  # noqa: E402,F401

SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "common/agt_secded_pkg.sv",
    "common/agt_secded_enc.sv",
    "common/agt_secded_dec.sv",
    "common/agt_ram_1r1w.sv",
    "common/agt_rr_arb.sv",
    "spad/agt_spad_bank.sv",
    "spad/agt_spad_rotate.sv",
    "spad/agt_spad.sv",
)

BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}


# One build per configuration and process, because building again into the
# same folder makes Verilator regenerate the precompiled header
_RUNNERS = {}


def spad_build(build):
    name = f"spad_{build}"
    if build not in _RUNNERS:
        _RUNNERS[build] = agt_runner.build(name, SOURCES, "agt_spad", defines=BUILDS[build])
    return _RUNNERS[build], name


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_spad(build):
    runner, name = spad_build(build)
    agt_runner.run(runner, name, "agt_spad", "spad_tests", seed=7, test_dirs=[HERE, COMMON])


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_spad_ports(build):
    runner, name = spad_build(build)
    agt_runner.run(runner, name, "agt_spad", "spad_port_tests", seed=7, test_dirs=[HERE, COMMON])
