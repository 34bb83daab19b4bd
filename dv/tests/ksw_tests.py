"""Top-level tests of KEYSWITCH against the model, with the independent decryption check."""

import itertools
import os
import re
import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, First, Lock

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import (keyswitch_descriptor, keyswitch_layout, keyswitch_placements,
                            make_params)
from agt_model.keys import SwitchingCase
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ops_tests import RING_LOG2, Builder, background, descriptor, prepare, ring_base, settle
from ops_tests import run_phase as ops_run_phase

LONG = os.environ.get("AGT_KSW_LONG") == "1"
LARGEST = os.environ.get("AGT_KSW_LARGEST") == "1"
RESULTS = Path(os.environ.get("AGT_RESULTS_DIR", "."))
LOADED = time.monotonic()

# Simulated-time backstop; each phase has its own watchdog in cycles
TIMEOUT_US = 4_000_000

# Limbs of a gap between operands of one job
GAP_LIMBS = 1


# Shapes, (log N, Q, K, alpha, l)


def digit_shapes():
    """dnum 1 to 4 at N = 2^12 with l = Q."""
    return [(12, 4, 4, 4, 4), (12, 4, 2, 2, 4), (12, 6, 3, 2, 6), (12, 8, 2, 2, 8)]


def sliced_shape(build, long=False):
    """A shape whose digit or special limbs the job must convert in slices.

    The slicing limit is at N = 2^16 (full) or 2^14 (small) when alpha or K
    exceeds 18, so both shapes use 24 special limbs, well above it.
    """
    log_n = build.log_n_max
    if long:
        return (log_n, 20, 20, 20, 20) if build.name == "small" else (log_n, 24, 24, 24, 24)
    return (log_n, 24, 24, 24, 2)


# Independent operand lengths, from the KEYSWITCH operand ranges of the specification


