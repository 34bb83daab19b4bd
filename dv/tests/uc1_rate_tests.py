"""Use case 1 with every job slot busy, against the same sequences run one at a time."""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from ops_tests import outcome_failures, phase_cycles, prepare, settle
from usecase_tests import (CIPHER_SHAPE, LATENCY, SCALE, SequenceBuilder, Keys,
                           relinearization_jobs, rotation_elements, rotation_jobs, useful_products)

import ksw_budget

TIMEOUT_US = 8_000_000
REPORT = Path(__file__).resolve().parents[2] / "build" / "reports" / "uc1_rate.txt"

# Rotations handed out to the contexts in turn, after each context's relinearization
ROTATIONS = ("rotation k=1", "rotation k=-3", "rotation k=7", "conjugation")

# Units of the testbench's boundary counts, in the order of its probe vectors
UNITS = ("strm", "ntt", "alu", "perm", "bconv")


class ContextWork:
    """One context's relinearization and rotations, with the label of each part."""

    def __init__(self, ctx):
        self.ctx = ctx
        self.jobs = []
        self.parts = []


def relinearization(builder, params, keys, work):
    jobs, check = relinearization_jobs(builder, params, keys)
    add_part(builder, work, "relinearization", jobs, check)


def rotation(builder, params, keys, work, label, element):
    message = keys.message()
    c0, c1, phase = keys.encrypt(SCALE * message)
    c0, c1 = builder.place(c0), builder.place(c1)
    jobs, check = rotation_jobs(builder, params, keys, c0, c1, phase, message, element)
    add_part(builder, work, label, jobs, check)


def add_part(builder, work, label, jobs, check):
    for number, job in enumerate(jobs):
        last = number == len(jobs) - 1
        builder.add(work.ctx, job, check=check if last else None,
                    name=f"{label} {d.OPCODE_NAMES[job.opcode]}")
    work.jobs += jobs
    work.parts.append((label, len(jobs)))


def rate_plan(build):
    """One phase per context alone, then one phase with every context at once.

    Each context runs a relinearization and then its share of the rotations,
    on its own ciphertexts. The phase of all contexts repeats the same work on
    fresh ciphertexts and buffers, so every result of both runs is checked.
    """
    builder = SequenceBuilder(build, 831)
    log_n, q_limbs, p_limbs, _, limbs = CIPHER_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs)
    slot = builder.slot(params)
    keys = Keys(params, limbs, CIPHER_SHAPE[3], 831)
    elements = dict(rotation_elements(log_n))
    contexts = [1 + slot_number for slot_number in range(build.job_slots)]
    runs = []
    for together in (False, True):
        works = []
        if together:
            builder.new_phase({ctx: slot for ctx in contexts})
        for index, ctx in enumerate(contexts):
            if not together:
                builder.new_phase({ctx: slot})
            work = ContextWork(ctx)
            relinearization(builder, params, keys, work)
            for label in ROTATIONS[index::len(contexts)]:
                rotation(builder, params, keys, work, label, elements[label])
            works.append(work)
        runs.append(works)
    builder.plan.runs = runs
    return builder.plan


def products_of(build, params, work):
    return sum(useful_products(build.name, params, job) for job in work.jobs)


class Probes:
    """Snapshots of the testbench's unit boundary counts."""

    def __init__(self, dut, build):
        self.dut = dut
        self.jobs = build.job_slots

    def _vector(self, name, count, width=32):
        value = int(getattr(self.dut, name).value)
        return [(value >> (width * i)) & ((1 << width) - 1) for i in range(count)]

    def read(self):
        units = len(UNITS)
        jobs = self.jobs
        wait = self._vector("unit_wait", units * jobs)
        tasks = self._vector("unit_tasks", units * jobs)
        return {
            "wait": {unit: wait[u * jobs:(u + 1) * jobs] for u, unit in enumerate(UNITS)},
            "tasks": {unit: tasks[u * jobs:(u + 1) * jobs] for u, unit in enumerate(UNITS)},
            "held": dict(zip(UNITS, self._vector("unit_held", units))),
            "open_wait": self._vector("open_wait", jobs),
            "store_wait": self._vector("store_wait", jobs),
            "open_stall": int(self.dut.open_stall.value),
            "wvec_stall": int(self.dut.wvec_stall.value),
            "space_wait": int(self.dut.space_wait.value),
            "store_behind_pass": int(self.dut.store_behind_pass.value),
        }

    @staticmethod
    def difference(after, before):
        out = {}
        for key, value in after.items():
            if isinstance(value, dict):
                out[key] = {k: [a - c for a, c in zip(v, before[key][k])] if isinstance(v, list)
                            else v - before[key][k] for k, v in value.items()}
            elif isinstance(value, list):
                out[key] = [a - c for a, c in zip(value, before[key])]
            else:
                out[key] = value - before[key]
        return out


