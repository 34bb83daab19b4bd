"""Multiplier utilization, phase lengths and prefetch efficiency of one KEYSWITCH, full build.

The cocotb test in this file serves both builds. It runs only when AGT_KSW_RATE=1,
because the job at the largest N takes a long time to simulate. The targets are
reported, not asserted. A wrong result fails the test.
"""

import os
import sys
from pathlib import Path

import cocotb
import pytest

import top_runner

BUILD = "full"
RATE = os.environ.get("AGT_KSW_RATE") == "1"
ROOT = Path(__file__).resolve().parents[2]
REPORT = ROOT / "build" / "reports" / "ksw_rate.txt"
LATENCY = 200
DATA_BASE = 0x0000_3A00_0000_0000
RING_BASE = 0x0000_3B00_0000_0000
UTILIZATION_TARGET = 0.70
PREFETCH_TARGET = 0.90
DEGREE_CAP = 16

# Shapes of the measurement, (log N, l = Q, alpha, K)
SHAPES = {"full": (16, 48, 16, 16), "small": (14, 24, 8, 8)}

async def watch_phases(dut, env, segments):
    """Appends (cycle, value) at every change of ksw_phase."""
    probe = dut.ksw_phase
    segments.append((env.cycle, int(probe.value)))
    while True:
        await probe.value_change
        segments.append((env.cycle, int(probe.value)))


def phase_rows(segments, start, end):
    """Cycles spent under each probe value between start and end, in order of first entry."""
    from ksw_tests import phase_label

    rows = {}
    marks = [(max(cycle, start), value) for cycle, value in segments if cycle < end]
    marks.append((end, None))
    for (cycle, value), (next_cycle, _) in zip(marks, marks[1:]):
        if next_cycle > cycle:
            label = phase_label(value)
            rows[label] = rows.get(label, 0) + next_cycle - cycle
    return rows


def write_report(build_name, lines):
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    kept = []
    if REPORT.exists():
        kept = [line for line in REPORT.read_text().splitlines()
                if f"build={build_name} " not in line]
    REPORT.write_text("\n".join(kept + lines) + "\n")


@cocotb.test(timeout_time=40_000_000, timeout_unit="us")
async def ksw_rate(dut):
    """One KEYSWITCH at the measurement shape, timed from the doorbell to the status write."""
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    import ksw_budget
    from agt_env import AxiProfile, Env
    from agt_model.host import (keyswitch_descriptor, keyswitch_layout, keyswitch_placements,
                                make_params, random_limbs)
    from agt_model.keys import SwitchingCase
    from agt_model.memory import limb_bytes

    env = Env(dut, 71)
    await env.start(AxiProfile.fixed(LATENCY))
    build = env.build
    log_n, limbs, alpha, special = SHAPES[build.name]
    params = make_params(build, log_n, limbs, special)
    await env.program_slot(0, params)
    await env.wait_commit(0, 4000)
    await env.setup_ring(0, RING_BASE, bind=0)
    case = SwitchingCase(params, alpha, 71)
    source = random_limbs(case.rng, params, limbs)
    addresses, _ = keyswitch_layout(params, limbs, alpha, DATA_BASE, gap=limb_bytes(log_n))
    for address, rows in keyswitch_placements(params, limbs, alpha, addresses, source, case.key):
        env.place_limbs(address, rows)
    job = keyswitch_descriptor(limbs, alpha, addresses)

    # Probes of the testbench top; a missing probe fails the test
    issued_before = int(dut.pf_issued.value)
    claimed_before = int(dut.pf_claimed.value)
    dropped_before = int(dut.pf_dropped.value)
    segments = []
    watcher = cocotb.start_soon(watch_phases(dut, env, segments))

    await env.submit(0, [job])
    doorbell = env.cycle
    await env.wait_idle(60_000_000, settle=4)
    end = env.ends[-1][3]
    watcher.cancel()
    issued = int(dut.pf_issued.value) - issued_before
    claimed = int(dut.pf_claimed.value) - claimed_before
    dropped = int(dut.pf_dropped.value) - dropped_before
    # Largest degree of a table hit since reset, and the job is the first one
    degree_max = int(dut.pf_degree_max.value)
    cycles = end - doorbell

    budget_build = ksw_budget.BUILDS[build.name]
    shape = ksw_budget.Shape(log_n, limbs, alpha, special, LATENCY)
    products = ksw_budget.useful_products(budget_build, shape)
    useful = sum(products.values())
    utilization = useful / (budget_build.lanes * cycles)
    budget = ksw_budget.evaluate(budget_build, shape)
    efficiency = claimed / issued if issued else 0.0

    tag = (f"KSW_RATE build={build.name} N=2^{log_n} l={limbs} alpha={alpha} K={special} "
           f"dnum={-(-limbs // alpha)} latency={LATENCY}")
    lines = [
        f"{tag} cycles={cycles} budget_cycles={budget['total']}",
        f"{tag} utilization={100 * utilization:.1f}% target={100 * UTILIZATION_TARGET:.0f}% "
        f"useful_products={useful} lanes={budget_build.lanes} "
        f"budget_utilization={100 * budget['utilization']:.1f}%",
        f"{tag} prefetch issued={issued} claimed={claimed} efficiency={100 * efficiency:.1f}% "
        f"target={100 * PREFETCH_TARGET:.0f}% dropped_misses={dropped} "
        f"degree_max={degree_max} degree_cap={DEGREE_CAP}",
    ]
    for label, count in phase_rows(segments, doorbell, end).items():
        lines.append(f"{tag} measured_phase={label!r} cycles={count}")
    for phase in budget["phases"]:
        lines.append(f"{tag} budget_phase={phase['name']!r} cycles={phase['advance']}")
    for line in lines:
        print(line)
    write_report(build.name, lines)

    error = case.error(source, env.memory.read_limbs(addresses[2], log_n, limbs),
                       env.memory.read_limbs(addresses[3], log_n, limbs))
    if error > case.bound(limbs):
        env.error(f"switching error {error} above the bound {case.bound(limbs)}")
    await env.finish()


# A skipped test counts as failed, so without AGT_KSW_RATE=1 the file holds no test
if RATE:

    @pytest.fixture(scope="module")
    def built():
        top_runner.build(BUILD)

    def test_ksw_rate(built):
        top_runner.run(BUILD, "ksw_rate", module="test_top_full_ksw_rate")
