"""pytest entry for the common block tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import agt_runner  # noqa: E402

SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "common/agt_secded_pkg.sv",
    "common/agt_secded_enc.sv",
    "common/agt_secded_dec.sv",
    "common/agt_fifo.sv",
    "common/agt_rr_arb.sv",
) + [HERE / "tb_common.sv"]


def test_common():
    runner = agt_runner.build("common_unit", SOURCES, "tb_common")
    agt_runner.run(runner, "common_unit", "tb_common", "common_tests", seed=1, test_dirs=[HERE])
