"""Builds the top-level testbench once per build and runs cocotb tests against it."""

import fcntl
import hashlib
import json
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
TESTS = ROOT / "dv" / "tests"
MODEL = ROOT / "dv" / "model"
TOPLEVEL = "agt_tb_top"
SEED = 20261220

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-SYNCASYNCNET",
    "--public-depth", "1",
    # Split long functions, since unsplit ones of the full build's model ran to
    # 70,000 lines and gcc spent most of the build's time on them
    "--output-split-cfuncs", "2000",
]

# Compile jobs, outside the sources stamp so a local limit does not force a rebuild
# Verilator 5.052 compiles with two jobs when given 0, so the core count is passed.
# The count is that of the cores this process may run on, as taskset limits them.
BUILD_JOBS = os.environ.get("AGT_BUILD_JOBS", str(len(os.sched_getaffinity(0))))

# Simulation threads, opt-in for the long runs of the full build. A threaded
# model is built in its own folder, so it never replaces the plain one.
SIM_THREADS = int(os.environ.get("AGT_SIM_THREADS", "1") or "1")
THREAD_ARGS = ["--threads", str(SIM_THREADS)] if SIM_THREADS > 1 else []

# Tests that fail on the current RTL, by build, with the reason
KNOWN_ISSUES = {}

NTT_RATE_TARGET = 0.90

if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))


def _file_list(build):
    return ROOT / "rtl" / f"agt_{build}.f"


def _sources_stamp(build):
    digest = hashlib.sha256()
    for path in sorted((ROOT / "rtl").rglob("*")) + [ROOT / "dv" / "tb" / "agt_tb_top.sv"]:
        if path.is_file():
            digest.update(str(path).encode())
            digest.update(path.read_bytes())
    digest.update(" ".join(BUILD_ARGS + THREAD_ARGS).encode())
    digest.update(_file_list(build).read_bytes())
    # A coverage build differs from a plain one in its arguments and cover files
    if os.environ.get("AGT_COVERAGE") == "1" and build == "small":
        for path in sorted((ROOT / "dv" / "cover").glob("*.sv")):
            digest.update(str(path).encode())
            digest.update(path.read_bytes())
    return digest.hexdigest()


def _runner():
    """The Verilator runner, building with the testbench's ports public only.

    The stock command marks every signal public, which makes the generated model of
    the full build too large to compile in reasonable time. The tests only touch the
    wrapper's ports.
    """
    base = type(get_runner("verilator"))

    class Runner(base):
        def _build_command(self):
            commands = super()._build_command()
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
            # The C++ compile takes the same job count, not cocotb's cap of four,
            # because the full build's compile is the longest step of make test
            make = commands[1]
            make[make.index("-j") + 1] = BUILD_JOBS
            return commands

    return Runner()


def build_dir(build):
    suffix = f"_threads{SIM_THREADS}" if THREAD_ARGS else ""
    return ROOT / "build" / f"top_{build}{suffix}"


def build(build):
    """Verilates the testbench unless the sources are unchanged since the last build."""
    directory = build_dir(build)
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = _sources_stamp(build)
        stamp_file = directory / "sources.sha256"
        binary = directory / TOPLEVEL
        if binary.exists() and stamp_file.exists() and stamp_file.read_text() == stamp:
            return
        runner = _runner()
        runner.build(
            sources=[ROOT / "dv" / "tb" / "agt_tb_top.sv"],
            build_args=["-F", str(_file_list(build)), "--build-jobs", BUILD_JOBS] + BUILD_ARGS
            + THREAD_ARGS,
            hdl_toplevel=TOPLEVEL,
            build_dir=directory,
            timescale=("1ns", "1ps"),
        )
        stamp_file.write_text(stamp)


def run(build, testcase, extra_env=None, module="top_tests", plusargs=()):
    """Runs one cocotb test of a test module in its own simulator process."""
    directory = build_dir(build)
    results = directory / "results"
    results.mkdir(exist_ok=True)
    runner = get_runner("verilator")
    env = {"AGT_BUILD": build, "AGT_RESULTS_DIR": str(directory)}
    env.update(extra_env or {})
    runner.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        build_dir=directory,
        test_dir=results,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED % 1000 + 1}", *plusargs],
        extra_env=env,
        results_xml=str(results / f"{testcase}.xml"),
    )


def cases(build, names):
    """Test names as pytest parameters, known issues marked as expected failures."""
    marked = []
    for name in names:
        reason = KNOWN_ISSUES.get((build, name))
        if reason is None:
            marked.append(name)
        else:
            marked.append(pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=reason)))
    return marked


def strict_cases(names, failures):
    """Test names as pytest parameters, each of failures a strict expected failure."""
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=failures[name]))
            if name in failures else name for name in names]


def built_fixture(build_name):
    """The module fixture that verilates a build before the first test of a file needs it."""
    @pytest.fixture(scope="module")
    def built():
        build(build_name)

    return built


def design_test(build_name, testcases, module="top_tests", plusargs=()):
    """A file's test_top, each cocotb test of testcases in its own simulator run.

    plusargs can also be a function of the test name.
    """
    @pytest.mark.parametrize("testcase", testcases)
    def test_top(built, testcase):
        arguments = plusargs(testcase) if callable(plusargs) else plusargs
        run(build_name, testcase, module=module, plusargs=arguments)

    return test_top


def model_test(build_name, tests, names, plan=None):
    """A file's test_plan_on_model, each named plan of a test module run on the model alone.

    plan(build, name) gives the plan, by default the module's PLANS entry.
    """
    @pytest.mark.parametrize("testcase", names)
    def test_plan_on_model(testcase):
        build = model_build(build_name)
        steps = plan(build, testcase) if plan else tests.PLANS[testcase](build)
        failures = tests.run_on_model(build, steps)
        assert not failures, failures[:4]

    return test_plan_on_model


def check_ntt_rate(build):
    """The utilization that the last ntt_rate run measured, against the target."""
    figures = json.loads((build_dir(build) / "ntt_rate.json").read_text())
    for direction, figure in figures.items():
        assert figure["utilization"] >= NTT_RATE_TARGET, f"{direction}: {figure}"


def model_build(build):
    """The model's figures of a build."""
    from agt_model.block import BUILDS  # the model's path is set above
    return BUILDS[build]
