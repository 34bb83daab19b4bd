"""Multiplier utilization, phase lengths and prefetch efficiency of one KEYSWITCH, full build.

The cocotb test in this file serves both builds. It runs only when AGT_KSW_RATE=1,
because the job at the largest N takes a long time to simulate. A wrong result
or a prefetch degree above its cap fails the test. The utilization target of the
full build is checked from the report by a test of its own.
"""

import os
import sys
import time
from pathlib import Path

import cocotb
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

# The context that runs NTT jobs beside the second KEYSWITCH, and its slot
OTHER_CTX = 1
OTHER_SLOT = 1
ALONE_WINDOW = 40000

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


def budget_rows(rows):
    """Measured probe cycles gathered into the budget's phases.

    The probe's TABLE, DIN and DOUT of digit j count as digit j, and
    MIN and MOUT of component c as ModDown acc c. Cycles outside every phase
    (dispatch and the status write) are kept apart.
    """
    from ksw_tests import PHASE_KINDS

    gathered = {}
    for label, count in rows.items():
        words = label.split()
        if words[0] == "TABLE":
            name = "digit 0"
        elif words[0] in ("DIN", "DOUT"):
            name = f"digit {words[1]}"
        elif words[0] in ("MIN", "MOUT"):
            name = f"ModDown acc{words[1]}"
        elif words[0] == PHASE_KINDS[7]:
            name = "outside phases"
        else:
            name = label
        gathered[name] = gathered.get(name, 0) + count
    return gathered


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
    from cocotb.triggers import ClockCycles

    from agt_model import desc as d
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

    budget_build = ksw_budget.BUILDS[build.name]
    shape = ksw_budget.Shape(log_n, limbs, alpha, special, LATENCY)
    useful = sum(ksw_budget.useful_products(budget_build, shape).values())
    tag = (f"KSW_RATE build={build.name} N=2^{log_n} l={limbs} alpha={alpha} K={special} "
           f"dnum={-(-limbs // alpha)} latency={LATENCY}")

    async def measured_job(beside):
        """One KEYSWITCH with the probes read around it, and its report lines."""
        from ksw_tests import wait_victim

        # Probes of the testbench top; a missing probe fails the test
        issued_before = int(dut.pf_issued.value)
        claimed_before = int(dut.pf_claimed.value)
        dropped_before = int(dut.pf_dropped.value)
        segments = []
        watcher = cocotb.start_soon(watch_phases(dut, env, segments))
        ends = len(env.ends)
        await env.submit(0, [job])
        doorbell = env.cycle
        started = time.monotonic()
        end = (await wait_victim(env, 0, ends, 60_000_000, "KEYSWITCH"))[3]
        wall = time.monotonic() - started
        watcher.cancel()
        issued = int(dut.pf_issued.value) - issued_before
        claimed = int(dut.pf_claimed.value) - claimed_before
        dropped = int(dut.pf_dropped.value) - dropped_before
        # Largest degree of a table hit since reset
        degree_max = int(dut.pf_degree_max.value)
        if degree_max > DEGREE_CAP:
            env.error(f"prefetch degree {degree_max} above its cap of {DEGREE_CAP}")
        cycles = end - doorbell
        utilization = useful / (budget_build.lanes * cycles)
        others = 1 if beside else 0
        slots = ksw_budget.pass_slots_beside(budget_build, others)
        budget = ksw_budget.evaluate(budget_build, shape, pass_slots=slots)
        # The same list schedule in the form the RTL runs
        budget_rtl = ksw_budget.evaluate(budget_build, shape, pass_slots=slots, form="rtl")
        rtl_phases = {phase["name"]: phase["advance"] for phase in budget_rtl["phases"]}
        efficiency = claimed / issued if issued else 0.0
        label = f"{tag} other_ntt_contexts={others}"
        lines = [
            f"{label} cycles={cycles} budget_cycles={budget['total']:.0f} "
            f"rtl_budget_cycles={budget_rtl['total']:.0f} "
            f"wall_s={wall:.0f} cycles_per_s={cycles / wall:.0f}",
            f"{label} utilization={100 * utilization:.1f}% target={100 * UTILIZATION_TARGET:.0f}% "
            f"useful_products={useful} lanes={budget_build.lanes} "
            f"budget_utilization={100 * budget['utilization']:.1f}% "
            f"rtl_budget_utilization={100 * budget_rtl['utilization']:.1f}%",
            f"{label} prefetch issued={issued} claimed={claimed} "
            f"efficiency={100 * efficiency:.1f}% target={100 * PREFETCH_TARGET:.0f}% "
            f"dropped_misses={dropped} degree_max={degree_max} degree_cap={DEGREE_CAP} "
            f"cap_reached={'yes' if degree_max == DEGREE_CAP else 'no'}",
        ]
        rows = phase_rows(segments, doorbell, end)
        for name, count in rows.items():
            lines.append(f"{label} measured_phase={name!r} cycles={count}")
        gathered = budget_rows(rows)
        for phase in budget["phases"]:
            count = gathered.pop(phase["name"], 0)
            rtl = rtl_phases[phase["name"]]
            lines.append(f"{label} phase={phase['name']!r} measured={count} "
                         f"budget={phase['advance']:.0f} "
                         f"ratio={count / phase['advance']:.2f} "
                         f"rtl_budget={rtl:.0f} rtl_ratio={count / rtl:.2f}")
        for name, count in gathered.items():
            lines.append(f"{label} phase={name!r} measured={count} budget=none")
        error = case.error(source, env.memory.read_limbs(addresses[2], log_n, limbs),
                           env.memory.read_limbs(addresses[3], log_n, limbs))
        if error > case.bound(limbs):
            env.error(f"switching error {error} above the bound {case.bound(limbs)}")
        return lines, doorbell, end

    lines, _, _ = await measured_job(False)
    for line in lines:
        print(line)

    # Written now as well, so a run stopped in the second job keeps the first
    write_report(build.name, lines)

    # The same job with NTT jobs of one other context beside it, reported only
    from ksw_tests import Stream, serialize_apb
    from ops_tests import RING_LOG2, Builder, ring_base

    serialize_apb(env)
    other = Builder(build, 72)
    plain = make_params(build, 12, 2, 0, skip=9)
    await env.program_slot(OTHER_SLOT, plain)
    await env.wait_commit(OTHER_SLOT, 4000)
    stream = Stream(env, other, plain, OTHER_CTX, opcodes=(d.OP_NTT,))
    for address, rows in other.plan.placements:
        env.place_limbs(address, rows)
    await env.setup_ring(OTHER_CTX, ring_base(OTHER_CTX), log2=RING_LOG2, bind=OTHER_SLOT)
    stream.start()
    await ClockCycles(dut.clk_i, 4000)
    alone = env.cycle
    await ClockCycles(dut.clk_i, ALONE_WINDOW)
    beside_lines, doorbell, end = await measured_job(True)
    stream.stop()
    without = stream.rate(alone, alone + ALONE_WINDOW)
    beside = stream.rate(doorbell, end)
    beside_lines.append(f"{tag} other_ntt_contexts=1 ntt_rate_without={without:.4f} "
                        f"ntt_rate_beside={beside:.4f} "
                        f"loss={1 - beside / without if without else float('nan'):.4f}")
    for line in beside_lines:
        print(line)
    write_report(build.name, lines + beside_lines)
    await env.wait_idle(400000)
    await env.finish()


# A skipped test counts as failed, so without AGT_KSW_RATE=1 the file holds no test
if RATE:

    built = top_runner.built_fixture(BUILD)

    def test_ksw_rate(built):
        top_runner.run(BUILD, "ksw_rate", module="test_top_full_ksw_rate")

    def test_ksw_utilization_target(built):
        """The job alone at the target shape meets the utilization target."""
        tag = f"build={BUILD} "
        found = [line for line in REPORT.read_text().splitlines()
                 if tag in line and "other_ntt_contexts=0" in line and " utilization=" in line]
        assert len(found) == 1, f"no single utilization line for {tag.strip()} in {REPORT}"
        value = float(found[0].split(" utilization=")[1].split("%")[0]) / 100
        assert value >= UTILIZATION_TARGET, (
            f"utilization {100 * value:.1f}% below the target of {100 * UTILIZATION_TARGET:.0f}%")
