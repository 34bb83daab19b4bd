"""Test session rules shared by every testbench."""

import os
import re
import resource
import shutil
import uuid
from pathlib import Path

import cocotb_tools.runner
import pytest

ROOT = Path(__file__).resolve().parents[1]

# C++ compile jobs of a unit build: AGT_BUILD_JOBS, or the cores this process
# may run on, at most cocotb's four
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = min(
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS,
    int(os.environ.get("AGT_BUILD_JOBS", len(os.sched_getaffinity(0)))))

# Verilator's makefiles compile through ccache where it is installed. Every
# model of a run links the same runtime library, which then compiles once per
# set of flags instead of once per model, about 40 CPU-seconds each time.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")

COVERAGE = os.environ.get("AGT_COVERAGE") == "1"
COVERAGE_DATA = ROOT / "build" / "coverage" / "data"

# Long forms, left out of make test and make coverage by the marker
# expression "not long", each with the make target that runs it. A test can
# also carry @pytest.mark.long itself, and then the README names its target.
# The tests that AGT_KSW_LONG=1 or AGT_TENANTS=1 add are long forms as well.
LONG_FORMS = {
    # KEYSWITCH shapes and mid-job faults; the small build keeps ksw_sliced and ksw_kill
    "tests/test_top_full_ops_ksw.py::test_top[ksw_sliced]": "ksw-long",
    "tests/test_top_full_ops_ksw.py::test_top[ksw_levels]": "ksw-long",
    "tests/test_top_full_ops_ksw.py::test_top[ksw_kill]": "ksw-long",
    "tests/test_top_*_ops_ksw.py::test_top[ksw_key_error]": "ksw-long",
    "tests/test_top_*_ops_ksw.py::test_top[ksw_work_write_error]": "ksw-long",
    "tests/test_top_*_ops_ksw.py::test_top[ksw_ecc_error]": "ksw-long",
    "tests/test_top_*_ops_ksw.py::test_top[ksw_bounds_error]": "ksw-long",
    "tests/test_top_*_ops_ksw.py::*[ksw_sliced_long]": "ksw-long",
    # Digit overlap, in-place ModDown and two key switches of the full build; the
    # small build keeps them, and AGT_KSW_LONG=1 adds digit 1 and more shapes
    "tests/test_top_full_ksw_overlap.py::test_top[*": "ksw-long",
    # Strikes at a slice boundary and beside held special-limb writes run at the
    # build's largest N in both builds, and the full build's strikes all are long
    "tests/test_top_*_ksw_strike.py::test_top[ksw_strike_slice_*": "ksw-long",
    "tests/test_top_*_ksw_strike.py::test_top[ksw_strike_held_*": "ksw-long",
    "tests/test_top_full_ksw_strike.py::test_top[*": "ksw-long",
    # Each strike kind keeps one small-build shape in the per-landing set
    "tests/test_top_small_ksw_strike.py::test_top[ksw_strike_beside_key_error]": "ksw-long",
    "tests/test_top_small_ksw_strike.py::test_top[ksw_strike_dnum4_kill]": "ksw-long",
    "tests/test_top_small_ksw_strike.py::test_top[ksw_strike_levels_key_error]": "ksw-long",
    # The strikes at the last passes of a phase keep both kinds at a digit boundary, the
    # in-place ModDown's key error and the dnum 1 kill beside dnum 4 in the per-landing set
    "tests/test_top_small_ksw_strike.py::test_top[ksw_strike_in_place_key_error]": "ksw-long",
    "tests/test_top_small_ksw_strike.py::test_top[ksw_strike_in_place_moddown_kill]": "ksw-long",
    "tests/test_top_small_ksw_strike.py::test_top[ksw_strike_dnum1_beside_dnum4_key_error]":
        "ksw-long",
    "tests/test_top_small_ksw_strike.py::test_top[ksw_strike_dnum4_beside_dnum1_*": "ksw-long",
    "tests/test_top_full_ksw_strike.py::test_plan_on_model[slice]": "ksw-long",
    "tests/test_top_full_ksw_strike.py::test_plan_on_model[held]": "ksw-long",
    # The full build's bench of the KEYSWITCH dependency rules
    "unit/ksw/test_ksw_unit.py::test_ksw_unit[full]": "unit-long",
    "unit/ksw/test_ksw_unit.py::test_ksw_unit[small_long]": "unit-long",
    "unit/ksw/test_ksw_unit.py::test_ksw_unit[small_spread]": "unit-long",
    "unit/ksw/test_ksw_unit.py::test_ksw_plan[full]": "unit-long",
    "unit/ksw/test_ksw_rules_review.py::*[small_long-*": "unit-long",
    # Streaming review cases of the full build; the small build runs them all
    "tests/test_top_full_ops_ksw.py::test_top[ksw_late_accumulator]": "ksw-long",
    "tests/test_top_full_ops_ksw.py::test_top[ksw_kill_alu_wait]": "ksw-long",
    "tests/test_top_full_ops_ksw.py::test_top[ksw_kill_transform]": "ksw-long",
    "tests/test_top_full_ops_ksw.py::test_top[ksw_kill_ar_stall]": "ksw-long",
    # The new opcodes at every N of the full build; the small build keeps them
    "tests/test_top_full_ops_conv.py::test_top[rescale_both_domains]": "ops-long",
    "tests/test_top_full_ops_conv.py::test_top[modswitch_both_domains]": "ops-long",
    "tests/test_top_full_ops_auto.py::test_top[auto_coefficient]": "ops-long",
    # Every N and every field rule on the full build; alu_wide_and_top and the
    # agt_cmd unit bench keep both in make test, and the small build runs them whole
    "tests/test_top_full_ops_alu.py::test_top[alu_every_degree]": "ops-long",
    "tests/test_top_full_ops_faults.py::test_top[ops_field_faults]": "ops-long",
    # The full build's widest ALU job and BCONV shapes; the small build keeps both
    "tests/test_top_full_ops_alu.py::test_top[alu_wide_and_top]": "ops-long",
    "tests/test_top_full_ops_conv.py::test_top[bconv_shapes]": "ops-long",
    # Review cases of whole KEYSWITCH jobs at several shapes; the small build
    # keeps ksw_digits, ksw_levels and the review's stall and fault cases
    "tests/test_top_small_ksw_review.py::test_top[ksw_review_digits_alone]": "ksw-long",
    "tests/test_top_small_ksw_review.py::test_top[ksw_review_edge_shapes]": "ksw-long",
    "tests/test_top_small_ksw_review.py::test_top[ksw_review_table_limbs]": "ksw-long",
    # The key error of use case 3 on the small build, which keeps the kill
    "tests/test_top_small_usecases.py::test_top[uc3_key_error]": "ksw-long",
    # The full build's top level keeps one or two tests of each area in CI, and
    # the small build runs every one of these
    "tests/test_top_full_usecases.py::test_top[uc1_rotate]": "ksw-long",
    "tests/test_top_full_ops_ksw.py::test_top[ksw_field_faults]": "ksw-long",
    "tests/test_top_full_ops_ksw.py::test_top[ksw_beside_ntt]": "ksw-long",
    "tests/test_top_full_faults.py::test_top[stop_bound_bconv]": "full-long",
    "tests/test_top_full_faults.py::test_top[factor_keyswitch]": "full-long",
    "tests/test_top_full_faults.py::test_top[prefetch_key_limbs]": "full-long",
    "tests/test_top_full_faults.py::test_top[late_ecc_units]": "full-long",
    "tests/test_top_full_faults.py::test_top[checked_no_workspace]": "full-long",
    "tests/test_top_full_data.py::test_top[many_contexts]": "full-long",
    "tests/test_top_full_commit.py::test_top[stale_prefetch]": "full-long",
    "tests/test_top_full_commit.py::test_top[mixed_set_refused]": "full-long",
    # Kills of a transform at each build's largest N, and the full build's held writes
    "tests/test_top_*_stop.py::test_top[stop_kill_ntt_largest]": "full-long",
    "tests/test_top_full_stop.py::test_top[store_behind_pass_stream]": "full-long",
    "tests/test_top_full_stop.py::test_top[read_behind_held_write]": "full-long",
    "tests/test_top_full_tenants.py::test_reconfig_under_load": "tenants",
    "tests/test_top_full_tenants.py::test_pending_head_of_line": "tenants",
    "tests/test_top_full_tenants.py::test_kill_at_commit": "tenants",
    "tests/test_top_full_tenants.py::test_job_overlap": "tenants",
    # The KEYSWITCH schedule tests of the full build, and the small build's sliced one
    "tests/test_top_full_ksw_sched.py::test_top[*": "ksw-long",
    "tests/test_top_small_ksw_sched.py::test_top[ksw_sliced_single]": "ksw-long",
    # The small build's transform rate bench
    "unit/ntt/test_ntt_small.py::test_rate_small": "ntt-rate",
    # A large BCONV waiting, a figure of make tenants in both builds
    "tests/test_top_*_tenants.py::test_large_job_waiting": "tenants",
    # The full build's transform rates
    "unit/ntt/test_ntt_full.py::test_rate_full": "ntt-rate",
    # The full build's unit benches, except those of agt_strm and agt_cmd, whose
    # ports and job slots differ most between the builds. The full build's top
    # level runs every unit in CI
    "unit/*/test_*_full.py::test_*": "unit-long",
    "unit/cmd/test_cmd.py::test_cmd[full_narrow]": "unit-long",
    # The full build's limb context and stop bound review cases of agt_ntt
    "unit/ntt/test_ntt_review.py::test_*[full]": "unit-long",
    "unit/cmd/test_ksw_pass.py::test_ksw_pass[full]": "unit-long",
    "unit/csr/test_csr.py::test_csr[full]": "unit-long",
    "unit/spad/test_spad.py::test_spad*[full]": "unit-long",
    "unit/strm/test_strm_drops.py::test_strm_drops[full]": "unit-long",
    "unit/strm/test_strm_evict.py::test_strm_evict[full]": "unit-long",
    "unit/strm/test_strm_rate_*.py::*": "strm-rate",
}

