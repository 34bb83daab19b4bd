"""KEYSWITCH tests of one-digit shapes, ModDown in place, faults in ModDown and random shapes."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import keyswitch_descriptor, keyswitch_layout, keyswitch_placements
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ksw_overlap_tests import (check_at_once, dirty_workspace, recover_victim, rerun_victim,
                               watch_error_beats, watch_status_write)
from ksw_tests import (STREAM_LATENCY, TIMEOUT_US, KeyBuilder, Stream, check_kill_requests,
                       decryption_check, key_poly_address, keyswitch_cycles, kill_write,
                       run_phase, serialize_apb, spec_lengths, stop_bound, wait_victim)
from ops_tests import RING_LOG2, background, descriptor, prepare, ring_base
from usecase_tests import RECOVERY_BUDGET, Requests, largest_partition_job

LONG = os.environ.get("AGT_KSW_LONG") == "1"

# Seed of ksw_random_shapes, printed by the test so that a failing draw can be run again
RANDOM_SEED = int(os.environ.get("AGT_KSW_SEED", "7301"))

# A prefetch started by a demand read reaches at most this many blocks past it
PREFETCH_REACH = 16

VICTIM = 1
STREAM_CTX = 2
LARGE_CTX = 3
PLAIN_CTX = 3

RESULTS = Path(os.environ.get("AGT_RESULTS_DIR", "."))


def report(line):
    """Prints a figure line and appends it to ksw_sched.txt in the build folder."""
    print(line)
    with open(RESULTS / "ksw_sched.txt", "a") as log:
        log.write(line + "\n")


# Placing one KEYSWITCH


def keyswitch_job(builder, ctx, shape, moves=None, cause=d.CAUSE_NONE, fault_addr=0,
                  source_in_key=False, undefined=False, name=""):
    """A KEYSWITCH of shape (log N, Q, K, alpha, l) with its operands moved as asked.

    moves maps an operand index to a function of (addresses, limb bytes, lengths)
    that gives its new address. With source_in_key the source is the first l
    limbs of key polynomial (0, 0), which a KEYSWITCH only reads. With undefined
    both destinations and the workspace are left out of the memory compare.
    """
    log_n, q_limbs, p_limbs, alpha, limbs = shape
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=sum(shape) % 7)
    case = builder.case(params, alpha)
    step = limb_bytes(log_n)
    base = builder.region(params, limbs + 4, alpha)
    addresses, _ = keyswitch_layout(params, limbs, alpha, base, gap=4 * step)
    lengths = spec_lengths(log_n, q_limbs, p_limbs, alpha, limbs)
    for operand, move in (moves or {}).items():
        addresses[operand] = move(addresses, step, lengths)
    if source_in_key:
        addresses[0] = addresses[4]
        source = case.key.reshape(-1, q_limbs + p_limbs, 1 << log_n)[0][:limbs].copy()
    else:
        source = builder.residues(params, limbs)
        source[:, 0] = [params.consts[i]["q"] - 1 for i in range(limbs)]
    builder.plan.placements += keyswitch_placements(params, limbs, alpha, addresses, source,
                                                    case.key)
    job = keyswitch_descriptor(limbs, alpha, addresses)
    dirty_workspace(builder, params, job)
    check = None
    if cause == d.CAUSE_NONE and not undefined:
        check = decryption_check(case, source, addresses)
    if undefined:
        builder.plan.undefined += [(addresses[2], addresses[2] + lengths[2]),
                                   (addresses[3], addresses[3] + lengths[3]),
                                   (addresses[5], addresses[5] + lengths[5])]
    builder.add(ctx, job, cause, fault_addr, check=check, name=name or f"{shape}")
    return params, job


def new_builder(build, seed):
    builder = KeyBuilder(build, seed)
    builder.plan.undefined = []
    return builder


def at(operand):
    return lambda addresses, step, lengths: addresses[operand]


def shifted(operand, limbs=0, blocks=0):
    return lambda addresses, step, lengths: addresses[operand] + limbs * step + blocks * BLOCK_BYTES


def pair_phases(builder, jobs, plain=None):
    """Jobs two at a time on contexts 1 and 2, each with its own slot, beside a third context."""
    for start in range(0, len(jobs), 2):
        pair = jobs[start:start + 2]
        binds = {}
        for ctx, (shape, _) in zip((1, 2), pair):
            params = builder.shape_params(*shape[:3], skip=sum(shape) % 7)
            binds[ctx] = builder.slot(params)
        if plain is not None:
            binds[PLAIN_CTX] = builder.slot(plain)
        builder.new_phase(binds)
        for ctx, (shape, options) in zip((1, 2), pair):
            keyswitch_job(builder, ctx, shape, **options)
        if plain is not None:
            background(builder, plain, PLAIN_CTX, 2)


# Plans


# One digit (ceil(l/alpha) = 1) at dnum 1 to 4, with l = Q and l below Q,
# (log N, Q, K, alpha, l) and the job's options
SINGLE_DIGIT_JOBS = [
    ((12, 4, 4, 4, 4), {"name": "dnum 1, l = Q"}),
    ((12, 4, 4, 4, 3), {"moves": {2: at(0)}, "name": "dnum 1, l = 3, ADDR2 = ADDR0"}),
    ((12, 4, 2, 2, 2), {"name": "dnum 2, l = alpha"}),
    ((12, 4, 2, 2, 1), {"moves": {3: at(0)}, "name": "dnum 2, l = 1, ADDR3 = ADDR0"}),
    ((12, 6, 3, 2, 2), {"source_in_key": True, "name": "dnum 3, l = 2, source in the key"}),
    ((12, 6, 3, 2, 1), {"name": "dnum 3, l = 1"}),
    ((12, 8, 2, 2, 2), {"moves": {3: at(0)}, "name": "dnum 4, l = 2, ADDR3 = ADDR0"}),
    ((12, 4, 1, 1, 1), {"moves": {2: at(0)}, "name": "dnum 4, alpha = K = 1, ADDR2 = ADDR0"}),
    ((13, 5, 3, 3, 2), {"name": "N = 2^13, dnum 2, l = 2"}),
    ((12, 3, 3, 3, 3), {"source_in_key": True, "moves": {2: at(0)},
                        "name": "dnum 1, source in the key, ADDR2 = ADDR0"}),
]


def single_digit_plan(build):
    """One digit (ceil(l/alpha) = 1) at dnum 1 to 4, l = Q and below, in place and from the key.

    Two contexts run one job each per phase beside a third context's jobs.
    Every result is compared with the model and decrypted.
    """
    builder = new_builder(build, 711)
    plain = builder.shape_params(12, 2, 0, skip=9)
    pair_phases(builder, SINGLE_DIGIT_JOBS, plain)
    return builder.plan


def sliced_single_shape(build):
    """One digit whose digit and special limbs both exceed the slicing limit of 18."""
    return (build.log_n_max, 20, 20, 20, 3)


def sliced_single_plan(build):
    """One sliced digit at the build's largest N with ADDR3 = ADDR0, beside a third context."""
    builder = new_builder(build, 712)
    plain = builder.shape_params(12, 2, 0, skip=9)
    shape = sliced_single_shape(build)
    params = builder.shape_params(*shape[:3], skip=sum(shape) % 7)
    builder.new_phase({1: builder.slot(params), PLAIN_CTX: builder.slot(plain)})
    keyswitch_job(builder, 1, shape, moves={3: at(0)}, name=f"sliced one digit {shape}")
    background(builder, plain, PLAIN_CTX, 2)
    return builder.plan


