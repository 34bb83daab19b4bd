"""Build and run of the automorphism testbenches, shared by both builds."""

import sys
from pathlib import Path

import cocotb_tools.runner

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))

import agt_runner  # noqa: E402
import unit_bench  # noqa: E402

# Two compile jobs per build, so both builds can compile side by side. The
# make limit is the runner's own global, so it holds for every later build of
# this process.
JOBS = 2
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = JOBS

UNIT_SOURCES = unit_bench.sources([
    "ntt/agt_ntt_pkg.sv",
    "perm/agt_perm_turn.sv",
    "perm/agt_perm_auto_pkg.sv",
    "perm/agt_perm_omega.sv",
    "perm/agt_perm_auto_addr.sv",
    "perm/agt_perm_auto_tag.sv",
    "perm/agt_perm_auto_intake.sv",
    "perm/agt_perm_auto_wr.sv",
    "perm/agt_perm_auto.sv",
], HERE / "agt_perm_auto_tb.sv")

OMEGA_SOURCES = agt_runner.rtl("pkg/agt_pkg.sv", "perm/agt_perm_omega.sv") + [
    HERE / "agt_perm_omega_tb.sv"
]

UNIT_TESTS = [
    "every_galois_smallest_degree",
    "random_draws_every_degree",
    "several_sequencers_with_backpressure",
    "reset_in_traffic",
    "cycles_per_limb",
]
OMEGA_TESTS = ["affine_permutations"]


def run_unit(build_name, testcases):
    unit_bench.run_build("perm", build_name, testcases, UNIT_SOURCES, "agt_perm_auto_tb",
                         "perm_tests", seed=9, test_dir=HERE, jobs=JOBS)


def run_omega(build_name):
    unit_bench.run_build("perm_omega", build_name, OMEGA_TESTS, OMEGA_SOURCES,
                         "agt_perm_omega_tb", "omega_tests", seed=3, test_dir=HERE, jobs=JOBS,
                         build_env="AGT_PERM_BUILD")