# Items that run alone in their own simulator process, so pytest-xdist may
# spread them over workers. Every other item is marked to stay with the rest of
# its file. With pytest 9.2 and pytest-xdist 3.8 the marks do not reach the
# scheduler (the node ids get no group suffix), so the unit benches that share a
# build folder lock it themselves (agt_runner.hold). The tenant tests share
# figures only in their long form, which runs in one process, and
# test_ntt_rate_target reads the figures that test_top[ntt_rate] of its file
# writes.
INDEPENDENT = ["tests/test_top_*.py::test_top[*", "tests/test_top_*.py::test_plan_on_model[*"]
if os.environ.get("AGT_TENANTS") != "1":
    INDEPENDENT.append("tests/test_top_*_tenants.py::test_*")
GROUPED = ["tests/test_top_*.py::test_top[ntt_rate]"]

# Start order under --dist loadgroup, longest first by the simulator time of
# the last CI run. One test of the full build starts its Verilator build at
# once, and the longest small-build tests and unit benches keep the other
# workers busy meanwhile. Short tests come last, so that no worker runs a long
# test alone at the end while the others idle.
START_ORDER = [
    "tests/test_top_full_degree.py::test_top[every_ring_degree]",
    "unit/alu/test_alu_small.py::*",
    "tests/test_top_small_usecases.py::test_top[uc3_kill]",
    "tests/test_top_small_ops_ksw.py::test_top[ksw_sliced]",
    "tests/test_top_small_ops_alu.py::test_top[alu_wide_and_top]",
    "tests/test_top_small_tenants.py::test_fault_containment",
    "tests/test_top_small_ops_ksw.py::test_top[ksw_digits]",
    "tests/test_top_small_ksw_review.py::test_top[ksw_review_ring_release]",
    "tests/test_top_small_ops_ksw.py::test_top[ksw_kill]",
    "tests/test_top_small_ksw_overlap.py::test_top[*",
    "tests/test_top_small_ksw_strike.py::test_top[*",
    "tests/test_top_small_ops_auto.py::test_top[auto_evaluation]",
    "tests/test_top_small_usecases.py::test_top[uc1_rotate]",
    "tests/test_top_small_*",
    "unit/*",
    "formal/*",
    "tests/test_top_full_ops_faults.py::test_top[*",
    "tests/test_top_full_ops_auto.py::test_top[*",
    "tests/test_top_full_ops_ksw.py::test_top[*",
    "tests/test_top_full_control.py::test_top[status_write_error]",
    "tests/test_top_full_tenants.py::*",
    "tests/test_top_full_*",
]


