"""pytest entry for the slot budget tests of agt_strm_share, both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))
sys.path.insert(0, str(HERE))

import agt_runner  # noqa: E402

SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "common/agt_rr_arb.sv",
    "strm/agt_strm_pkg.sv",
    "strm/agt_strm_share.sv",
)

BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_strm_share(build):
    name = f"strm_share_{build}"
    runner = agt_runner.build(name, SOURCES, "agt_strm_share", defines=BUILDS[build])
    agt_runner.run(runner, name, "agt_strm_share", "strm_share_tests", seed=7, test_dirs=[HERE, COMMON])