class Traffic:
    """AXI request bytes per port and the KEYSWITCH phases that run at once."""

    def __init__(self, env):
        self.env = env
        self.log = []
        env.request_watchers.append(self._seen)
        self.overlap = []
        self.task = cocotb.start_soon(self._phases())

    def _seen(self, kind, port, address, size):
        self.log.append((self.env.cycle, kind, port, size))

    async def _phases(self):
        probe = self.env.dut.ksw_phase_job
        jobs = self.env.build.job_slots
        while True:
            value = int(probe.value)
            running = sum(((value >> (8 * j)) & 7) != 7 for j in range(jobs))
            self.overlap.append((self.env.cycle, running))
            await probe.value_change

    def bytes(self, start, end):
        sums = {"ar": 0, "aw": 0}
        for cycle, kind, _, size in self.log:
            if start <= cycle < end:
                sums[kind] += size
        return sums

    def keyswitches(self, start, end):
        """Cycles in [start, end) with 0, 1, ... KEYSWITCH jobs inside a phase."""
        counts = [0] * (self.env.build.job_slots + 1)
        marks = [(max(cycle, start), running) for cycle, running in self.overlap if cycle < end]
        marks.append((end, None))
        for (cycle, running), (next_cycle, _) in zip(marks, marks[1:]):
            if next_cycle > cycle:
                counts[running] += next_cycle - cycle
        return counts


async def run_works(env, plan, phase, works, label):
    """Rings every context's doorbell of a phase and returns its end cycles per part."""
    for ctx, slot in phase.binds.items():
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), slot)
    ends_before = len(env.ends)
    tails = {}
    for work in works:
        tails[work.ctx] = env.queue_jobs(work.ctx, work.jobs)
    doorbells = {}
    for work in works:
        await env.write(b.ctx_reg(work.ctx, b.CTX_TAIL), tails[work.ctx])
        doorbells[work.ctx] = env.cycle
    await settle(env, phase_cycles(env.build, plan, phase), label)
    ends = env.ends[ends_before:]
    seen = [(end[0], end[1].entry, end[2] if end[2] is not None else end[1].status)
            for end in ends]
    for failure in outcome_failures(phase, seen, tails, env.memory):
        env.error(f"{label}: {failure}")
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")
    spans = {}
    for work in works:
        cycles = sorted(end[3] for end in ends if end[0] == work.ctx)
        if len(cycles) != len(work.jobs):
            raise AssertionError(f"{label}: context {work.ctx} ended {len(cycles)} of "
                                 f"{len(work.jobs)} jobs")
        marks, taken, start = [], 0, doorbells[work.ctx]
        for part, count in work.parts:
            taken += count
            marks.append((part, cycles[taken - 1] - start))
            start = cycles[taken - 1]
        spans[work.ctx] = (doorbells[work.ctx], cycles[-1], marks)
    return spans


def utilization(products, lanes, cycles):
    return 100 * products / (lanes * cycles)