CPU_START = pytest.StashKey[float]()


def _matches(nodeid, patterns):
    """Node ids against patterns in which only * is special."""
    return any(re.fullmatch(re.escape(pattern).replace(r"\*", ".*"), nodeid) for pattern in patterns)


def pytest_configure(config):
    config.addinivalue_line("markers", "long: a long form, run by its own make target")


def pytest_collection_modifyitems(config, items):
    for item in items:
        if _matches(item.nodeid, LONG_FORMS):
            item.add_marker(pytest.mark.long)
        if not _matches(item.nodeid, INDEPENDENT) or _matches(item.nodeid, GROUPED):
            item.add_marker(pytest.mark.xdist_group(item.nodeid.split("::")[0]))

    def rank(item):
        for index, pattern in enumerate(START_ORDER):
            if _matches(item.nodeid, [pattern]):
                return index
        return len(START_ORDER)

    items.sort(key=rank)


def _cpu_seconds():
    """CPU time of this worker and of every simulator, build and tool it has waited for."""
    total = 0.0
    for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN):
        usage = resource.getrusage(who)
        total += usage.ru_utime + usage.ru_stime
    return total


# Each test's CPU seconds go into the JUnit results as the property cpu_seconds,
# counted from its setup, so a build that a test's fixture starts is charged to it