# ModDown in place at several digit counts, then the overlaps the specification allows
IN_PLACE_JOBS = [
    ((12, 6, 3, 2, 6), {"moves": {2: at(0)}, "name": "3 digits, ADDR2 = ADDR0"}),
    ((12, 6, 3, 2, 4), {"moves": {3: at(0)}, "name": "2 of 3 digits, ADDR3 = ADDR0"}),
    ((12, 4, 4, 4, 4), {"moves": {3: at(0)}, "name": "1 digit, ADDR3 = ADDR0"}),
    ((12, 8, 2, 2, 7), {"moves": {2: at(0)}, "name": "4 digits, l = 7, ADDR2 = ADDR0"}),
]
PARTIAL_JOBS = [
    ((12, 6, 3, 2, 6), {"moves": {2: shifted(0, limbs=-5)}, "undefined": True,
                        "name": "ADDR2 ends on source limb 0"}),
    ((12, 4, 4, 4, 3), {"moves": {3: lambda addresses, step, lengths:
                                  addresses[0] + lengths[0] - BLOCK_BYTES},
                        "undefined": True, "name": "ADDR3 starts in the source's last block"}),
    ((12, 6, 3, 3, 5), {"moves": {2: shifted(0, blocks=1), 3: shifted(0, limbs=-5, blocks=1)},
                        "undefined": True, "name": "ADDR2 one block past ADDR0, ADDR3 below"}),
    ((12, 4, 2, 2, 4), {"moves": {3: shifted(0, limbs=2)}, "undefined": True,
                        "name": "ADDR3 on source limb 2"}),
    ((12, 6, 3, 2, 6), {"moves": {2: shifted(0, limbs=1)}, "undefined": True,
                        "name": "ADDR2 on source limb 1"}),
    ((12, 4, 4, 4, 4), {"moves": {3: shifted(0, limbs=1)}, "undefined": True,
                        "name": "one digit, ADDR3 on source limb 1"}),
]