def spec_lengths(log_n, q_limbs, p_limbs, alpha, limbs):
    step = 9 * (1 << log_n) // 2
    records = -(-limbs // alpha) * (1 + limbs + p_limbs) + 4 + limbs
    table = -(-64 * records // (1 << log_n))
    key_digits = -(-q_limbs // alpha)
    return [limbs * step, table * step, limbs * step, limbs * step,
            2 * key_digits * (q_limbs + p_limbs) * step, 2 * (limbs + p_limbs) * step]


class KeyBuilder(Builder):
    """A plan builder that also lays out KEYSWITCH jobs with their keys."""

    def __init__(self, build, seed):
        super().__init__(build, seed)
        self.cases = {}
        self.params = {}

    def shape_params(self, log_n, q_limbs, p_limbs, skip=0):
        key = (log_n, q_limbs, p_limbs, skip)
        if key not in self.params:
            self.params[key] = make_params(self.build, log_n, q_limbs, p_limbs, skip=skip)
        return self.params[key]

    def case(self, params, alpha):
        key = (id(params), alpha)
        if key not in self.cases:
            self.cases[key] = SwitchingCase(params, alpha, int(self.rng.integers(1 << 30)))
        return self.cases[key]

    def region(self, params, limbs, alpha):
        """A base address with room for the six operands of one job."""
        step = limb_bytes(params.log_n)
        total = sum(spec_lengths(params.log_n, params.q_limbs, params.p_limbs, alpha, limbs))
        return self.reserve(params.log_n, total // step + 6 * (GAP_LIMBS + 1))

    def keyswitch(self, ctx, params, alpha, limbs, in_place=None, top=False, check=True,
                  name=""):
        """Places a KEYSWITCH job's source, table and key, and adds the job to the phase.

        in_place names the destination (2 or 3) that takes the source's address.
        """
        case = self.case(params, alpha)
        source = self.residues(params, limbs, top=top)
        if not top:
            source[:, 0] = [params.consts[i]["q"] - 1 for i in range(limbs)]
        base = self.region(params, limbs, alpha)
        addresses, _ = keyswitch_layout(params, limbs, alpha, base,
                                        gap=GAP_LIMBS * limb_bytes(params.log_n))
        if in_place is not None:
            addresses[in_place] = addresses[0]
        self.plan.placements += keyswitch_placements(params, limbs, alpha, addresses, source,
                                                     case.key)
        job = keyswitch_descriptor(limbs, alpha, addresses)
        self.add(ctx, job, check=decryption_check(case, source, addresses) if check else None,
                 name=name or f"keyswitch l={limbs} alpha={alpha}")
        return job


def decryption_check(case, source, addresses):
    """(d0 + d1*s') - c*s must be within the noise bound of hybrid key switching."""
    params = case.params
    limbs = len(source)

    def run(memory):
        first = memory.read_limbs(addresses[2], params.log_n, limbs)
        second = memory.read_limbs(addresses[3], params.log_n, limbs)
        error = case.error(source, first, second)
        bound = case.bound(limbs)
        return f"switching error {error} above the bound {bound}" if error > bound else None
    return run


# Plans


def digits_plan(build):
    """dnum 1 to 4 at N = 2^12 with l = Q on two contexts, behind and before a third's jobs."""
    builder = KeyBuilder(build, 401)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    shapes = digit_shapes()
    for first, second in ((0, 1), (2, 3)):
        binds = {3: plain_slot}
        slots = []
        for ctx, index in ((1, first), (2, second)):
            log_n, q_limbs, p_limbs, alpha, limbs = shapes[index]
            params = builder.shape_params(log_n, q_limbs, p_limbs, skip=index)
            binds[ctx] = builder.slot(params)
            slots.append((ctx, params, alpha, limbs))
        builder.new_phase(binds)
        background(builder, plain, 3, 1)
        for ctx, params, alpha, limbs in slots:
            builder.keyswitch(ctx, params, alpha, limbs, top=ctx == 2,
                              name=f"dnum {-(-params.q_limbs // alpha)}")
        background(builder, plain, 3, 2)
    return builder.plan


def levels_plan(build):
    """l below Q with a short last digit, one short digit, and each destination in place."""
    builder = KeyBuilder(build, 402)
    params = builder.shape_params(12, 12, 4, skip=4)
    slot = builder.slot(params)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    builder.new_phase({1: slot, 2: slot, 3: plain_slot})
    builder.keyswitch(1, params, 4, 10, name="l=10 of Q=12, digits 4, 4, 2")
    builder.keyswitch(2, params, 4, 3, in_place=2, name="l=3, ADDR2 = ADDR0")
    background(builder, plain, 3, 2)
    builder.new_phase({1: slot, 3: plain_slot})
    builder.keyswitch(1, params, 4, 6, in_place=3, name="l=6, ADDR3 = ADDR0, digits 4, 2")
    background(builder, plain, 3, 1)
    if LONG:
        builder.new_phase({1: slot, 2: slot})
        builder.keyswitch(1, params, 3, 12, name="l=Q=12, dnum 4")
        builder.keyswitch(2, params, 4, 5, name="l=5, digits 4, 1")
        builder.keyswitch(1, params, 4, 11, in_place=2, name="l=11, ADDR2 = ADDR0")
    return builder.plan


def sliced_plan(build, long=False):
    """A shape above the slicing limit, with the decryption check, while a context runs NTTs."""
    builder = KeyBuilder(build, 403 + long)
    log_n, q_limbs, p_limbs, alpha, limbs = sliced_shape(build, long)
    params = builder.shape_params(log_n, q_limbs, p_limbs)
    slot = builder.slot(params)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    builder.new_phase({1: slot, 3: plain_slot})
    builder.keyswitch(1, params, alpha, limbs, name=f"sliced l={limbs} alpha={alpha} K={p_limbs}")
    background(builder, plain, 3, 2)
    return builder.plan


# Fault cases of the job checks: slot Q = 6, K = 3 at N = 2^12, l = 4, alpha = 2


FAULT_SHAPE = (12, 6, 3, 2, 4)
UNCOMMITTED_CTX = 12
UNCOMMITTED_SLOT = 15
OPERANDS = ["source", "table", "destination0", "destination1", "key", "workspace"]
DISJOINT = [(5, 0), (5, 1), (5, 4), (5, 2), (5, 3), (2, 3), (2, 4), (3, 4), (2, 1), (3, 1)]


def fault_cases(base, lengths):
    """(name, changes, cause): descriptor changes from a good job and the intended cause."""
    cases = [("limbs_zero", {"limbs": 0}, d.CAUSE_FIELD),
             ("limbs_over_q", {"limbs": 7}, d.CAUSE_FIELD),
             ("alpha_zero", {"alpha": 0}, d.CAUSE_FIELD),
             ("alpha_over_k", {"alpha": 4}, d.CAUSE_FIELD),
             ("q_over_4_alpha", {"alpha": 1}, d.CAUSE_FIELD),
             ("flags", {"flags": 1}, d.CAUSE_FIELD),
             ("flags_high", {"flags": 0x80}, d.CAUSE_FIELD),
             ("galois", {"galois": 5}, d.CAUSE_FIELD),
             ("field_over_align", {"galois": 1, 3: base[3] + 0x40}, d.CAUSE_FIELD),
             ("align_over_overlap", {5: base[0] + 0x200}, d.CAUSE_ALIGN)]
    for index in range(6):
        cases.append((f"align_addr{index}", {index: base[index] + 0x200 + 0x40 * index},
                      d.CAUSE_ALIGN))
    cases.append(("align_addr4_high", {4: base[4] | 1 << 48}, d.CAUSE_ALIGN))
    for first, second in DISJOINT:
        label = f"{OPERANDS[first]}_{OPERANDS[second]}"
        # Start in the other's last block, or end in its first block
        cases.append((f"overlap_{label}_end", {first: base[second] + lengths[second] - BLOCK_BYTES},
                      d.CAUSE_FIELD))
        cases.append((f"overlap_{label}_start",
                      {first: base[second] - lengths[first] + BLOCK_BYTES}, d.CAUSE_FIELD))
    # The key range counts the slot's Q limbs, not l
    cases.append(("overlap_workspace_key_past_l", {5: base[4] + lengths[4] - BLOCK_BYTES},
                  d.CAUSE_FIELD))
    return cases


def fault_plan(build):
    """Every FIELD rule, ALIGN of each address and each overlap pair, an exact job after each."""
    builder = KeyBuilder(build, 404)
    log_n, q_limbs, p_limbs, alpha, limbs = FAULT_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=2)
    slot = builder.slot(params)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    lengths = spec_lengths(log_n, q_limbs, p_limbs, alpha, limbs)
    # Operands far apart, so that each case moves one of them only
    spread = 1 << 24
    base = [builder.reserve(log_n, 6 * spread // limb_bytes(log_n)) + spread * index
            for index in range(6)]
    base = [address + spread // 2 for address in base]
    good_source = builder.place(builder.residues(params, 2))
    contexts = list(range(4, 12))
    cases = fault_cases(base, lengths)
    for start in range(0, len(cases), len(contexts)):
        builder.new_phase({**{ctx: slot for ctx in contexts}, 3: plain_slot})
        if not start:
            # SLOT ahead of FIELD, on a slot that is never committed
            builder.phase.binds[UNCOMMITTED_CTX] = UNCOMMITTED_SLOT
            job = d.Descriptor(opcode=d.OP_KEYSWITCH, limbs=0, alpha=alpha, addr=list(base))
            builder.add(UNCOMMITTED_CTX, job, d.CAUSE_SLOT, name="slot_over_field")
        for ctx, (name, changes, cause) in zip(contexts, cases[start:start + len(contexts)]):
            job = d.Descriptor(opcode=d.OP_KEYSWITCH, limbs=limbs, alpha=alpha, addr=list(base))
            for field_name, value in changes.items():
                if isinstance(field_name, int):
                    job.addr[field_name] = value
                else:
                    setattr(job, field_name, value)
            fault_addr = 0
            if cause == d.CAUSE_ALIGN:
                index = next(key for key in changes if isinstance(key, int))
                fault_addr = job.addr[index] & ((1 << 48) - 1)
            builder.add(ctx, job, cause, fault_addr, name=name)
            builder.add(ctx, descriptor(d.OP_ADD, 2, good_source, good_source,
                                        builder.reserve(log_n, 2)), name=name + "_next")
        background(builder, plain, 3, 2)

    # Touching ranges pass, and a KEYSWITCH follows a fault on the same context
    touch = builder.region(params, limbs, alpha)
    addresses, _ = keyswitch_layout(params, limbs, alpha, touch, gap=0,
                                    order=["workspace", "source", "destination0",
                                           "destination1", "table", "key"])
    case = builder.case(params, alpha)
    source = builder.residues(params, limbs)
    builder.plan.placements += keyswitch_placements(params, limbs, alpha, addresses, source,
                                                    case.key)
    builder.new_phase({4: slot, 3: plain_slot})
    bad = keyswitch_descriptor(limbs, alpha, addresses)
    bad.addr[5] += BLOCK_BYTES
    builder.add(4, bad, d.CAUSE_FIELD, name="overlap_workspace_source_one_block")
    builder.add(4, keyswitch_descriptor(limbs, alpha, addresses),
                check=decryption_check(case, source, addresses), name="touching_ranges")
    background(builder, plain, 3, 2)
    return builder.plan


PLANS = {
    "ksw_digits": digits_plan,
    "ksw_levels": levels_plan,
    "ksw_sliced": sliced_plan,
    "ksw_sliced_long": lambda build: sliced_plan(build, True),
    "ksw_field_faults": fault_plan,
}


# Watchdog


def keyswitch_cycles(build, params, job):
    """A generous bound in cycles for one KEYSWITCH: transforms, conversions and blocks moved."""
    log_n = params.log_n
    size = 1 << log_n
    limbs, alpha = job.descriptor.limbs, max(job.descriptor.alpha, 1)
    special = params.p_limbs
    digits = -(-limbs // alpha)
    transforms = digits * (limbs + special) + 2 * (limbs + special)
    butterfly = transforms * size // 2 * log_n // build.butterflies
    conversions = (digits * alpha * (limbs + special) + 2 * special * limbs) * size
    conversions //= 2 * build.butterflies
    blocks = (limbs + 2 * digits * (limbs + special) + 2 * limbs + 4 * (limbs + special))
    blocks *= limb_bytes(log_n) // BLOCK_BYTES
    moved = blocks * 16 * 4 // build.axi_ports
    return 100000 + 6 * (butterfly + conversions + moved)


def job_budget(build, params, job):
    if job.descriptor.opcode == d.OP_KEYSWITCH and job.cause == d.CAUSE_NONE:
        return keyswitch_cycles(build, params, job)
    log_n = params.log_n
    blocks = limb_bytes(log_n) // BLOCK_BYTES
    return 20000 + 3 * max(job.descriptor.limbs, 1) * blocks * 64 * (1 + 4 // build.axi_ports)


# Phase watchdogs of about three times the measured length, where the bound above is far looser
MEASURED_PHASE_CYCLES = {
    ("small", "ksw_digits"): [66_319, 175_487],
}


def phase_cycles(build, plan, phase):
    """The jobs' bounds added up; a job on an uncommitted slot counts as one at N = 2^12."""
    smallest = min(plan.slots.values(), key=lambda params: params.log_n)
    return sum(job_budget(build, plan.slots.get(phase.binds[job.ctx], smallest), job)
               for job in phase.jobs)


# Running a plan on the model alone


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


# Running a plan on the design


async def run_phase(env, plan, phase, label, budget=None):
    """A phase of ops_tests, with this file's budget, stopping at its first error."""
    if budget is None:
        budget = phase_cycles(env.build, plan, phase)
    await ops_run_phase(env, phase, budget, label)
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")


async def run_on_design(dut, name, seed, profile=None):
    env = Env(dut, seed)
    await env.start(profile if profile is not None else AxiProfile.random())
    plan = PLANS[name](env.build)
    await prepare(env, plan)
    measured = MEASURED_PHASE_CYCLES.get((env.build.name, name))
    for number, phase in enumerate(plan.phases):
        budget = None if measured is None else 3 * measured[number]
        await run_phase(env, plan, phase, f"phase {number} of {name}", budget)
    await env.finish()


def make_test(name, profile=None):
    async def test(dut):
        await run_on_design(dut, name, 500 + sorted(PLANS).index(name), profile)
    test.__name__ = name
    test.__qualname__ = name
    test.__doc__ = (PLANS[name].__doc__ or name).strip().splitlines()[0]
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")(test)


# The largest shapes of the full build, N = 2^16 and l = Q = 48, both sliced


LARGEST_SHAPES = {"ksw_largest_dnum1": (16, 48, 48, 48, 48),
                  "ksw_largest_dnum2": (16, 48, 24, 24, 48)}

# Probe ksw_phase: [2:0] kind, [4:3] digit or component, [7:5] slice
PHASE_KINDS = {0: "TABLE", 1: "DIN", 2: "DOUT", 4: "MIN", 5: "MOUT", 7: "idle"}


def phase_label(value):
    kind = PHASE_KINDS.get(value & 7, f"kind{value & 7}")
    if kind in ("TABLE", "idle"):
        return kind
    return f"{kind} {(value >> 3) & 3} slice {(value >> 5) & 7}"


def largest_plan(build, name):
    """One KEYSWITCH of l = Q = 48 at N = 2^16 with the decryption check."""
    builder = KeyBuilder(build, 405 + sorted(LARGEST_SHAPES).index(name))
    log_n, q_limbs, p_limbs, alpha, limbs = LARGEST_SHAPES[name]
    params = builder.shape_params(log_n, q_limbs, p_limbs)
    builder.new_phase({1: builder.slot(params)})
    builder.keyswitch(1, params, alpha, limbs,
                      name=f"l=Q={limbs} alpha={alpha} K={p_limbs} dnum={-(-q_limbs // alpha)}")
    return builder.plan


async def log_phases(dut, env, path, start):
    """Writes each change of ksw_phase with its cycle and wall time, for runs cut short."""
    probe = dut.ksw_phase
    with open(path, "w") as log:
        while True:
            log.write(f"cycle={env.cycle - start} wall_s={time.monotonic() - LOADED:.0f} "
                      f"phase={phase_label(int(probe.value))!r}\n")
            log.flush()
            await probe.value_change


async def run_largest(dut, name, profile):
    env = Env(dut, 700 + sorted(LARGEST_SHAPES).index(name))
    await env.start(profile)
    plan = largest_plan(env.build, name)
    await prepare(env, plan)
    start = env.cycle
    started = time.monotonic()
    watcher = cocotb.start_soon(log_phases(dut, env, RESULTS / f"{name}_phases.txt", start))
    await run_phase(env, plan, plan.phases[0], name)
    watcher.cancel()
    cycles = env.cycle - start
    line = (f"KSW_LARGEST build={env.build.name} {plan.phases[0].jobs[0].name} cycles={cycles} "
            f"job_wall_s={time.monotonic() - started:.0f} "
            f"test_wall_s={time.monotonic() - LOADED:.0f}")
    print(line)
    (RESULTS / f"{name}.txt").write_text(line + "\n")
    await env.finish()


if LARGEST:

    @cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
    async def ksw_largest_dnum1(dut):
        """dnum 1, alpha = K = 48, at 200-cycle memory latency."""
        await run_largest(dut, "ksw_largest_dnum1", AxiProfile.fixed(200))

    @cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
    async def ksw_largest_dnum2(dut):
        """dnum 2, alpha = K = 24, with random latency and stalls."""
        await run_largest(dut, "ksw_largest_dnum2", AxiProfile.random())


ksw_digits = make_test("ksw_digits")
ksw_levels = make_test("ksw_levels")
ksw_sliced = make_test("ksw_sliced", AxiProfile.fixed(200))
ksw_sliced_long = make_test("ksw_sliced_long")
ksw_field_faults = make_test("ksw_field_faults")


# Phases in flight at once


OVERLAP_SHAPE = (12, 8, 4, 4, 8)
# Workspace limbs whose B must arrive after the next phase has started. The last
# conversion group leaves four outputs of two passes each to run.
OVERLAP_LIMBS = 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_phase_overlap(dut):
    """DIN of digit 1 and the first MIN start while the passes of the DOUT before them drain.

    The Key switching document releases the input buffers when the last
    conversion group of a phase ends, so the next phase's loads start while that
    phase's last transforms and passes still run. Workspace writes of the DOUT
    before must therefore still arrive after the probe shows the next phase, and
    before DOUT of digit 1 (which waits for them) or the end of the job.
    """
    env = Env(dut, 640)
    await env.start(AxiProfile.fixed(200))
    builder = KeyBuilder(env.build, 640)
    log_n, q_limbs, p_limbs, alpha, limbs = OVERLAP_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=2)
    builder.new_phase({1: builder.slot(params)})
    job = builder.keyswitch(1, params, alpha, limbs, name="overlap")
    plan = builder.plan
    await prepare(env, plan)
    work_start = job.addr[5]
    work_end = work_start + 2 * (limbs + p_limbs) * limb_bytes(log_n)
    phases = []
    written = []

    async def watch():
        probe = dut.ksw_phase
        while True:
            phases.append((env.cycle, int(probe.value)))
            await probe.value_change

    def count(start, end):
        if work_start <= start < work_end:
            written.append((env.cycle, end - start))

    watcher = cocotb.start_soon(watch())
    env.b_watch = count
    await run_phase(env, plan, plan.phases[0], "overlap")
    watcher.cancel()
    env.b_watch = None

    def entered(kind, digit):
        return next((cycle for cycle, value in phases
                     if value & 7 == kind and (value >> 3) & 3 == digit), None)

    din = entered(1, 1)
    dout = entered(2, 1)
    mod_in = next((cycle for cycle, value in phases if value & 7 == 4), None)
    if None in (din, dout, mod_in):
        env.error(f"phases not seen: DIN 1 at {din}, DOUT 1 at {dout}, MIN at {mod_in}")
    else:
        least = OVERLAP_LIMBS * limb_bytes(log_n)
        for label, first, last in (("DIN of digit 1", din, dout),
                                   ("the first MIN", mod_in, env.cycle)):
            drained = sum(size for cycle, size in written if first <= cycle <= last)
            env.log.info("%s: %d workspace bytes written behind it", label, drained)
            if drained < least:
                env.error(f"{label} started with {drained} workspace bytes left to write, "
                          f"at least {least} expected")
    if env.errors:
        raise AssertionError(env.errors[0])
    await env.finish()


# Every read of a later slice's source limbs answers this late, so the DOUT of
# the slice before drains long before that slice's inputs are scaled
LATE_SLICE_CYCLES = 20000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_sliced_late_inputs(dut):
    """A digit in two input slices whose second slice's source limbs load late.

    DOUT of a later slice reads every input of its slice, so it must wait for
    the whole DIN before it (Key switching, section Phase steps), and the
    results must match the model exactly with the decryption check.
    """
    env = Env(dut, 641)
    await env.start(AxiProfile.fixed(200))
    plan = sliced_plan(env.build, True)
    job = plan.phases[0].jobs[0]
    params = plan.slots[plan.phases[0].binds[job.ctx]]
    limbs = job.descriptor.limbs
    half = -(-limbs // 2)
    step = limb_bytes(params.log_n)
    source = job.descriptor.addr[0]
    for block in range(source + half * step, source + limbs * step, BLOCK_BYTES):
        env.read_delay_ranges.append((block, block + BLOCK_BYTES, LATE_SLICE_CYCLES))
    await prepare(env, plan)
    await run_phase(env, plan, plan.phases[0], "sliced, late inputs")
    if not env.delayed_reads:
        env.error("no source read of the second slice was delayed")
    if env.errors:
        raise AssertionError(env.errors[0])
    await env.finish()


# Faults in mid-job


KILL_POINT = 0.4
MID_JOB_SHAPE = (12, 4, 2, 2, 4)


def mid_job_keyswitch(builder):
    """The KEYSWITCH of MID_JOB_SHAPE for context 1, and the slot of the streaming context."""
    log_n, q_limbs, p_limbs, alpha, limbs = MID_JOB_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=1)
    slot = builder.slot(params)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    builder.new_phase({1: slot})
    return params, slot, plain, plain_slot, builder.keyswitch(1, params, alpha, limbs)


def key_error_block(params, job):
    """The key block that the mid-job SLVERR hits, in the last digit's second key polynomial."""
    step = limb_bytes(params.log_n)
    digit = -(-job.limbs // job.alpha) - 1
    return (job.addr[4] + (2 * digit + 1) * (params.q_limbs + params.p_limbs) * step + step
            + 5 * BLOCK_BYTES)


def own_key_block(params, job):
    """A block of key limb (0, 1, 0), the key of an own limb that only ModDown reads."""
    step = limb_bytes(params.log_n)
    return job.addr[4] + (params.q_limbs + params.p_limbs) * step + 5 * BLOCK_BYTES


async def mid_job(dut, seed, kind):
    """A KEYSWITCH killed, or hit by SLVERR on a key read, while another context streams.

    A clean run of the same job first gives its length, and the kill lands at
    KILL_POINT of it. The SLVERR is on a block of the last digit's second key
    polynomial or, for kind own_key, on a block of key limb (0, 1, 0), which
    only the ModDown of component 1 reads. The other context's NTT and ADD
    jobs and every status word must match the model, a killed job may request
    nothing of its operands more than KILL_REQUEST_STOP cycles after the kill
    edge, and the same KEYSWITCH must then run exactly.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    build = env.build
    builder = KeyBuilder(build, seed)
    log_n, _, _, _, limbs = MID_JOB_SHAPE
    params, slot, plain, plain_slot, job = mid_job_keyswitch(builder)
    first = builder.place(builder.residues(plain, 2))
    second = builder.place(builder.residues(plain, 2))
    stream = []
    for number in range(8):
        opcode = (d.OP_NTT, d.OP_ADD, d.OP_MUL)[number % 3]
        stream.append(descriptor(opcode, 2, first, second, builder.reserve(12, 2)))
    plan = builder.plan
    await prepare(env, plan)
    # The plan holds no job of the streaming context, so prepare leaves its ring alone
    await env.setup_ring(2, ring_base(2), log2=RING_LOG2, bind=plain_slot)
    victim = 1
    budget = keyswitch_cycles(build, params, plan.phases[0].jobs[0])

    # Clean run for the length
    await env.write(b.ctx_reg(victim, b.CTX_BIND), slot)
    await env.submit(victim, [job])
    doorbell = env.cycle
    await settle(env, budget, "clean run")
    length = env.ends[-1][3] - doorbell
    env.log.info("clean KEYSWITCH of %d limbs: %d cycles", limbs, length)

    # The same job with the fault, the stream alongside it
    await env.submit(2, stream[:4])
    if kind in ("read", "own_key"):
        block = (key_error_block if kind == "read" else own_key_block)(params, job)
        env.error_ranges.append((block, block + BLOCK_BYTES, "read"))
    await env.submit(victim, [job])
    if kind == "kill":
        await env.wait_busy(victim)
        await ClockCycles(dut.clk_i, max(1, int(KILL_POINT * length)))
        if env.model.contexts[victim].job is None:
            env.error("the KEYSWITCH ended before the kill")
        killed = await kill_write(env, victim)
    await settle(env, budget + 200000, f"{kind} in mid-job")
    if kind == "kill":
        check_kill_requests(env, "kill in mid-job", operand_ranges(params, job), killed)
    end = [entry for entry in env.ends if entry[0] == victim][-1]
    status = d.decode_status(end[1].status)
    intended = (d.CODE_KILLED, d.CAUSE_KILL) if kind == "kill" else (d.CODE_FAULT, d.CAUSE_READ)
    if (status["code"], status["cause"]) != intended:
        env.error(f"{kind}: status {status}, intended code and cause {intended}")
    await env.check_registers()
    if kind != "kill":
        low = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_LO))
        high = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_HI))
        if low | high << 32 != block:
            env.error(f"FAULT_ADDR 0x{low | high << 32:x}, intended 0x{block:x}")
        env.error_ranges.clear()
        await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
        await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    else:
        await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
        await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE)

    # The same job again, exact, with the stream still running
    await env.submit(2, stream[4:])
    await env.submit(victim, [job])
    await settle(env, 2 * budget, "the job after the fault")
    message = plan.phases[0].jobs[0].check(env.memory)
    if message:
        env.error(message)

    # The first run's destinations are left out of the memory compare, so compare these here
    check_destinations(env, job, log_n, limbs, f"the job after the {kind}")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_kill(dut):
    """A kill in mid KEYSWITCH while another context streams NTT and ADD jobs."""
    await mid_job(dut, 611, "kill")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_key_error(dut):
    """SLVERR on a key read in mid KEYSWITCH while another context streams NTT and ADD jobs."""
    await mid_job(dut, 612, "read")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_own_key_error(dut):
    """SLVERR on the own-limb key read of a ModDown while another context streams."""
    await mid_job(dut, 616, "own_key")


# Faults at two points of a KEYSWITCH, timed by the phase probe, while another context streams


MID_KINDS = {"ksw_work_write_error": "write", "ksw_ecc_error": "ecc",
             "ksw_bounds_error": "bounds"}

# Phase codes of ksw_phase for MID_JOB_SHAPE, whose second digit is its last
PHASE_DOUT_FIRST = 2
PHASE_DOUT_LAST = 2 | 1 << 3
PHASE_MOUT_FIRST = 5
PHASE_MOUT_LAST = 5 | 1 << 3
FAULT_POINTS = {"write": (PHASE_DOUT_FIRST, PHASE_DOUT_LAST),
                "ecc": (PHASE_DOUT_FIRST, PHASE_MOUT_LAST),
                "bounds": (PHASE_DOUT_FIRST, PHASE_MOUT_FIRST)}
FAULT_CAUSES = {"write": d.CAUSE_WRITE, "ecc": d.CAUSE_ECC, "bounds": d.CAUSE_BOUNDS}
GLOBAL_IRQ_ECC_UNCORRECTABLE = 1 << 2
STREAM_DEPTH = 6
STREAM_JOBS = 1024


def plusargs(testcase):
    """The testbench's fault hooks are on only for the tests that inject with them."""
    return ["+agt_fault_hooks"] if testcase in MID_KINDS else []


def work_block(params, job, point):
    """A workspace block that a KEYSWITCH first stores at the given point.

    In the first DOUT the accumulator of component 1 takes the last special limb. In
    the DOUT of the second digit, the accumulator of component 0 takes limb 0, an own
    limb of the first digit, which no phase wrote before.
    """
    extended = job.limbs + params.p_limbs
    if point == PHASE_DOUT_FIRST:
        limb = 2 * extended - 1
    else:
        limb = 0
    return job.addr[5] + limb * limb_bytes(params.log_n) + 3 * BLOCK_BYTES


class Stream:
    """NTT, ADD and MUL jobs that keep another context's ring filled.

    Each job writes its own destination, so every result is compared with the
    model, and the result blocks written are counted by cycle for the rate.
    """

    def __init__(self, env, builder, params, ctx, opcodes=(d.OP_NTT, d.OP_ADD, d.OP_MUL)):
        self.env = env
        self.ctx = ctx
        self.opcodes = opcodes
        self.first = builder.place(builder.residues(params, 2))
        self.second = builder.place(builder.residues(params, 2))
        self.step = 2 * limb_bytes(params.log_n)
        self.low = builder.reserve(params.log_n, 2 * STREAM_JOBS)
        self.high = self.low + STREAM_JOBS * self.step
        self.count = 0
        self.blocks = []
        self.task = None
        memory_write = env.memory.write

        def logged_write(address, data):
            if self.low <= address < self.high:
                self.blocks.append(env.cycle)
            memory_write(address, data)

        env.memory.write = logged_write

    def next_job(self):
        if self.count == STREAM_JOBS:
            raise AssertionError("the stream ran out of destinations")
        opcode = self.opcodes[self.count % len(self.opcodes)]
        job = descriptor(opcode, 2, self.first, self.second, self.low + self.count * self.step)
        self.count += 1
        return job

    async def _feed(self):
        while True:
            context = self.env.model.contexts[self.ctx]
            if (context.tail - context.head) & 0xFFFF < STREAM_DEPTH:
                await self.env.submit(self.ctx, [self.next_job() for _ in range(STREAM_DEPTH)])
            await ClockCycles(self.env.dut.clk_i, 64)

    def start(self):
        self.task = cocotb.start_soon(self._feed())

    def stop(self):
        self.task.cancel()

    def rate(self, start, end):
        """Result blocks per cycle between two cycles."""
        return sum(start <= cycle < end for cycle in self.blocks) / max(1, end - start)


def serialize_apb(env):
    """The stream's feeder and the test share one APB master, so accesses take a lock."""
    lock = Lock()
    write, read = env.write, env.read

    async def locked_write(*args, **kwargs):
        async with lock:
            return await write(*args, **kwargs)

    async def locked_read(*args, **kwargs):
        async with lock:
            return await read(*args, **kwargs)

    env.write = locked_write
    env.read = locked_read


async def wait_phase(env, value, max_cycles):
    probe = env.dut.ksw_phase
    start = env.cycle
    while int(probe.value) != value:
        if env.cycle - start > max_cycles:
            raise AssertionError(f"ksw_phase never showed 0x{value:02x}, last "
                                 f"{phase_label(int(probe.value))}")
        await probe.value_change
    return env.cycle


async def mid_job_points(dut, seed, kind):
    """A write error on a workspace store, a double-bit scratchpad error or a bounds fault.

    Each hits the KEYSWITCH at two points, on entry to a phase, while another
    context streams NTT, ADD and MUL jobs. The job must end with the cause the
    specification gives, every job of the other context must match the model,
    and the memory outside the job's destinations and workspace too. A clean run
    gives the other context's rate without the fault, and the same job must run
    exactly after the last fault.
    """
    dut.tb_ecc_arm_i.value = 0
    dut.tb_bounds_arm_i.value = 0
    dut.tb_fault_ctx_i.value = 0
    dut.tb_ecc_single_i.value = 0
    dut.tb_ecc_both_i.value = 0
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    log_n, _, _, _, limbs = MID_JOB_SHAPE
    params, slot, plain, plain_slot, job = mid_job_keyswitch(builder)
    stream = Stream(env, builder, plain, 2)
    plan = builder.plan
    await prepare(env, plan)
    await env.setup_ring(2, ring_base(2), log2=RING_LOG2, bind=plain_slot)
    victim = 1
    dut.tb_fault_ctx_i.value = victim
    await env.write(b.ctx_reg(victim, b.CTX_BIND), slot)
    budget = keyswitch_cycles(build, params, plan.phases[0].jobs[0])
    stream.start()
    await ClockCycles(dut.clk_i, 2000)

    async def run_victim():
        doorbell = env.cycle
        ends = len(env.ends)
        await env.submit(victim, [job])
        return doorbell, ends

    async def wait_victim(ends, label):
        start = env.cycle
        while not [entry for entry in env.ends[ends:] if entry[0] == victim]:
            if env.errors:
                raise AssertionError(f"{label}: {env.errors[0]}")
            if env.cycle - start > budget:
                raise AssertionError(f"{label}: the KEYSWITCH did not end within {budget} cycles")
            await ClockCycles(dut.clk_i, 16)
        return [entry for entry in env.ends[ends:] if entry[0] == victim][0]

    # Clean run, for the other context's rate
    doorbell, ends = await run_victim()
    end = await wait_victim(ends, "clean run")
    clean = {"doorbell": doorbell, "cycles": end[3] - doorbell,
             "rate": stream.rate(doorbell, end[3])}
    env.log.info("clean KEYSWITCH: %d cycles, other context %.4f blocks per cycle",
                 clean["cycles"], clean["rate"])

    figures = []
    for point in FAULT_POINTS[kind]:
        label = f"{kind} at {phase_label(point)}"
        doorbell, ends = await run_victim()
        await wait_phase(env, point, budget)
        model_job = env.model.contexts[victim].job
        if model_job is None:
            raise AssertionError(f"{label}: the KEYSWITCH ended before the fault")
        fault_addr = 0
        if kind == "write":
            fault_addr = work_block(params, job, point)
            env.error_ranges.append((fault_addr, fault_addr + BLOCK_BYTES, "write"))
        elif kind == "ecc":
            dut.tb_ecc_arm_i.value = 1
        else:
            dut.tb_bounds_arm_i.value = 1
        # The model cannot foresee these, so the test sets the cause it intends
        model_job.cause, model_job.fault_addr = FAULT_CAUSES[kind], fault_addr
        env.model.ignore += env.model.destination_ranges(model_job)
        injected = env.cycle - doorbell
        end = await wait_victim(ends, label)
        fired = {"ecc": dut.tb_ecc_fired_o, "bounds": dut.tb_bounds_fired_o}.get(kind)
        if fired is not None and int(fired.value) != 1:
            env.error(f"{label}: the {kind} hook did not fire in the KEYSWITCH")
        dut.tb_ecc_arm_i.value = 0
        dut.tb_bounds_arm_i.value = 0
        env.error_ranges.clear()
        status = d.decode_status(end[1].status)
        if (status["code"], status["cause"]) != (d.CODE_FAULT, FAULT_CAUSES[kind]):
            env.error(f"{label}: status {status}, intended cause {FAULT_CAUSES[kind]}")
        rate = stream.rate(doorbell, end[3])
        figures.append((label, injected, end[3] - doorbell, rate))
        env.log.info("%s: injected at %d, ended at %d, other context %.4f blocks per cycle",
                     label, injected, end[3] - doorbell, rate)

        # Fault record, then recovery
        low = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_LO))
        high = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_HI))
        if low | high << 32 != fault_addr:
            env.error(f"{label}: FAULT_ADDR 0x{low | high << 32:x}, intended 0x{fault_addr:x}")
        await env.read(b.ctx_reg(victim, b.CTX_STATUS))
        if kind == "ecc":
            env.model.global_irq_status |= GLOBAL_IRQ_ECC_UNCORRECTABLE
            count = await env.read(b.REG_ECC_UNCORRECTABLE, check=False)
            if count < 1:
                env.error(f"{label}: ECC_UNCORRECTABLE did not count the injected word")
            await env.write(b.REG_ECC_UNCORRECTABLE, 0)
            await env.write(b.REG_GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ECC_UNCORRECTABLE)
        await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
        await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")

    # The same job again, exact, with the stream still running
    doorbell, ends = await run_victim()
    await wait_victim(ends, "the job after the faults")
    stream.stop()
    await settle(env, 400000, "the stream's last jobs")
    message = plan.phases[0].jobs[0].check(env.memory)
    if message:
        env.error(message)
    check_destinations(env, job, log_n, limbs, "the job after the faults")
    # Loss against the clean run over the same cycles from the doorbell
    for label, injected, length, rate in figures:
        same = stream.rate(clean["doorbell"], clean["doorbell"] + length)
        loss = 1 - rate / same if same else float("nan")
        print(f"KSW_MID_FAULT build={build.name} fault={label!r} injected={injected} "
              f"ended={length} clean_cycles={clean['cycles']} other_rate={rate:.4f} "
              f"clean_rate_same_window={same:.4f} clean_rate_whole={clean['rate']:.4f} "
              f"loss={loss:.4f}")
    await env.check_registers()
    await env.finish()


def make_mid_test(name, seed):
    async def test(dut):
        await mid_job_points(dut, seed, MID_KINDS[name])
    test.__name__ = name
    test.__qualname__ = name
    test.__doc__ = f"A {MID_KINDS[name]} fault at two points of a KEYSWITCH beside a stream."
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")(test)


ksw_work_write_error = make_mid_test("ksw_work_write_error", 613)
ksw_ecc_error = make_mid_test("ksw_ecc_error", 614)
ksw_bounds_error = make_mid_test("ksw_bounds_error", 615)


# Cases of the streaming schedule's review, timed from the ports only


STREAM_LATENCY = 200

# Interface specification, section Faults and kill
KILL_REQUEST_STOP = 4

# Blocks past an operand's end that a prefetch of its last blocks may reach
PREFETCH_REACH = 16

# Extra latency of the first blocks of every accumulator limb
LATE_CYCLES = 1000
LATE_BLOCKS = 4

# Cycles of the NTT stream alone before the KEYSWITCH joins it
ALONE_WINDOW = 30000

# Stop bounds of KEYSWITCH at N = 2^12 before the memory term, from the Stop time tables
KEYSWITCH_STOP = {"full": 23808, "small": 36224}
STOP_BURSTS = 512


def alu_wait_bound(build):
    """Four agt_alu tasks at the largest N of the build, 8N/W + 64 cycles each."""
    return 4 * (8 * (1 << build.log_n_max) // build.row_width + 64)


def stop_bound(build, latency):
    return KEYSWITCH_STOP[build.name] + latency + STOP_BURSTS


def key_poly_address(params, job, digit, component):
    step = limb_bytes(params.log_n)
    return job.addr[4] + (2 * digit + component) * (params.q_limbs + params.p_limbs) * step


def operand_ranges(params, job):
    """Each operand of a KEYSWITCH with the blocks a prefetch may run past its end."""
    lengths = spec_lengths(params.log_n, params.q_limbs, params.p_limbs, job.alpha, job.limbs)
    return [(address, address + length + PREFETCH_REACH * BLOCK_BYTES)
            for address, length in zip(job.addr, lengths)]


def running_test():
    """The cocotb test that runs, from the filter that the runner sets."""
    names = re.findall(r"\w+", os.environ.get("COCOTB_TEST_FILTER", ""))
    return names[-1] if names else "unknown"


async def kill_write(env, ctx):
    """Writes CTRL.KILL and returns the cycle of the edge that completed the write.

    The AXI order monitor logs requests from here on, each from its first valid
    cycle. env.write returns on the falling edge that saw PREADY, whose cycle
    number is that of the completing edge, so the access phase is checked to
    be still on the bus.
    """
    env.order.logging = True
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_KILL)
    dut = env.dut
    if not all(str(signal.value) == "1"
               for signal in (dut.apb_psel, dut.apb_penable, dut.apb_pready)):
        env.error(f"CTRL.KILL write of context {ctx} returned after its access phase, so "
                  f"its completing edge is not known")
    return env.cycle


def check_kill_requests(env, label, ranges, killed, end=None):
    """Fails every AR or AW of the ranges first valid after the kill's bound, before end.

    A request first valid at or before killed + KILL_REQUEST_STOP passes, one
    already valid at the kill edge included, whenever its ready comes. The
    monitor's log is then cleared and switched off. Returns the late requests.
    """
    order = env.order
    requests = ([("AR", entry) for entry in order.ar_log]
                + [("AW", entry) for entry in order.aw_log])
    mine = sorted(((kind, entry) for kind, entry in requests
                   if (end is None or entry["presented"] < end)
                   and any(low < entry["range"][1] and entry["range"][0] < high
                           for low, high in ranges)),
                  key=lambda request: request[1]["presented"])
    late = [(kind, entry) for kind, entry in mine
            if entry["presented"] > killed + KILL_REQUEST_STOP]
    for kind, entry in late[:8]:
        env.error(f"{label}: {kind} 0x{entry['range'][0]:x} on port {entry['port']} first "
                  f"valid {entry['presented'] - killed} cycles after the edge that completed "
                  f"the CTRL.KILL write (bound {KILL_REQUEST_STOP})")
    last = f"{mine[-1][1]['presented'] - killed:+d}" if mine else "none"
    line = (f"KSW_KILL_REQUESTS build={env.build.name} test={running_test()} "
            f"seed={env.seed} point={label!r} kill_edge={killed} requests={len(mine)} "
            f"last_first_valid={last} late={len(late)}")
    print(line)
    if "AGT_RESULTS_DIR" in os.environ:
        with open(RESULTS / "ksw_kill_requests.txt", "a") as log:
            log.write(line + "\n")
    order.logging = False
    order.ar_log.clear()
    order.aw_log.clear()
    return late


class Watch:
    """Every AR and AW the memory accepts, and a wait for the first one that matches."""

    def __init__(self, env):
        self.env = env
        self.log = []
        self.trigger = None
        self.hit = Event()
        env.request_watchers.append(self._seen)

    def _seen(self, kind, port, address, size):
        self.log.append((self.env.cycle, kind, port, address, size))
        if self.trigger is not None and self.trigger(kind, address):
            self.trigger = None
            self.hit.set()

    async def wait(self, trigger, max_cycles, label):
        self.hit.clear()
        self.trigger = trigger
        await First(self.hit.wait(), ClockCycles(self.env.dut.clk_i, max_cycles))
        if not self.hit.is_set():
            self.trigger = None
            raise AssertionError(f"{label}: no matching request within {max_cycles} cycles")
        return self.env.cycle

    def touching(self, low, high, start, end=None):
        return [entry for entry in self.log if entry[0] >= start
                and (end is None or entry[0] < end)
                and low < entry[3] + entry[4] and entry[3] < high]


def reads_in(low, high):
    """A trigger on the first AR that meets [low, high)."""
    return lambda kind, address: kind == "ar" and low <= address < high


async def wait_victim(env, ctx, ends, budget, label):
    """The first job end of a context after the given count, stopping at a new error."""
    start = env.cycle
    errors = len(env.errors)
    while True:
        found = [entry for entry in env.ends[ends:] if entry[0] == ctx]
        if found:
            return found[0]
        if len(env.errors) > errors:
            raise AssertionError(f"{label}: {env.errors[errors]}")
        if env.cycle - start > budget:
            status = await env.read(b.ctx_reg(ctx, b.CTX_STATUS), check=False)
            bursts = [(port.port, len(port.reads), len(port.pending_b)) for port in env.ports]
            reads = [f"0x{read['range'][0]:x} beat {read['beat']}" for port in env.ports
                     for read in port.reads]
            raise AssertionError(f"{label}: context {ctx} did not end a job within {budget} "
                                 f"cycles, STATUS 0x{status:x}, reads and writes outstanding "
                                 f"by port {bursts}, reads at {reads[:8]}")
        await ClockCycles(env.dut.clk_i, 16)


def check_destinations(env, job, log_n, limbs, what):
    """Errors for the job's destinations that differ from the model's."""
    for address in job.addr[2:4]:
        seen = env.memory.read_limbs(address, log_n, limbs)
        if not np.array_equal(seen, env.model.memory.read_limbs(address, log_n, limbs)):
            env.error(f"destination 0x{address:x} of {what} differs from the model")


def destination_failures(env, job, params, label):
    failures = []
    for address in job.addr[2:4]:
        seen = env.memory.read_limbs(address, params.log_n, job.limbs)
        if not np.array_equal(seen, env.model.memory.read_limbs(address, params.log_n,
                                                                 job.limbs)):
            failures.append(f"{label}: destination 0x{address:x} differs from the model")
    return failures


async def late_accumulator(dut, seed):
    """T1: the first blocks of every accumulator limb answer 1,000 cycles late.

    The KEYSWITCH of MID_JOB_SHAPE has two digits, so digit 1 and ModDown read
    accumulator limbs back. It must end done, match the model and pass the
    decryption check.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    builder = KeyBuilder(env.build, seed)
    params, slot, _, _, job = mid_job_keyswitch(builder)
    plan = builder.plan
    await prepare(env, plan)
    step = limb_bytes(params.log_n)
    for limb in range(2 * (job.limbs + params.p_limbs)):
        start = job.addr[5] + limb * step
        env.read_delay_ranges.append((start, start + LATE_BLOCKS * BLOCK_BYTES, LATE_CYCLES))
    start = env.cycle
    await run_phase(env, plan, plan.phases[0], "KEYSWITCH with late accumulator reads")
    if not env.delayed_reads:
        env.error("no accumulator read was delayed, so the case was not reached")
    print(f"KSW_LATE_ACCUMULATOR build={env.build.name} cycles={env.cycle - start} "
          f"delayed_reads={env.delayed_reads} delay={LATE_CYCLES}")
    await env.finish()


async def beside_ntt(dut, seed):
    """T2: a KEYSWITCH beside NTT jobs of contexts on every other job slot.

    Each other context keeps its ring filled with NTT jobs. Their result blocks
    per cycle are measured alone and while the KEYSWITCH runs, and every job
    must match the model.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    params, slot, plain, plain_slot, job = mid_job_keyswitch(builder)
    others = list(range(2, 1 + build.job_slots))
    streams = [Stream(env, builder, plain, ctx, opcodes=(d.OP_NTT,)) for ctx in others]
    plan = builder.plan
    await prepare(env, plan)
    for ctx in others:
        await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=plain_slot)
    victim = 1
    await env.write(b.ctx_reg(victim, b.CTX_BIND), slot)
    budget = keyswitch_cycles(build, params, plan.phases[0].jobs[0])
    for stream in streams:
        stream.start()
    await ClockCycles(dut.clk_i, 4000)
    alone = env.cycle
    await ClockCycles(dut.clk_i, ALONE_WINDOW)
    ends = len(env.ends)
    await env.submit(victim, [job])
    doorbell = env.cycle
    end = await wait_victim(env, victim, ends, budget, "KEYSWITCH beside NTT jobs")
    for stream in streams:
        stream.stop()
    await settle(env, 400000, "the NTT streams' last jobs")
    status = d.decode_status(end[1].status)
    if status["code"] != d.CODE_DONE:
        env.error(f"KEYSWITCH beside NTT jobs: status {status}")
    message = plan.phases[0].jobs[0].check(env.memory)
    if message:
        env.error(f"KEYSWITCH beside NTT jobs: {message}")
    for failure in destination_failures(env, job, params, "KEYSWITCH beside NTT jobs"):
        env.error(failure)
    for stream in streams:
        without = stream.rate(alone, alone + ALONE_WINDOW)
        beside = stream.rate(doorbell, end[3])
        loss = 1 - beside / without if without else float("nan")
        print(f"KSW_BESIDE_NTT build={build.name} ctx={stream.ctx} other_contexts={len(others)} "
              f"keyswitch_cycles={end[3] - doorbell} ntt_jobs={stream.count} "
              f"rate_without={without:.4f} rate_beside={beside:.4f} loss={loss:.4f}")
    await env.check_registers()
    await env.finish()


async def kill_and_rerun(env, watch, case, label, trigger, delay, beside=None):
    """Kills the KEYSWITCH a delay after the first request that matches the trigger.

    Returns the kill cycle and the cycles to its status write. The kill must end
    with code killed within the stop bound, no request of the job's operands may
    be first valid more than KILL_REQUEST_STOP cycles after the kill edge, and
    the same job then runs exactly.
    beside is awaited in the cycle of the kill write, to queue another job there.
    """
    dut = env.dut
    params, job, victim, budget = case["params"], case["job"], case["victim"], case["budget"]
    ends = len(env.ends)
    await env.submit(victim, [job])
    await watch.wait(trigger, budget, label)
    await ClockCycles(dut.clk_i, delay)
    if env.model.contexts[victim].job is None:
        raise AssertionError(f"{label}: the KEYSWITCH ended before the kill")
    if beside is not None:
        await beside()
    killed = await kill_write(env, victim)
    end = await wait_victim(env, victim, ends, budget, label)
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (d.CODE_KILLED, d.CAUSE_KILL):
        env.error(f"{label}: status {status}, intended killed with cause KILL")
    stop = end[3] - killed
    if stop > stop_bound(env.build, STREAM_LATENCY):
        env.error(f"{label}: status write {stop} cycles after the kill, above the stop bound "
                  f"{stop_bound(env.build, STREAM_LATENCY)}")
    check_kill_requests(env, label, case["operands"], killed)

    # The kill ends a few cycles after the status write's B response
    await ClockCycles(dut.clk_i, 64)
    await env.read(b.ctx_reg(victim, b.CTX_STATUS))
    await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
    await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE)

    ends = len(env.ends)
    await env.submit(victim, [job])
    end = await wait_victim(env, victim, ends, budget, f"the job after the {label}")
    if d.decode_status(end[1].status)["code"] != d.CODE_DONE:
        env.error(f"the job after the {label}: status {d.decode_status(end[1].status)}")
    message = case["check"](env.memory)
    if message:
        env.error(f"the job after the {label}: {message}")
    for failure in destination_failures(env, job, params, f"the job after the {label}"):
        env.error(failure)
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")
    return killed, stop


async def kill_setup(dut, seed, opcodes):
    """The mid-job KEYSWITCH on context 1 and a stream of the given opcodes on context 2."""
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    params, slot, plain, plain_slot, job = mid_job_keyswitch(builder)
    stream = Stream(env, builder, plain, 2, opcodes=opcodes)
    plan = builder.plan
    await prepare(env, plan)
    await env.setup_ring(2, ring_base(2), log2=RING_LOG2, bind=plain_slot)
    victim = 1
    await env.write(b.ctx_reg(victim, b.CTX_BIND), slot)
    case = {"params": params, "job": job, "victim": victim,
            "operands": operand_ranges(params, job),
            "budget": keyswitch_cycles(build, params, plan.phases[0].jobs[0]),
            "check": plan.phases[0].jobs[0].check}
    return env, Watch(env), stream, case


async def kill_alu_wait(dut, seed):
    """T3: a kill at the first accumulator read, with an ADD of another context queued.

    The first AR of a workspace block starts the first pass that reads an
    accumulator back. An ADD job of context 2 is submitted in the cycle of the
    kill. Its time from the doorbell to its status write, less the same job's
    time on an idle block, is its wait, which must stay within four agt_alu
    tasks at the largest N (the Streams section). The kill must end within the
    stop bound of the Interface specification.
    """
    env, watch, stream, case = await kill_setup(dut, seed, (d.OP_ADD,))
    build = env.build
    other = stream.ctx

    async def one_add():
        ends = len(env.ends)
        await env.submit(other, [stream.next_job()])
        return ends, env.cycle

    async def add_length(ends, doorbell, label):
        end = await wait_victim(env, other, ends, 100000, label)
        return end[3] - doorbell

    alone = []
    for _ in range(2):
        ends, doorbell = await one_add()
        alone.append(await add_length(ends, doorbell, "ADD on an idle block"))
        await settle(env, 100000, "ADD on an idle block")
    queued = {}

    async def queue_add():
        queued["ends"], queued["doorbell"] = await one_add()

    workspace = case["job"].addr[5]
    step = limb_bytes(case["params"].log_n)
    high = workspace + 2 * (case["job"].limbs + case["params"].p_limbs) * step
    label = "kill at the first accumulator read"
    killed, stop = await kill_and_rerun(env, watch, case, label, reads_in(workspace, high), 0,
                                        beside=queue_add)
    length = await add_length(queued["ends"], queued["doorbell"], "ADD queued at the kill")
    wait = length - max(alone)
    if wait > alu_wait_bound(build):
        env.error(f"{label}: the ADD took {length} cycles against {max(alone)} alone, a wait "
                  f"of {wait} above {alu_wait_bound(build)}")
    await settle(env, 100000, "the last jobs")
    print(f"KSW_KILL_ALU_WAIT build={build.name} add_alone={max(alone)} add_at_kill={length} "
          f"wait={wait} wait_bound={alu_wait_bound(build)} stop={stop} "
          f"stop_bound={stop_bound(build, STREAM_LATENCY)}")
    await env.check_registers()
    await env.finish()


async def kill_transform(dut, seed):
    """T7: kills in mid-transform, each followed by an exact job of the same context.

    The first point is the inverse transform of digit 1's last limb, half a
    limb transform after the first AR of digit 1's last source block has had
    its latency. The second is the forward transform of digit 1's first
    outputs, half a limb transform after the first read of digit 1's key past
    the 16 blocks a prefetch from digit 0 can reach. Context 2 keeps its ring
    filled with NTT, ADD and MUL jobs throughout.
    """
    env, watch, stream, case = await kill_setup(dut, seed, (d.OP_NTT, d.OP_ADD, d.OP_MUL))
    build = env.build
    params, job = case["params"], case["job"]
    log_n = params.log_n
    step = limb_bytes(log_n)
    transform = (1 << log_n) * log_n // build.row_width + 64 * 2
    source_end = job.addr[0] + 2 * job.alpha * step
    key = key_poly_address(params, job, 1, 0) + 16 * BLOCK_BYTES
    points = [("kill in digit 1's inverse transforms",
               reads_in(source_end - BLOCK_BYTES, source_end), STREAM_LATENCY + transform // 2),
              ("kill in digit 1's forward transforms",
               reads_in(key, key_poly_address(params, job, 1, 1)), transform // 2)]
    stream.start()
    await ClockCycles(dut.clk_i, 2000)
    for label, trigger, delay in points:
        killed, stop = await kill_and_rerun(env, watch, case, label, trigger, delay)
        print(f"KSW_KILL_TRANSFORM build={build.name} point={label!r} stop={stop} "
              f"stop_bound={stop_bound(build, STREAM_LATENCY)}")
    stream.stop()
    await settle(env, 400000, "the stream's last jobs")
    await env.check_registers()
    await env.finish()


# A kill while ARREADY is held low

AR_STALL_CYCLES = 300
APB_WRITE_CYCLES = 4

# (key reads accepted before the stall, cycles from the stall's start to the kill edge)
AR_STALL_POINTS = [(6, 12), (18, 140), (40, 290)]

# Cycles after a stall's release in which a queued read of the job must show on AR
AR_QUEUE_WINDOW = 8


def nth_read(low, high, count):
    """A trigger on the count-th AR that meets [low, high)."""
    seen = []

    def trigger(kind, address):
        if kind == "ar" and low <= address < high:
            seen.append(address)
        return len(seen) >= count
    return trigger


def stall_reads(env, ranges, since, killed, status):
    """The job's reads waiting at the kill edge, and errors for reads not answered in time.

    Every read of the job first valid before its status AW must have had its
    last beat before that AW.
    """
    reads = [read for read in env.order.ar_log if read["presented"] >= since
             and any(low < read["range"][1] and read["range"][0] < high for low, high in ranges)]
    held = [read for read in reads if read["presented"] <= killed
            and (read["accepted"] is None or read["accepted"] > killed)]
    failures = [f"read 0x{read['range'][0]:x} on port {read['port']} (first valid at cycle "
                f"{read['presented']}) had its last beat at cycle {read['last']}, not before "
                f"the status AW at cycle {status}"
                for read in reads if read["presented"] < status
                and (read["last"] is None or read["last"] >= status)]
    return held, failures


async def kill_in_stall(env, watch, case, reads, point):
    """One KEYSWITCH killed point cycles into an ARREADY stall of every port, then run again.

    Reads are logged from the submit on, so the drain check sees the reads
    accepted before the stall.
    """
    dut = env.dut
    params, job, victim, budget = case["params"], case["job"], case["victim"], case["budget"]
    label = f"kill {point} cycles into an ARREADY stall after {reads} key reads"
    key_low = job.addr[4]
    key_high = key_low + spec_lengths(params.log_n, params.q_limbs, params.p_limbs,
                                      job.alpha, job.limbs)[4]
    ends = len(env.ends)
    env.order.logging = True
    since = env.cycle
    await env.submit(victim, [job])
    await watch.wait(nth_read(key_low, key_high, reads), budget, label)

    # Stall, and the kill inside it
    for port in env.ports:
        port.set_pause("ar", itertools.repeat(True))
    stall = env.cycle

    async def release():
        await ClockCycles(dut.clk_i, AR_STALL_CYCLES)
        for port in env.ports:
            port.set_pause("ar", None)

    releaser = cocotb.start_soon(release())
    await ClockCycles(dut.clk_i, point - APB_WRITE_CYCLES)
    if env.model.contexts[victim].job is None:
        raise AssertionError(f"{label}: the KEYSWITCH ended before the kill")
    killed = await kill_write(env, victim)
    if not stall < killed < stall + AR_STALL_CYCLES:
        env.error(f"{label}: the kill edge at cycle {killed} missed the stall from cycle "
                  f"{stall}")
    try:
        end = await wait_victim(env, victim, ends, budget + AR_STALL_CYCLES, label)
    finally:
        releaser.cancel()
        for port in env.ports:
            port.set_pause("ar", None)

    # Status, stop time and the reads of the job
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (d.CODE_KILLED, d.CAUSE_KILL):
        env.error(f"{label}: status {status}, intended killed with cause KILL")
    stop = end[3] - killed
    bound = stop_bound(env.build, STREAM_LATENCY + AR_STALL_CYCLES)
    if stop > bound:
        env.error(f"{label}: status write {stop} cycles after the kill, above {bound}")
    aw = [write["presented"] for write in env.order.aw_log if write["presented"] >= since
          and write["range"][0] <= end[1].status_address < write["range"][1]]
    if not aw:
        raise AssertionError(f"{label}: no status AW logged")
    held, failures = stall_reads(env, case["operands"], since, killed, aw[0])
    for failure in failures[:4]:
        env.error(f"{label}: {failure}")
    if not held:
        env.error(f"{label}: no read of the job waited at the kill edge, so the case was "
                  f"not reached")
    shown = " ".join(f"{read['port']}:0x{read['range'][0]:x}@{read['presented'] - killed:+d}"
                     for read in held)
    late = check_kill_requests(env, label, case["operands"], killed)
    print(f"KSW_KILL_AR_STALL build={env.build.name} key_reads={reads} point={point} "
          f"kill_in_stall={killed - stall} held_at_kill=[{shown}] late={len(late)} "
          f"undrained={len(failures)} stop={stop} stop_bound={bound}")

    # The same job again, with the same stall and no kill. The job's reads that
    # follow the held ones just after the release show that reads were queued
    await ClockCycles(dut.clk_i, 64)
    await env.read(b.ctx_reg(victim, b.CTX_STATUS))
    await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
    await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE)
    ends = len(env.ends)
    await env.submit(victim, [job])
    await watch.wait(nth_read(key_low, key_high, reads), budget, f"the job after the {label}")
    for port in env.ports:
        port.set_pause("ar", itertools.repeat(True))
    await ClockCycles(dut.clk_i, AR_STALL_CYCLES)
    env.order.logging = True
    released = env.cycle
    for port in env.ports:
        port.set_pause("ar", None)
    await ClockCycles(dut.clk_i, AR_QUEUE_WINDOW)
    queued = sum(read["presented"] > released and any(
        low < read["range"][1] and read["range"][0] < high for low, high in case["operands"])
        for read in env.order.ar_log)
    env.order.logging = False
    env.order.ar_log.clear()
    env.order.aw_log.clear()
    print(f"KSW_KILL_AR_STALL_QUEUE build={env.build.name} key_reads={reads} "
          f"reads_after_release={queued} window={AR_QUEUE_WINDOW}")
    if not queued:
        env.error(f"the job after the {label}: no read of the job within {AR_QUEUE_WINDOW} "
                  f"cycles of the release of the same stall, so no read was shown queued")
    end = await wait_victim(env, victim, ends, budget + AR_STALL_CYCLES,
                            f"the job after the {label}")
    if d.decode_status(end[1].status)["code"] != d.CODE_DONE:
        env.error(f"the job after the {label}: status {d.decode_status(end[1].status)}")
    message = case["check"](env.memory)
    if message:
        env.error(f"the job after the {label}: {message}")
    for failure in destination_failures(env, job, params, f"the job after the {label}"):
        env.error(failure)
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")


async def kill_ar_stall(dut, seed):
    """Kills of the KEYSWITCH while ARREADY is low on every port, beside NTT and ADD jobs.

    With PF_MODE 2, every port holds ARREADY low for AR_STALL_CYCLES from an
    accepted key read of the job, and the CTRL.KILL write completes inside the
    stall. Reads of the job that wait for the port must be withdrawn, except
    one already valid, which must stay valid until its ARREADY. Every read of
    the job must be answered before its status AW, the status must say killed
    with cause KILL, and context 2 must stay exact. The job then runs again
    under the same stall without a kill, must be exact, and must show a read
    soon after the release, so that the stall point is known to hold queued
    reads.
    """
    env, watch, stream, case = await kill_setup(dut, seed, (d.OP_NTT, d.OP_ADD))
    await env.write(b.REG_PF_MODE, 2)
    env.order.track_beats = True
    stream.start()
    await ClockCycles(dut.clk_i, 2000)
    for reads, point in AR_STALL_POINTS:
        await kill_in_stall(env, watch, case, reads, point)
    stream.stop()
    await settle(env, 400000, "the stream's last jobs")
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_late_accumulator(dut):
    """T1: accumulator reads 1,000 cycles late."""
    await late_accumulator(dut, 621)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_beside_ntt(dut):
    """T2: a KEYSWITCH beside NTT jobs on every other job slot."""
    await beside_ntt(dut, 622)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_kill_alu_wait(dut):
    """T3: another context's ALU wait after a kill in mid-pass."""
    await kill_alu_wait(dut, 623)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_kill_transform(dut):
    """T7: kills in mid-transform, each followed by an exact job."""
    await kill_transform(dut, 624)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_kill_ar_stall(dut):
    """Kills of a KEYSWITCH inside an ARREADY stall, each followed by an exact job."""
    await kill_ar_stall(dut, 625)
