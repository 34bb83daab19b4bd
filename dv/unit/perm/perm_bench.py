"""Build and run of the automorphism testbenches, shared by both builds."""

import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
COMMON = HERE.parent / "common"
sys.path.insert(0, str(COMMON))

import agt_runner  # noqa: E402

# Two compile jobs per build, so both builds can compile side by side
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
BUILD_ARGS = list(agt_runner.BUILD_ARGS)
BUILD_ARGS[BUILD_ARGS.index("-j") + 1] = "2"

UNIT_SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "common/agt_secded_pkg.sv",
    "common/agt_secded_enc.sv",
    "common/agt_secded_dec.sv",
    "common/agt_fifo.sv",
    "common/agt_ram_1r1w.sv",
    "common/agt_rr_arb.sv",
    "spad/agt_spad_bank.sv",
    "spad/agt_spad.sv",
    "ntt/agt_ntt_pkg.sv",
    "perm/agt_perm_turn.sv",
    "perm/agt_perm_auto_pkg.sv",
    "perm/agt_perm_omega.sv",
    "perm/agt_perm_auto_addr.sv",
    "perm/agt_perm_auto_tag.sv",
    "perm/agt_perm_auto.sv",
) + [HERE / "agt_perm_auto_tb.sv"]

OMEGA_SOURCES = agt_runner.rtl("pkg/agt_pkg.sv", "perm/agt_perm_omega.sv") + [
    HERE / "agt_perm_omega_tb.sv"
]

BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}

UNIT_TESTS = [
    "every_galois_smallest_degree",
    "random_draws_every_degree",
    "several_sequencers_with_backpressure",
    "reset_in_traffic",
    "cycles_per_limb",
]
OMEGA_TESTS = ["affine_permutations"]


def build(name, sources, toplevel, defines):
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_dir=agt_runner.ROOT / "build" / name,
        build_args=BUILD_ARGS,
        defines=defines,
        timescale=("1ns", "1ps"),
    )
    return runner


def run_unit(build_name, testcases):
    name = f"perm_{build_name}"
    os.environ["AGT_PERM_BUILD"] = build_name
    runner = build(name, UNIT_SOURCES, "agt_perm_auto_tb", BUILDS[build_name])
    agt_runner.run(
        runner, name, "agt_perm_auto_tb", "perm_tests", seed=9, testcase=testcases, test_dirs=[HERE]
    )


def run_omega(build_name):
    name = f"perm_omega_{build_name}"
    os.environ["AGT_PERM_BUILD"] = build_name
    runner = build(name, OMEGA_SOURCES, "agt_perm_omega_tb", BUILDS[build_name])
    agt_runner.run(
        runner, name, "agt_perm_omega_tb", "omega_tests", seed=3, testcase=OMEGA_TESTS,
        test_dirs=[HERE],
    )