# Overlaps that fault FIELD with a destination at the source, shape (12, 6, 3, 2, 4)
FORBIDDEN_SHAPE = (12, 6, 3, 2, 4)
FORBIDDEN = [
    ("ADDR2 = ADDR0, ADDR3 one block past it", {2: at(0), 3: shifted(0, blocks=1)}),
    ("ADDR3 = ADDR0, ADDR2 ends in its first block",
     {3: at(0), 2: shifted(0, limbs=-4, blocks=1)}),
    ("ADDR2 = ADDR0, workspace in the source's last block",
     {2: at(0), 5: lambda addresses, step, lengths: addresses[0] + lengths[0] - BLOCK_BYTES}),
    ("ADDR3 = ADDR0, key ends in the source's first block",
     {3: at(0), 4: lambda addresses, step, lengths: addresses[0] - lengths[4] + BLOCK_BYTES}),
    ("ADDR2 = ADDR0, table in the source's last block",
     {2: at(0), 1: lambda addresses, step, lengths: addresses[0] + lengths[0] - BLOCK_BYTES}),
]


def in_place_plan(build):
    """ModDown in place and the destination overlaps that the specification allows or faults.

    ADDR2 or ADDR3 equal to ADDR0 at one to four digits must be exact and
    decrypt. A destination that partly overlaps the source must end done and
    leave everything outside both destinations and the workspace as it was,
    and the same context's next in-place job must be exact. With a destination
    at the source, a second destination, the workspace, the key or the table
    that overlaps it faults FIELD with FAULT_ADDR zero and writes nothing, and
    the context's next job runs.
    """
    builder = new_builder(build, 713)
    plain = builder.shape_params(12, 2, 0, skip=9)
    pair_phases(builder, IN_PLACE_JOBS, plain)
    for start in range(0, len(PARTIAL_JOBS), 2):
        pair = PARTIAL_JOBS[start:start + 2]
        binds = {PLAIN_CTX: builder.slot(plain)}
        for ctx, (shape, _) in zip((1, 2), pair):
            binds[ctx] = builder.slot(builder.shape_params(*shape[:3], skip=sum(shape) % 7))
        builder.new_phase(binds)
        for ctx, (shape, options) in zip((1, 2), pair):
            keyswitch_job(builder, ctx, shape, **options)
            keyswitch_job(builder, ctx, shape, moves={2 + ctx % 2: at(0)},
                          name=f"{shape} in place after a partial overlap")
        background(builder, plain, PLAIN_CTX, 1)

    params = builder.shape_params(*FORBIDDEN_SHAPE[:3], skip=sum(FORBIDDEN_SHAPE) % 7)
    slot = builder.slot(params)
    contexts = list(range(4, 4 + len(FORBIDDEN)))
    builder.new_phase({**{ctx: slot for ctx in contexts}, PLAIN_CTX: builder.slot(plain)})
    good = builder.place(builder.residues(params, 2))
    for ctx, (name, moves) in zip(contexts, FORBIDDEN):
        keyswitch_job(builder, ctx, FORBIDDEN_SHAPE, moves=moves, cause=d.CAUSE_FIELD, name=name)
        if ctx == contexts[0]:
            keyswitch_job(builder, ctx, FORBIDDEN_SHAPE, moves={2: at(0)},
                          name="ADDR2 = ADDR0 after the fault")
        else:
            builder.add(ctx, descriptor(d.OP_ADD, 2, good, good, builder.reserve(12, 2)),
                        name=name + ", next job")
    background(builder, plain, PLAIN_CTX, 1)
    return builder.plan


