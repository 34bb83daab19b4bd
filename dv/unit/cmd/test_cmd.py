"""Builds agt_cmd per configuration and runs the cocotb tests against each build."""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent / "common"))

import agt_runner  # noqa: E402

SOURCES = agt_runner.CMD_SOURCES + [HERE / "tb_cmd.sv"]

UNIT_TESTS = [
    "single_ntt_job",
    "load_pairs_back_to_back",
    "every_opcode",
    "opcode_checks",
    "bconv_groups",
    "many_contexts",
    "doorbell_overflow",
    "job_check_faults",
    "read_error_mid_job",
    "spad_fault_mid_job",
    "write_and_status_errors",
    "kill_running_job",
    "kill_idle_context",
    "abort_waits_for_reads",
    "commit_pending_holds_dispatch",
    "kill_at_dispatch",
    "bind_at_dispatch",
    "commit_at_dispatch",
    "reset_mid_traffic",
    "random_mix",
    "sequencer_feeds_transform",
    "transform_defers_last_slot",
    "degree_switch_back_to_back",
    "every_degree_both_directions",
    "fetch_errors",
    "clear_meets_context_fault",
]

# The shared arguments with two compile jobs, as the build rules allow
BUILD_ARGS = [arg if previous != "-j" else "2"
              for previous, arg in zip([None] + agt_runner.BUILD_ARGS, agt_runner.BUILD_ARGS)]

# A scratchpad of 768 rows makes partitions contend and the largest N exceed it
NARROW_SPAD_ROWS = 768

CONFIGS = {
    "full": dict(build="full", spad_rows=None, tests=UNIT_TESTS, seed=21),
    "small": dict(build="small", spad_rows=None, tests=UNIT_TESTS, seed=22),
    "full_narrow": dict(build="full", spad_rows=NARROW_SPAD_ROWS,
                        tests=["partition_wait_and_capacity", "waiting_job_age_bound"], seed=23),
    "small_narrow": dict(build="small", spad_rows=NARROW_SPAD_ROWS,
                         tests=["partition_wait_and_capacity", "waiting_job_age_bound"], seed=24),
    # Runs on the small build after its own tests, in the same worker under --dist loadfile
    "small_kill_scan": dict(build="small", spad_rows=None, tests=["kill_around_dispatch"], seed=25,
                            name="cmd_small"),
}

# Configurations whose tests fail on the design, each with its reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("config", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_FAILURES[name], strict=False))
    if name in KNOWN_FAILURES else name for name in CONFIGS
])
def test_cmd(config):
    cfg = CONFIGS[config]
    name = cfg.get("name", f"cmd_{config}")
    build_dir = ROOT / "build" / name
    defines = {"AGT_BUILD_SMALL": 1} if cfg["build"] == "small" else {}
    parameters = {"SPAD_ROWS": cfg["spad_rows"]} if cfg["spad_rows"] else {}
    # small and small_kill_scan share a folder, so the pair may not overlap
    agt_runner.hold(name)
    try:
        runner = get_runner("verilator")
        runner.build(
            sources=SOURCES,
            hdl_toplevel="tb_cmd",
            build_dir=build_dir,
            build_args=BUILD_ARGS,
            defines=defines,
            parameters=parameters,
            timescale=("1ns", "1ps"),
        )
        env = {"AGT_BUILD": cfg["build"], "PYTHONPATH": str(HERE)}
        if cfg["spad_rows"]:
            env["CMD_SPAD_ROWS"] = str(cfg["spad_rows"])
        runner.test(
            test_module="cmd_tests",
            hdl_toplevel="tb_cmd",
            build_dir=build_dir,
            test_dir=build_dir,
            # CMD_TESTS narrows a run to a comma-separated list of tests
            testcase=os.environ["CMD_TESTS"].split(",") if os.environ.get("CMD_TESTS") else cfg["tests"],
            seed=cfg["seed"],
            plusargs=agt_runner.PLUSARGS,
            extra_env=env,
            results_xml=str(build_dir / f"results_{config}.xml"),
        )
    finally:
        agt_runner.release(name)