async def uc1_rate_run(dut, seed):
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(LATENCY))
    build = env.build
    plan = rate_plan(build)
    params = plan.slots[0]
    await prepare(env, plan)
    lanes = ksw_budget.BUILDS[build.name].lanes
    probes = Probes(dut, build)
    traffic = Traffic(env)
    tag = (f"UC1_RATE build={build.name} N=2^{params.log_n} l={CIPHER_SHAPE[4]} "
           f"alpha={CIPHER_SHAPE[3]} K={CIPHER_SHAPE[2]} latency={LATENCY} "
           f"job_slots={build.job_slots}")
    lines = []
    alone_works, together_works = plan.runs
    alone_phases = plan.phases[:len(alone_works)]
    together_phase = plan.phases[len(alone_works)]

    def report(mode, works, spans, window, before, after):
        first, last = window
        cycles = last - first
        total = 0
        for work in works:
            start, end, marks = spans[work.ctx]
            products = products_of(build, params, work)
            total += products
            parts = " ".join(f"{part.replace(' ', '_')}={count}" for part, count in marks)
            lines.append(f"{tag} mode={mode} context={work.ctx} cycles={end - start} "
                         f"useful_products={products} "
                         f"utilization={utilization(products, lanes, end - start):.1f}% "
                         f"exact=yes decrypted=yes {parts}")
        counts = Probes.difference(after, before)
        moved = traffic.bytes(first, last)
        ports = build.axi_ports * 64 * cycles
        lines.append(f"{tag} mode={mode} aggregate cycles={cycles} useful_products={total} "
                     f"lanes={lanes} utilization={utilization(total, lanes, cycles):.1f}% "
                     f"read_busy={100 * moved['ar'] / ports:.1f}% "
                     f"write_busy={100 * moved['aw'] / ports:.1f}%")
        held = " ".join(f"{unit}={100 * counts['held'][unit] / cycles:.1f}%" for unit in UNITS)
        lines.append(f"{tag} mode={mode} unit_held {held}")
        for unit in UNITS:
            waits = ",".join(str(value) for value in counts["wait"][unit])
            tasks = ",".join(str(value) for value in counts["tasks"][unit])
            lines.append(f"{tag} mode={mode} unit={unit} task_wait_per_job={waits} "
                         f"tasks_per_job={tasks}")
        running = traffic.keyswitches(first, last)
        lines.append(f"{tag} mode={mode} keyswitches_running_cycles="
                     f"{','.join(str(value) for value in running)} "
                     f"open_wait_per_job={','.join(str(v) for v in counts['open_wait'])} "
                     f"open_stall={counts['open_stall']} wvec_stall={counts['wvec_stall']} "
                     f"space_wait={counts['space_wait']} "
                     f"store_wait_per_job={','.join(str(v) for v in counts['store_wait'])} "
                     f"store_behind_pass={counts['store_behind_pass']}")
        return total, cycles

    # One context at a time
    alone_spans = {}
    alone_cycles = 0
    before = probes.read()
    first = env.cycle
    for phase, work in zip(alone_phases, alone_works):
        spans = await run_works(env, plan, phase, [work], f"context {work.ctx} alone")
        env.log.info("context %d alone: %d cycles", work.ctx, spans[work.ctx][1] - spans[work.ctx][0])
        alone_spans.update(spans)
        start, end, _ = spans[work.ctx]
        alone_cycles += end - start
    after = probes.read()
    alone_total, _ = report("alone", alone_works, alone_spans, (first, env.cycle), before, after)
    lines.append(f"{tag} mode=alone sum_of_context_cycles={alone_cycles} "
                 f"utilization={utilization(alone_total, lanes, alone_cycles):.1f}%")

    # Every job slot at once
    await ClockCycles(dut.clk_i, 64)
    before = probes.read()
    spans = await run_works(env, plan, together_phase, together_works, "every context at once")
    after = probes.read()
    first = min(start for start, _, _ in spans.values())
    last = max(end for _, end, _ in spans.values())
    total, cycles = report("together", together_works, spans, (first, last), before, after)
    lines.append(f"{tag} mode=together speedup_over_alone={alone_cycles / cycles:.2f} "
                 f"ideal={build.job_slots}")
    traffic.task.cancel()

    # The figures stand only once registers and the whole memory match the model
    await env.finish()
    for line in lines:
        env.log.info(line)
        print(line)
    write_report(build.name, lines)


def write_report(build_name, lines):
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    kept = []
    if REPORT.exists():
        kept = [line for line in REPORT.read_text().splitlines()
                if f"build={build_name} " not in line]
    REPORT.write_text("\n".join(kept + lines) + "\n")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def uc1_rate(dut):
    """Every job slot's context runs relinearization and rotations at once, each checked."""
    await uc1_rate_run(dut, 831)


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)