# Pairs run at once on contexts 1 and 2, each with its options
CONCURRENT_PAIRS = [
    (((12, 6, 3, 2, 6), {"moves": {2: at(0)}, "name": "context 1, 3 digits, ADDR2 = ADDR0"}),
     ((12, 8, 2, 2, 8), {"name": "context 2, 4 digits"})),
    (((12, 4, 4, 4, 3), {"name": "context 1, 1 digit, l = 3"}),
     ((12, 6, 3, 3, 6), {"moves": {3: at(0)}, "name": "context 2, 2 digits, ADDR3 = ADDR0"})),
]
CONCURRENT_PROFILES = [AxiProfile.random(), AxiProfile(latency=(50, 400), stall=0.5,
                                                       interleave=True)]


def concurrent_plan(build):
    """Two KEYSWITCH jobs of different contexts and slots at once, one in place, each decrypted."""
    builder = new_builder(build, 714)
    for pair in CONCURRENT_PAIRS:
        pair_phases(builder, list(pair))
    return builder.plan


def random_shape(rng, build):
    """(log N, Q, K, alpha, l) and the destination at the source (None, 2 or 3)."""
    dnum = rng.randint(1, 4)
    alpha = rng.randint(1, 4)
    p_limbs = rng.randint(alpha, 5)
    q_limbs = rng.randint((dnum - 1) * alpha + 1, dnum * alpha)
    pick = rng.random()
    if pick < 0.3:
        limbs = q_limbs
    elif pick < 0.5:
        limbs = rng.randint(1, min(alpha, q_limbs))
    else:
        limbs = rng.randint(1, q_limbs)
    log_n = 13 if rng.random() < 0.15 else 12
    return (log_n, q_limbs, p_limbs, alpha, limbs), rng.choice([None, None, 2, 3])


def random_sliced_shape(rng, build):
    """A shape above the slicing limit at the build's largest N, with few ciphertext limbs."""
    alpha = rng.randint(19, 22)
    p_limbs = rng.randint(alpha, 22)
    q_limbs = rng.randint(alpha, min(2 * alpha, build.q_limbs))
    return (build.log_n_max, q_limbs, p_limbs, alpha, rng.randint(1, 3)), rng.choice([None, 2, 3])


def random_draws(build, seed):
    """The phases of a random run: two shapes each, with the memory profile of the phase."""
    rng = random.Random(seed)
    phases = []
    for _ in range(4 if LONG else 2):
        shapes = [random_shape(rng, build) for _ in range(2)]
        profile = rng.choice(["fixed", "random", "stall"])
        phases.append((shapes, profile, rng.randint(0, 250)))
    if LONG:
        phases.append(([random_sliced_shape(rng, build)], "random", 0))
    return phases


def random_plan(build, seed=RANDOM_SEED):
    """Random shapes across dnum, l, digit size and in-place destinations, two at a time."""
    builder = new_builder(build, seed)
    for shapes, _, _ in random_draws(build, seed):
        jobs = []
        for shape, in_place in shapes:
            name = f"{shape}" + (f" ADDR{in_place} = ADDR0" if in_place else "")
            jobs.append((shape, {"moves": {in_place: at(0)} if in_place else None,
                                 "name": name}))
        pair_phases(builder, jobs)
    return builder.plan