def pytest_runtest_setup(item):
    item.stash[CPU_START] = _cpu_seconds()


def pytest_runtest_teardown(item):
    if CPU_START in item.stash:
        spent = _cpu_seconds() - item.stash[CPU_START]
        item.user_properties.append(("cpu_seconds", f"{spent:.1f}"))


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    # A check that cannot run fails, so a skip is reported as a failure.
    # Expected failures are not skips and keep their own outcome.
    outcome = yield
    report = outcome.get_result()
    if report.skipped and not hasattr(report, "wasxfail"):
        reason = report.longrepr
        if isinstance(reason, tuple):
            reason = reason[2]
        report.outcome = "failed"
        report.longrepr = f"a skipped test fails: {reason}"


# Coverage builds

# Cover properties bound into a module, added to every build that compiles it
COVER_BINDS = {
    "alu/agt_alu_lanes.sv": "agt_cover_alu.sv",
    "cmd/agt_cmd_disp.sv": "agt_cover_disp.sv",
    "strm/agt_strm_pf.sv": "agt_cover_pf.sv",
    "top/agt_top.sv": "agt_cover_top.sv",
}
COVER_ARGS = ["--coverage-line", "--coverage-user"]
TOP_FILE_LISTS = ("agt_full.f", "agt_small.f")

# The full build's top level is built without coverage. Its instrumented model
# took the C++ compiler over half an hour, which CI cannot afford, and the small
# build's top level runs the same modules and the same cover files.
UNCOVERED_BUILDS = ("top_full", "top_full_threads2")


def cover_sources(arguments):
    """The cover files whose bound module is among a build's sources."""
    compiled = [str(argument) for argument in arguments]
    whole_top = any(argument.endswith(TOP_FILE_LISTS) for argument in compiled)
    found = []
    for module_file, cover_file in COVER_BINDS.items():
        if whole_top or any(argument.endswith("rtl/" + module_file) for argument in compiled):
            found.append(str(ROOT / "dv" / "cover" / cover_file))
    return found


def _coverage_build_command(original):
    def build_command(self):
        commands = original(self)
        if Path(self.build_dir).name in UNCOVERED_BUILDS:
            return commands
        verilate = commands[0]
        verilate[1:1] = COVER_ARGS
        verilate.extend(cover_sources(verilate))
        return commands

    return build_command


def _coverage_test_command(original):
    # Every simulator run writes its own data file, merged by make coverage
    def test_command(self):
        commands = original(self)
        if Path(self.build_dir).name in UNCOVERED_BUILDS:
            return commands
        name = f"{Path(self.build_dir).name}-{self.test_module}-{uuid.uuid4().hex[:12]}.dat"
        commands[0].append(f"+verilator+coverage+file+{COVERAGE_DATA / name}")
        return commands

    return test_command


if COVERAGE:
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    verilator = cocotb_tools.runner.Verilator
    verilator._build_command = _coverage_build_command(verilator._build_command)
    verilator._test_command = _coverage_test_command(verilator._test_command)