def profile_of(kind, latency):
    if kind == "fixed":
        return AxiProfile.fixed(latency)
    if kind == "stall":
        return AxiProfile(latency=(1, max(2, latency)), stall=0.5, interleave=True)
    return AxiProfile.random()


PLANS = {
    "ksw_single_digit": single_digit_plan,
    "ksw_sliced_single": sliced_single_plan,
    "ksw_sched_in_place": in_place_plan,
    "ksw_sched_two_at_once": concurrent_plan,
    "ksw_random_shapes": random_plan,
}


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


async def run_plan(dut, name, seed, profiles=None, concurrent=False):
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    plan = PLANS[name](env.build)
    await prepare(env, plan)
    env.model.ignore += plan.undefined
    requests = Requests(env)
    for number, phase in enumerate(plan.phases):
        if profiles is not None:
            env.set_profile(profiles[number % len(profiles)])
        start = env.cycle
        await run_phase(env, plan, phase, f"phase {number} of {name}")
        if not concurrent:
            continue
        check_at_once(env, requests, plan, phase, phase.jobs, number, start, report,
                      "KSW_SCHED_TWO_AT_ONCE")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_single_digit(dut):
    """One digit at dnum 1 to 4, l = Q and below, in place and with the source in the key."""
    await run_plan(dut, "ksw_single_digit", 721)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_sliced_single(dut):
    """One sliced digit at the largest N with ADDR3 = ADDR0."""
    await run_plan(dut, "ksw_sliced_single", 722)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_sched_in_place(dut):
    """ModDown in place, the partial overlaps allowed and those that fault FIELD."""
    await run_plan(dut, "ksw_sched_in_place", 723)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_sched_two_at_once(dut):
    """Two KEYSWITCH jobs at once, one in place, under random latency and stalls."""
    await run_plan(dut, "ksw_sched_two_at_once", 724, CONCURRENT_PROFILES, concurrent=True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_random_shapes(dut):
    """Random KEYSWITCH shapes, destinations and memory timing from AGT_KSW_SEED."""
    build = os.environ.get("AGT_BUILD", "full")
    draws = random_draws(b.BUILDS[build], RANDOM_SEED)
    report(f"KSW_RANDOM seed={RANDOM_SEED} build={build} draws={draws}")
    await run_plan(dut, "ksw_random_shapes", RANDOM_SEED,
                   [profile_of(kind, latency) for _, kind, latency in draws])


# Faults and kills in ModDown, timed from the AXI addresses


# Three digits with l = Q, so that every key block of the key range is read
MODDOWN_SHAPE = (12, 6, 3, 2, 6)

# One digit with l = Q and ADDR2 = ADDR0, so ModDown of component 1 runs first
SINGLE_MODDOWN_SHAPE = (12, 4, 4, 4, 4)

# ModDown reads the source and the own digit's key limbs, and writes destination
# limb i only after it has read source limb i, so both strikes must land in
# ModDown. Cleared, the strikes may fall back to reads before ModDown.
MODDOWN_READS_SOURCE = True


class ModDownTracker:
    """Requests of one KEYSWITCH, with the start of the first ModDown marked.

    Destination c is written only by ModDown of accumulator c, and that of
    component 0 runs first unless ADDR2 equals ADDR0. Where the accumulators are
    kept in the workspace, every digit writes each special limb of the first
    component's accumulator once, so a read of such a block after its last
    write is ModDown loading it. The first
    of these two marks the start. The last digit's passes still run while
    one of its key blocks of an extended limb outside the digit has not been
    requested or is outstanding at the memory. With l = Q every key block of the
    key range is read, so an error on the first read of one faults the job.
    """

    def __init__(self, env, params, job):
        self.env = env
        step = limb_bytes(params.log_n)
        limbs, alpha = job.limbs, job.alpha
        lengths = spec_lengths(params.log_n, params.q_limbs, params.p_limbs, alpha, limbs)
        self.source = (job.addr[0], job.addr[0] + lengths[0])
        self.key = (job.addr[4], job.addr[4] + lengths[4])
        first = 1 if job.addr[2] == job.addr[0] else 0
        self.destination = (job.addr[2 + first], job.addr[2 + first] + lengths[2])
        self.digits = -(-limbs // alpha)
        special = job.addr[5] + (first * (limbs + params.p_limbs) + limbs) * step
        self.special = (special, special + params.p_limbs * step)
        self.operands = [(address, address + length + PREFETCH_REACH * BLOCK_BYTES)
                         for address, length in zip(job.addr, lengths)]
        last = -(-limbs // alpha) - 1
        own = range(last * alpha, min((last + 1) * alpha, limbs))
        self.last_keys = set()
        for component in (0, 1):
            poly = key_poly_address(params, job, last, component)
            for limb in range(limbs + params.p_limbs):
                if limb in own:
                    continue
                slot_limb = limb if limb < limbs else params.q_limbs + limb - limbs
                start = poly + slot_limb * step
                self.last_keys.update(range(start, start + step, BLOCK_BYTES))
        self.reset()

    def reset(self):
        self.requested = set()
        self.read_blocks = set()
        self.after_reads = set()
        self.moddown = False
        self.mark = None
        self.special_writes = {}
        self.events = {"any": [], "source": [], "key": []}
        self.before = {"source": 0, "key": 0}
        self.action = None

    def keys_going(self):
        if len(self.requested) < len(self.last_keys):
            return True
        return any(read["range"][0] in self.last_keys for port in self.env.ports
                   for read in port.reads)

    def category(self, kind, address):
        if kind != "ar":
            return None
        if self.source[0] <= address < self.source[1]:
            return "source"
        if self.key[0] <= address < self.key[1]:
            return "key"
        return None

    def see(self, kind, port, address, size):
        if kind == "ar" and address in self.last_keys:
            self.requested.add(address)
        if not self.moddown and self.destination[0] <= address < self.destination[1]:
            self.moddown, self.mark = True, "destination write"
        if self.special[0] <= address < self.special[1]:
            writes = self.special_writes.get(address, 0)
            if kind == "aw":
                self.special_writes[address] = writes + 1
            elif writes >= self.digits and not self.moddown:
                self.moddown, self.mark = True, "accumulator read"
        if not any(low <= address < high for low, high in self.operands):
            return
        category = self.category(kind, address)
        fresh = False
        if category == "key":
            fresh = address not in self.read_blocks
        elif category == "source":
            # ModDown may read a source block that a digit read before
            fresh = address not in (self.after_reads if self.moddown else self.read_blocks)
        if kind == "ar":
            self.read_blocks.add(address)
            if self.moddown:
                self.after_reads.add(address)
        hits = []
        if self.moddown:
            self.events["any"].append(self.keys_going())
            hits.append(("after", "any", len(self.events["any"]) - 1))
            if category and fresh:
                self.events[category].append(address)
                hits.append(("after", category, len(self.events[category]) - 1))
        elif category and fresh:
            self.before[category] += 1
            hits.append(("before", category, self.before[category] - 1))
        if self.action is not None:
            point, act = self.action
            if point in hits:
                self.action = None
                act(address, self.events["any"][-1] if self.moddown else False)

    def point(self, kind):
        """The strike point of a clean run and whether it lies where the test aims."""
        if kind == "kill":
            going = [index for index, flag in enumerate(self.events["any"]) if flag]
            if going:
                return ("after", "any", (going[0] + going[-1]) // 2), True
            return ("after", "any", 0), False
        category = "source" if kind == "source" else "key"
        found = self.events[category]
        if found:
            return ("after", category, len(found) // 2), True
        if not self.before[category]:
            raise AssertionError(f"clean run: no {category} read")
        return ("before", category, self.before[category] - 1), False


def moddown_keyswitch(builder, shape, in_place):
    params = builder.shape_params(*shape[:3], skip=3)
    slot = builder.slot(params)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    builder.new_phase({VICTIM: slot})
    job = builder.keyswitch(VICTIM, params, shape[3], shape[4], in_place=in_place)
    return params, slot, plain_slot, job


async def moddown_faults(dut, seed, kinds, shape=MODDOWN_SHAPE, in_place=None):
    """Kills and read errors in the first ModDown, one struck run each.

    The KEYSWITCH of the shape runs on context 1 while context 2 keeps its
    ring filled with NTT, ADD and MUL jobs, at a fixed latency of 200 cycles.
    A clean run records the requests from the start of the first ModDown as
    ModDownTracker marks it. A kill strikes at the middle one of those that
    came while the last digit's key reads were still going (at the mark where
    none did). A source or key read error answers SLVERR to the middle one of
    the first reads of a source or key block after the mark. Where the clean
    run has none, as on a schedule whose ModDown reads no source limb, it takes
    the last such read before the mark. Each struck run must end with its
    status within the stop bound, with nothing of the job outstanding or
    issued afterwards and nothing written outside its destinations and
    workspace. A BCONV of the largest partition then runs on context 3, and
    the same KEYSWITCH on a new source must be exact and decrypt.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    params, slot, plain_slot, job = moddown_keyswitch(builder, shape, in_place)
    plain = builder.plan.slots[plain_slot]
    stream = Stream(env, builder, plain, STREAM_CTX)
    _, large_slot, large_job = largest_partition_job(builder, build)
    plan = builder.plan
    await prepare(env, plan)
    await env.setup_ring(STREAM_CTX, ring_base(STREAM_CTX), log2=RING_LOG2, bind=plain_slot)
    await env.setup_ring(LARGE_CTX, ring_base(LARGE_CTX), log2=RING_LOG2, bind=large_slot)
    requests = Requests(env)
    tracker = ModDownTracker(env, params, job)
    env.request_watchers.append(tracker.see)
    await env.write(b.ctx_reg(VICTIM, b.CTX_BIND), slot)
    budget = keyswitch_cycles(build, params, plan.phases[0].jobs[0])
    case = {"params": params, "job": job, "slot": slot, "budget": budget,
            "large_job": large_job, "builder": builder, "tracker": tracker,
            "ring": [(ring_base(VICTIM), ring_base(VICTIM) + (64 << RING_LOG2))]}
    stream.start()
    await ClockCycles(dut.clk_i, 2000)

    # Clean run, for the strike points
    tracker.reset()
    ends = len(env.ends)
    await env.submit(VICTIM, [job])
    doorbell = env.cycle
    end = await wait_victim(env, VICTIM, ends, budget, "clean run")
    clean_cycles = end[3] - doorbell
    points = [(kind, *tracker.point(kind)) for kind in kinds]
    report(f"KSW_MODDOWN_CLEAN build={build.name} shape={shape} in_place={in_place} "
           f"cycles={clean_cycles} mark={tracker.mark!r} "
           f"requests_after_mark={len(tracker.events['any'])} "
           f"beside_last_digit_keys={sum(tracker.events['any'])} "
           f"source_reads_after={len(tracker.events['source'])} "
           f"key_reads_after={len(tracker.events['key'])}")
    for kind, point, aimed in points:
        if MODDOWN_READS_SOURCE and kind != "kill" and not aimed:
            raise AssertionError(f"clean run: no {kind} read after the start of ModDown")

    for kind, point, aimed in points:
        label = f"{kind} at {point}"
        await moddown_struck(env, requests, case, kind, point, aimed, label)
        report(f"KSW_MODDOWN_FAULT build={build.name} shape={shape} kind={kind} point={point} "
              f"aimed={int(aimed)} clean_cycles={clean_cycles} stop={case['stop']} "
              f"stop_bound={stop_bound(build, STREAM_LATENCY)}")
    stream.stop()
    await env.wait_idle(RECOVERY_BUDGET)
    for port in env.ports:
        if port.reads or port.pending_b:
            env.error(f"port {port.port} has bursts outstanding after the run")
    await env.check_registers()
    await env.finish()


async def moddown_struck(env, requests, case, kind, point, aimed, label):
    """One struck KEYSWITCH, the checks after it and the same job on a new source."""
    dut = env.dut
    params, job, budget, tracker = case["params"], case["job"], case["budget"], case["tracker"]
    operands = tracker.operands
    snapshot = watch_status_write(env, requests, operands)
    strike = {}

    def act(address, going):
        strike.update(cycle=env.cycle, going=going)
        if kind != "kill":
            # Added before the memory answers this read, so it is the first one in error
            strike["block"] = address
            env.error_ranges.append((address, address + BLOCK_BYTES, "read"))

    senders = watch_error_beats(env, strike)

    tracker.reset()
    tracker.action = (point, act)
    ends = len(env.ends)
    await env.submit(VICTIM, [job])
    doorbell = env.cycle
    while "cycle" not in strike:
        if [entry for entry in env.ends[ends:] if entry[0] == VICTIM]:
            raise AssertionError(f"{label}: the job ended before the strike")
        if env.cycle - doorbell > budget:
            raise AssertionError(f"{label}: the strike point never came")
        await ClockCycles(dut.clk_i, 1)
    tracker.action = None
    if kind == "kill":
        if aimed and not strike["going"]:
            env.error(f"{label}: the clean run's ModDown started while the last digit's keys "
                      f"were going, but they had ended at the strike")
        struck = await kill_write(env, VICTIM)
    end = await wait_victim(env, VICTIM, ends, budget, label)
    requests.on_write = None
    for port, send in senders:
        port.r.send_nowait = send
    if kind != "kill":
        if "beat" not in strike:
            env.error(f"{label}: no erroneous beat of 0x{strike['block']:x} was sent")
        struck = strike.get("beat", strike["cycle"])
    status = d.decode_status(end[1].status)
    intended = (d.CODE_KILLED, d.CAUSE_KILL) if kind == "kill" else (d.CODE_FAULT, d.CAUSE_READ)
    if (status["code"], status["cause"]) != intended:
        env.error(f"{label}: status {status}, intended code and cause {intended}")
    if "cycle" not in snapshot:
        env.error(f"{label}: no status write of the victim's entry was seen")
    status_cycle = snapshot.get("cycle", end[3])
    case["stop"] = status_cycle - struck
    if case["stop"] > stop_bound(env.build, STREAM_LATENCY):
        env.error(f"{label}: status write {case['stop']} cycles after the strike, above the "
                  f"stop bound {stop_bound(env.build, STREAM_LATENCY)}")
    for entry in snapshot.get("outstanding", []):
        env.error(f"{label}: {entry[0]} of 0x{entry[2]:x} on port {entry[1]} still outstanding "
                  f"at the status write")
    if kind == "kill":
        check_kill_requests(env, label, operands, struck, status_cycle)
    await ClockCycles(dut.clk_i, 64)
    await env.check_registers(contexts=[VICTIM], slots=[case["slot"]])
    if kind != "kill":
        low = await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_LO))
        high = await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_HI))
        if low | high << 32 != strike["block"]:
            env.error(f"{label}: FAULT_ADDR 0x{low | high << 32:x}, intended "
                      f"0x{strike['block']:x}")
        env.error_ranges.clear()
    # Source, table and key as they were; destinations and workspace are undefined
    kept = [(low, high - PREFETCH_REACH * BLOCK_BYTES) for low, high in operands]
    kept = [kept[0], kept[1], kept[4]]
    for start, stop in env.memory.differences(env.model.memory, ignore=env.model.ignore):
        if any(low < stop and start < high for low, high in kept):
            env.error(f"{label}: memory at 0x{start:x}..0x{stop:x} of the job's source, table "
                      f"or key differs from the model")

    await recover_victim(env, requests, case, operands, status_cycle, label,
                         killed=kind == "kill")

    # The same job on a new source, so that nothing read ahead can pass
    await rerun_victim(env, case, params, job, budget, label)
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_moddown_kill(dut):
    """A kill in ModDown of the first component while the last digit's passes still run."""
    await moddown_faults(dut, 731, ["kill"])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_moddown_read_errors(dut):
    """SLVERR on a source read and on a key read in ModDown of the first component."""
    await moddown_faults(dut, 732, ["source", "key"])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_moddown_single_digit(dut):
    """A kill and source and key read errors in the first ModDown of one digit, ADDR2 = ADDR0."""
    await moddown_faults(dut, 733, ["kill", "source", "key"], SINGLE_MODDOWN_SHAPE, 2)
