"""KEYSWITCH kills and key read errors where slices, phases and two jobs meet."""

import os
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from agt_env import RESP_SLVERR, AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ksw_overlap_tests import (PREFETCH_REACH, Boundary, recover_victim, rerun_victim, strike_end,
                               watch_error_beats, watch_status_write)
from ksw_tests import (STREAM_LATENCY, TIMEOUT_US, KeyBuilder, Stream, destination_failures,
                       key_poly_address, keyswitch_cycles, serialize_apb, spec_lengths, wait_victim)
from ops_tests import RING_LOG2, prepare, ring_base
from usecase_tests import RECOVERY_BUDGET, Requests, largest_partition_job

RESULTS = Path(os.environ.get("AGT_RESULTS_DIR", "."))

VICTIM = 1
STREAM_CTX = 2
OTHER_CTX = 2
LARGE_CTX = 3

# KEYSWITCH rows of the Interface specification's stop bound tables, before the
# memory term, by log N
KEYSWITCH_STOP = {"full": {12: 23808, 13: 47104, 14: 93696, 15: 186880, 16: 158208},
                  "small": {12: 36224, 13: 72064, 14: 113024}}
STOP_BURSTS = 512

# Conversion inputs of one slice at most, at the build's largest N
SLICE_INPUTS = 18

# Extra B latency of every held special-limb write
HOLD_CYCLES = 3000


def report(line):
    """Prints a figure line and appends it to ksw_strike.txt in the build folder."""
    print(line)
    with open(RESULTS / "ksw_strike.txt", "a") as log:
        log.write(line + "\n")


# Shapes, (log N, Q, K, alpha, l)


def strike_shape(build, scenario):
    top = build.log_n_max
    return {
        # One digit of 20 limbs in two input slices of 10, and K = 20 in slices too
        "slice": (top, 20, 20, 20, 20),
        # Three digits, ADDR2 = ADDR0, so the ModDown of component 0 runs last and in place
        "in_place": (12, 6, 3, 2, 6),
        # Digit 2 beside digit 1's passes, with a second context's KEYSWITCH
        "beside": (12, 6, 3, 2, 6),
        # One digit and K = 20 special limbs, more than a slice takes
        "held": (top, 2, 20, 2, 2),
        "dnum4": (12, 8, 2, 2, 8),
        # Digits of 2, 2 and 1 limbs of Q = 6
        "levels": (12, 6, 3, 2, 5),
        # Digit 1's last passes beside digit 2's source loads
        "last_pass": (12, 6, 3, 2, 6),
        # ADDR2 = ADDR0, the last passes of component 1's ModDown beside component 0's
        "in_place_moddown": (12, 6, 3, 2, 6),
        # dnum 1 with l = 3 below Q = 4, beside a dnum 4 KEYSWITCH with l below Q
        "dnum1_beside_dnum4": (12, 4, 4, 4, 3),
        # dnum 4 with l = 7 below Q = 8, beside a dnum 1 KEYSWITCH with l below Q
        "dnum4_beside_dnum1": (12, 8, 2, 2, 7),
    }[scenario]


# The second context's KEYSWITCH, four digits so that it outlasts the victim's digit 2
BESIDE_SHAPE = (12, 8, 2, 2, 8)

# The other context's KEYSWITCH by scenario, run at once with the victim's
OTHER_SHAPES = {"beside": BESIDE_SHAPE, "dnum1_beside_dnum4": (12, 8, 2, 2, 7),
                "dnum4_beside_dnum1": (12, 4, 4, 4, 3)}

# Scenarios whose victim has ADDR2 = ADDR0
IN_PLACE = ("in_place", "in_place_moddown")

# Phase boundaries of the last-pass strikes, ("digit", j) for the DOUT of digit j
# before the DIN of digit j + 1, ("moddown",) for the first ModDown before the second
LAST_PASS_BOUNDARY = {"last_pass": ("digit", 1), "in_place_moddown": ("moddown",),
                      "dnum1_beside_dnum4": ("moddown",), "dnum4_beside_dnum1": ("digit", 0)}

# Key limbs of the phase before that count as its last passes, a group's worth
LAST_PASS_LIMBS = 4

# The digit boundary struck, counted as the digit before it
BOUNDARY_DIGIT = {"beside": 1, "dnum4": 2, "levels": 1}


def key_blocks(params, job):
    """Key blocks of both polynomials of every used digit, limbs below l and special limbs."""
    step = limb_bytes(params.log_n)
    blocks = set()
    for digit in range(-(-job.limbs // job.alpha)):
        for component in (0, 1):
            poly = key_poly_address(params, job, digit, component)
            for limb in range(job.limbs + params.p_limbs):
                slot_limb = limb if limb < job.limbs else params.q_limbs + limb - job.limbs
                start = poly + slot_limb * step
                blocks.update(range(start, start + step, BLOCK_BYTES))
    return blocks


# Scenarios that the model runs alone in both builds
MODEL_SCENARIOS = ["slice", "in_place", "held", "dnum4", "levels", "last_pass", "in_place_moddown",
                   "dnum1_beside_dnum4", "dnum4_beside_dnum1"]


def model_plan(build, scenario):
    """The scenario's KEYSWITCH alone, for a run on the model with the decryption check."""
    builder = KeyBuilder(build, 820)
    shape = strike_shape(build, scenario)
    params = builder.shape_params(*shape[:3], skip=3)
    builder.new_phase({VICTIM: builder.slot(params)})
    builder.keyswitch(VICTIM, params, shape[3], shape[4],
                      in_place=2 if scenario in IN_PLACE else None)
    return builder.plan


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


# Strike points, from the requests at the ports


class Tracker:
    """Requests of one KEYSWITCH, with the points where a strike may land.

    A subclass names the points and whether each lies where the test aims. A
    clean run records them, and the struck run strikes at the chosen one. The
    first request of every key block is kept in the clean run's order, so a key
    read error can hit the next key block when none is outstanding.
    """

    def __init__(self, env, params, job):
        self.env = env
        self.params = params
        self.job = job
        self.step = limb_bytes(params.log_n)
        lengths = spec_lengths(params.log_n, params.q_limbs, params.p_limbs, job.alpha,
                               job.limbs)
        self.ranges = [(address, address + length)
                       for address, length in zip(job.addr, lengths)]
        self.keys = key_blocks(params, job)
        self.key_order = []
        self.recording = True
        self.action = None
        self.reset()

    def reset(self):
        self.points = []
        self.requested = set()

    def see(self, kind, port, address, size):
        if kind == "ar" and address in self.keys and address not in self.requested:
            self.requested.add(address)
            if self.recording:
                self.key_order.append(address)
        aimed = self.point(kind, address)
        if aimed is None:
            return
        self.points.append(aimed)
        if self.action is not None and self.action[0] == len(self.points) - 1:
            self.address = address
            action = self.action[1]
            self.action = None
            action(aimed)

    def point(self, kind, address):
        raise NotImplementedError

    def choose(self):
        """The middle of the aimed points, or the fallback where the clean run had none."""
        hits = [index for index, aimed in enumerate(self.points) if aimed]
        if hits:
            return (hits[0] + hits[-1]) // 2, True
        if not self.points:
            raise AssertionError(f"clean run: no {self.name} seen")
        return 0, False

    def meets(self, low, high, indices):
        return any(self.ranges[index][0] < high and low < self.ranges[index][1]
                   for index in indices)

    def passes_going(self):
        """A read of the key or a read or write of the workspace is outstanding."""
        for port in self.env.ports:
            for read in port.reads:
                if self.meets(*read["range"], (4, 5)):
                    return True
            for low, high in port.writes:
                if self.meets(low, high, (5,)):
                    return True
        return False

    def outstanding_keys(self):
        return [(port, read) for port in self.env.ports for read in port.reads
                if read["range"][0] in self.keys]


class DigitTracker(Tracker):
    """Source reads of digit j + 1 past the prefetch reach, aimed while digit j still reads keys."""

    name = "source read of the next digit"

    def __init__(self, env, params, job, digit):
        self.boundary = Boundary(env, params, job, digit)
        super().__init__(env, params, job)

    def reset(self):
        super().reset()
        self.boundary.reset()

    def point(self, kind, address):
        if not self.boundary.see(kind, address):
            return None
        return self.boundary.overlaps[-1]


class SliceTracker(Tracker):
    """First source reads of the digit's second input slice, aimed while the passes stream.

    Digit 0 of the slice shape has 20 limbs, more than one slice takes, so it
    converts them in two slices of 10. The first read of a source block of limbs
    10 to 19, at least PREFETCH_REACH blocks into them, is the second slice's load.
    """

    name = "source read of the second slice"

    def __init__(self, env, params, job):
        super().__init__(env, params, job)
        inputs = min(job.alpha, job.limbs)
        slices = -(-inputs // SLICE_INPUTS)
        if slices < 2 or inputs % slices:
            raise AssertionError(f"digit of {inputs} limbs: no even slices")
        first = inputs // slices
        self.source = (job.addr[0] + first * self.step + PREFETCH_REACH * BLOCK_BYTES,
                       job.addr[0] + 2 * first * self.step)

    def reset(self):
        super().reset()
        self.read = set()

    def point(self, kind, address):
        if kind != "ar" or not self.source[0] <= address < self.source[1]:
            return None
        if address in self.read:
            return None
        self.read.add(address)
        return self.passes_going()


class InPlaceTracker(Tracker):
    """Writes of ADDR2 = ADDR0, aimed once a destination limb is whole and before the last.

    With ADDR2 equal to ADDR0 the ModDown of component 1 runs first, so every
    write of ADDR2 belongs to the last ModDown.
    """

    name = "write of ADDR2"

    def __init__(self, env, params, job):
        if job.addr[2] != job.addr[0]:
            raise AssertionError("the in-place job needs ADDR2 = ADDR0")
        super().__init__(env, params, job)

    def reset(self):
        super().reset()
        self.written = set()

    def whole_limbs(self):
        blocks = self.step // BLOCK_BYTES
        start = self.job.addr[2]
        return sum(all(start + limb * self.step + block * BLOCK_BYTES in self.written
                       for block in range(blocks)) for limb in range(self.job.limbs))

    def point(self, kind, address):
        low, high = self.ranges[2]
        if kind != "aw" or not low <= address < high:
            return None
        whole = self.whole_limbs()
        self.written.add(address)
        return 1 <= whole < self.job.limbs


class HeldTracker(Tracker):
    """The last digit's writes of the first ModDown's special limbs, each held at its B response.

    The first ModDown is that of component 0 (of component 1 with ADDR2 =
    ADDR0), and its accumulator's special limbs are taken at workspace limbs
    c(l + K) + l to c(l + K) + l + K - 1. Every digit writes each special
    block once, so a write after digits - 1 earlier ones is the last digit's,
    and it gets HOLD_CYCLES of extra B latency. The strike lands at the last of
    these writes, when the MIN of that component is due, aimed while an earlier
    held write still waits for its B response.
    """

    name = "held special-limb write"

    def __init__(self, env, params, job):
        super().__init__(env, params, job)
        self.digits = -(-job.limbs // job.alpha)
        first = 1 if job.addr[2] == job.addr[0] else 0
        start = job.addr[5] + (first * (job.limbs + params.p_limbs) + job.limbs) * self.step
        self.special = (start, start + params.p_limbs * self.step)
        self.holds = []

    def reset(self):
        super().reset()
        self.writes = {}
        for hold in getattr(self, "holds", []):
            self.env.delay_ranges.remove(hold)
        self.holds = []

    def pending(self):
        return any(self.special[0] <= low < self.special[1]
                   for port in self.env.ports for low, _ in port.writes)

    def point(self, kind, address):
        if kind != "aw" or not self.special[0] <= address < self.special[1]:
            return None
        count = self.writes.get(address, 0)
        self.writes[address] = count + 1
        if count != self.digits - 1:
            return None
        aimed = self.pending()
        # Added before the memory takes the write's data, so its B response waits
        hold = (address, address + BLOCK_BYTES, HOLD_CYCLES)
        self.env.delay_ranges.append(hold)
        self.holds.append(hold)
        return aimed

    def choose(self):
        if not self.points:
            raise AssertionError(f"clean run: no {self.name} seen")
        return len(self.points) - 1, self.points[-1]


class LastPassTracker(Tracker):
    """First reads of the last passes' key blocks of a phase, aimed while the next one loads.

    The phase before is the DOUT of digit j, whose passes read key limbs (j, c, m)
    of the extended limbs m outside the digit, or the first ModDown, of component
    1 when ADDR2 = ADDR0 and else of component 0, whose own-limb passes read key
    limbs (t, c, i) of each limb i of own digit t. The next phase's loads are
    reads of digit j + 1's source, or the second ModDown's reads of its
    accumulator's special limbs once every digit has written them, at least
    PREFETCH_REACH blocks into either range, so no prefetch of the phase before
    counts. The next phase's passes read key limbs (j + 1, c, m), or (t, c', i)
    of the other component, and their first read (other than of a block that a
    prefetch of the phase before may reach) ends its input stage as far as the
    ports show it. The clean run ranks the key limbs of the phase before by
    their last read, and the last LAST_PASS_LIMBS of them are the last passes.
    A point is the first read of one of their blocks, aimed from the next
    phase's first load until its first key read, and a read error fails that
    very block.
    """

    name = "key read of the last passes"
    strike_own = True

    def __init__(self, env, params, job, boundary):
        self.last_limbs = None
        super().__init__(env, params, job)
        step, alpha, limbs = self.step, job.alpha, job.limbs
        self.boundary = boundary
        digits = -(-limbs // alpha)
        first = 1 if job.addr[2] == job.addr[0] else 0
        if boundary[0] == "digit":
            digit = boundary[1]
            phase_limbs = self.dout_keys(digit)
            next_limbs = self.dout_keys(digit + 1)
            low = job.addr[0] + (digit + 1) * alpha * step
            high = job.addr[0] + min((digit + 2) * alpha, limbs) * step
            self.written = 0
        else:
            phase_limbs = self.mout_keys(first)
            next_limbs = self.mout_keys(1 - first)
            low = job.addr[5] + ((1 - first) * (limbs + params.p_limbs) + limbs) * step
            high = low + params.p_limbs * step
            self.written = digits
        self.loads = (low + PREFETCH_REACH * BLOCK_BYTES, high)
        self.limb_of = {block: start for start in phase_limbs
                        for block in range(start, start + step, BLOCK_BYTES)}
        reach = {block for start in phase_limbs
                 for block in range(start + step, start + step + PREFETCH_REACH * BLOCK_BYTES,
                                    BLOCK_BYTES)}
        self.next_keys = {block for start in next_limbs
                          for block in range(start, start + step, BLOCK_BYTES)} - reach
        self.summary = ""

    def dout_keys(self, digit):
        """Key limbs (j, c, m) of digit j's passes, m outside the digit."""
        params, job, alpha, limbs = self.params, self.job, self.job.alpha, self.job.limbs
        own = range(digit * alpha, min((digit + 1) * alpha, limbs))
        found = []
        for component in (0, 1):
            poly = key_poly_address(params, job, digit, component)
            for limb in range(limbs + params.p_limbs):
                if limb not in own:
                    slot_limb = limb if limb < limbs else params.q_limbs + limb - limbs
                    found.append(poly + slot_limb * self.step)
        return found

    def mout_keys(self, component):
        """Key limbs (t, c, i) of the own-limb passes of component c's ModDown."""
        return [key_poly_address(self.params, self.job, limb // self.job.alpha, component)
                + limb * self.step for limb in range(self.job.limbs)]

    def reset(self):
        super().reset()
        self.events = []
        self.fresh = set()
        self.load_writes = {}
        self.loading = None
        self.next_passes = None
        self.last_read = {}

    def point(self, kind, address):
        if kind == "ar" and self.next_passes is None and address in self.next_keys:
            self.next_passes = self.env.cycle
        if not self.loads[0] <= address < self.loads[1]:
            limb = self.limb_of.get(address)
            if kind != "ar" or limb is None:
                return None
            self.last_read[limb] = self.env.cycle
            if address in self.fresh:
                return None
            self.fresh.add(address)
            aimed = self.loading is not None and self.next_passes is None
            if self.last_limbs is None:
                self.events.append((limb, aimed, self.env.cycle))
                return None
            return aimed if limb in self.last_limbs else None
        if kind == "aw":
            self.load_writes[address] = self.load_writes.get(address, 0) + 1
        elif self.loading is None and self.load_writes.get(address, 0) >= self.written:
            self.loading = self.env.cycle
        return None

    def choose(self):
        if self.last_limbs is None:
            if self.loading is None:
                raise AssertionError("clean run: no load of the next phase seen")
            ranked = sorted(self.last_read, key=self.last_read.get)
            self.last_limbs = set(ranked[-LAST_PASS_LIMBS:])
            self.points = [aimed for limb, aimed, _ in self.events if limb in self.last_limbs]
            last = [cycle for limb, _, cycle in self.events if limb in self.last_limbs]
            self.summary = (f" first_load={self.loading} next_key_read={self.next_passes} "
                            f"last_pass_reads={min(last)}.."
                            f"{max(self.last_read[limb] for limb in self.last_limbs)}")
        index, aimed = super().choose()
        if not aimed:
            raise AssertionError(f"clean run: no first read of the last passes' key blocks came "
                                 f"while the next phase loaded,{self.summary}")
        return index, aimed


# The test


def other_ranges(env, contexts):
    """Rings, and destinations and workspace of jobs in flight, of the other contexts."""
    ranges = [(ring_base(ctx), ring_base(ctx) + (64 << RING_LOG2)) for ctx in contexts]
    for ctx in contexts:
        job = env.model.contexts[ctx].job
        if job is not None:
            ranges += env.model.destination_ranges(job)
    return ranges


async def run_strike(dut, seed, scenario, kind):
    """A kill or a key read SLVERR at the scenario's strike point, and what must follow.

    The victim KEYSWITCH runs on context 1 at a fixed memory latency of 200
    cycles, beside context 2's stream of NTT, ADD and MUL jobs or, in the
    scenarios of OTHER_SHAPES, context 2's own KEYSWITCH on another job slot. A clean run
    (with the special-limb writes held in the scenario held) must be exact and
    decrypt, and it gives the strike point. The struck run then kills the job, or
    answers SLVERR to the latest key read of the job that is outstanding there
    (to the next key block of the clean run's order if none is, and to the key
    read at the point itself for LastPassTracker). The job must end
    with the status the specification gives within its stop bound, with nothing
    of it outstanding at the status write or issued after it, and with memory
    outside its destinations and workspace as the model has it. Context 2's
    KEYSWITCH must end done and exact, a BCONV of the largest partition must run
    on context 3, and the same KEYSWITCH on a new source must be exact and
    decrypt.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    shape = strike_shape(build, scenario)
    params = builder.shape_params(*shape[:3], skip=3)
    slot = builder.slot(params)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    binds = {VICTIM: slot}
    other = None
    other_shape = OTHER_SHAPES.get(scenario)
    if other_shape is not None:
        other_params = builder.shape_params(*other_shape[:3], skip=5)
        binds[OTHER_CTX] = builder.slot(other_params)
    builder.new_phase(binds)
    job = builder.keyswitch(VICTIM, params, shape[3], shape[4],
                            in_place=2 if scenario in IN_PLACE else None)
    if other_shape is not None:
        other_job = builder.keyswitch(OTHER_CTX, other_params, other_shape[3], other_shape[4],
                                      top=True, name="the other context's KEYSWITCH")
        other = {"job": other_job, "params": other_params, "slot": binds[OTHER_CTX],
                 "check": builder.plan.phases[0].jobs[1].check}
        stream = None
    else:
        stream = Stream(env, builder, plain, STREAM_CTX)
    _, large_slot, large_job = largest_partition_job(builder, build)
    plan = builder.plan
    await prepare(env, plan)
    if stream is not None:
        await env.setup_ring(STREAM_CTX, ring_base(STREAM_CTX), log2=RING_LOG2, bind=plain_slot)
    await env.setup_ring(LARGE_CTX, ring_base(LARGE_CTX), log2=RING_LOG2, bind=large_slot)
    requests = Requests(env)
    if scenario in BOUNDARY_DIGIT:
        tracker = DigitTracker(env, params, job, BOUNDARY_DIGIT[scenario])
    elif scenario in LAST_PASS_BOUNDARY:
        tracker = LastPassTracker(env, params, job, LAST_PASS_BOUNDARY[scenario])
    else:
        tracker = {"slice": SliceTracker, "in_place": InPlaceTracker,
                   "held": HeldTracker}[scenario](env, params, job)
    env.request_watchers.append(tracker.see)
    await env.write(b.ctx_reg(VICTIM, b.CTX_BIND), slot)
    if other is not None:
        await env.write(b.ctx_reg(OTHER_CTX, b.CTX_BIND), other["slot"])
    budget = sum(keyswitch_cycles(build, plan.slots[phase_slot], entry)
                 for entry, phase_slot in zip(plan.phases[0].jobs,
                                              (slot, other and other["slot"])))
    hold = HOLD_CYCLES if scenario == "held" else 0
    bound = KEYSWITCH_STOP[build.name][params.log_n] + STREAM_LATENCY + hold + STOP_BURSTS
    case = {"params": params, "job": job, "slot": slot, "budget": budget, "tracker": tracker,
            "large_job": large_job, "builder": builder, "other": other, "bound": bound,
            "neighbours": [OTHER_CTX if other else STREAM_CTX, LARGE_CTX],
            "ring": [(ring_base(VICTIM), ring_base(VICTIM) + (64 << RING_LOG2))],
            "operands": [(low, high + PREFETCH_REACH * BLOCK_BYTES)
                         for low, high in tracker.ranges]}
    if stream is not None:
        case["neighbours_memory"] = [(stream.low, stream.high)]
        stream.start()
        await ClockCycles(dut.clk_i, 2000)
    else:
        case["neighbours_memory"] = []

    # Clean run, for the strike point
    tracker.reset()
    ends = len(env.ends)
    await submit(env, case)
    doorbell = env.cycle
    end = await wait_victim(env, VICTIM, ends, budget, "clean run")
    clean_cycles = end[3] - doorbell
    if d.decode_status(end[1].status)["code"] != d.CODE_DONE:
        env.error(f"clean run: status {d.decode_status(end[1].status)}")
    message = plan.phases[0].jobs[0].check(env.memory)
    if message:
        env.error(f"clean run: {message}")
    for failure in destination_failures(env, job, params, "clean run"):
        env.error(failure)
    await other_end(env, case, ends, "clean run")
    index, aimed = tracker.choose()
    tracker.recording = False
    report(f"KSW_STRIKE_CLEAN build={build.name} scenario={scenario} shape={shape} "
           f"cycles={clean_cycles} points={len(tracker.points)} "
           f"aimed_points={sum(tracker.points)} strike_point={index} aimed={int(aimed)}"
           f"{getattr(tracker, 'summary', '')}")
    if env.errors:
        raise AssertionError(f"clean run: {env.errors[0]}")

    label = f"{kind} at {tracker.name} {index} of {scenario}"
    await struck_run(env, requests, case, kind, index, aimed, label)
    report(f"KSW_STRIKE build={build.name} scenario={scenario} kind={kind} "
           f"strike_point={index} aimed={int(aimed)} clean_cycles={clean_cycles} "
           f"stop={case['stop']} stop_bound={bound} key_block={case['key_block']}")
    if stream is not None:
        stream.stop()
    await env.wait_idle(RECOVERY_BUDGET)
    for port in env.ports:
        if port.reads or port.pending_b:
            env.error(f"port {port.port} has bursts outstanding after the run")
    await env.check_registers()
    await env.finish()


async def submit(env, case):
    if case["other"] is not None:
        await env.submit(OTHER_CTX, [case["other"]["job"]])
    await env.submit(VICTIM, [case["job"]])


async def other_end(env, case, ends, label):
    """The other context's KEYSWITCH of the same run, done and exact."""
    other = case["other"]
    if other is None:
        return
    end = await wait_victim(env, OTHER_CTX, ends, case["budget"],
                            f"the other context's KEYSWITCH in the {label}")
    if d.decode_status(end[1].status)["code"] != d.CODE_DONE:
        env.error(f"the other context's KEYSWITCH in the {label}: status "
                  f"{d.decode_status(end[1].status)}")
    message = other["check"](env.memory)
    if message:
        env.error(f"the other context's KEYSWITCH in the {label}: {message}")
    for failure in destination_failures(env, other["job"], other["params"],
                                        f"the other context's KEYSWITCH in the {label}"):
        env.error(failure)


async def struck_run(env, requests, case, kind, index, aimed, label):
    """One killed or faulted KEYSWITCH, the checks after it and the same job on a new source."""
    dut = env.dut
    params, job, budget, tracker = case["params"], case["job"], case["budget"], case["tracker"]
    operands = case["operands"]
    snapshot = watch_status_write(env, requests, operands)
    strike = {}

    def act(point_aimed):
        strike.update(cycle=env.cycle, aimed=point_aimed,
                      other=case["other"] is not None
                      and env.model.contexts[OTHER_CTX].job is not None)
        if kind != "read":
            return
        waiting = [(port, read) for port, read in tracker.outstanding_keys()
                   if not read["beat"] and read["resp"] == 0]
        if getattr(tracker, "strike_own", False):
            # Added before the memory answers this read, so it is the first one in error
            block = tracker.address
            strike["path"] = "own"
        elif waiting:
            port, read = max(waiting, key=lambda entry: entry[1]["due"])
            read["resp"] = RESP_SLVERR
            block = read["range"][0]
            strike["path"] = "outstanding"
        else:
            later = [address for address in tracker.key_order if address not in tracker.requested]
            if not later:
                env.error(f"{label}: no key read left to fail")
                return
            block = later[0]
            strike["path"] = "next"
        strike["block"] = block
        env.error_ranges.append((block, block + BLOCK_BYTES, "read"))

    senders = watch_error_beats(env, strike)
    tracker.reset()
    tracker.action = (index, act)
    ends = len(env.ends)
    await submit(env, case)
    doorbell = env.cycle
    while "cycle" not in strike:
        if [entry for entry in env.ends[ends:] if entry[0] == VICTIM]:
            raise AssertionError(f"{label}: the job ended before the strike")
        if env.cycle - doorbell > budget:
            raise AssertionError(f"{label}: the strike point never came")
        await ClockCycles(dut.clk_i, 1)
    tracker.action = None
    if aimed and not strike["aimed"]:
        env.error(f"{label}: the clean run's strike point lay where the test aims, the struck "
                  f"run's did not")
    if case["other"] is not None and not strike["other"]:
        env.error(f"{label}: the other context's KEYSWITCH had ended before the strike")
    end, status_cycle, case["stop"] = await strike_end(
        env, requests, kind, label, strike, snapshot, senders, operands, ends, budget,
        case["bound"])
    case["key_block"] = strike.get("path", "none")

    # Memory outside the job's destinations and workspace as the model has it
    ignore = (env.model.ignore + case["neighbours_memory"]
              + other_ranges(env, case["neighbours"]))
    differences = env.memory.differences(env.model.memory, ignore=ignore)
    for start, stop in differences[:8]:
        env.error(f"{label}: memory at 0x{start:x}..0x{stop:x} differs from the model after "
                  f"the status")

    await other_end(env, case, ends, f"{kind} run")
    await ClockCycles(dut.clk_i, 64)
    await env.check_registers(contexts=[VICTIM], slots=[case["slot"]])
    if kind == "read":
        low = await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_LO))
        high = await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_HI))
        if low | high << 32 != strike.get("block"):
            env.error(f"{label}: FAULT_ADDR 0x{low | high << 32:x}, intended "
                      f"0x{strike.get('block', 0):x}")
        env.error_ranges.clear()

    await recover_victim(env, requests, case, operands, status_cycle, label,
                         killed=kind != "read")

    # The same job on a new source, so that nothing read ahead can pass. In place,
    # this also puts back the source that the killed ModDown overwrote.
    tracker.reset()
    await rerun_victim(env, case, params, job, budget, label)
    tracker.reset()
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")


def make_test(name, scenario, kind, seed):
    async def test(dut):
        await run_strike(dut, seed, scenario, kind)
    test.__name__ = name
    test.__qualname__ = name
    what = "A kill" if kind == "kill" else "A key read SLVERR"
    test.__doc__ = f"{what} in the scenario {scenario}."
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")(test)


# (scenario, kind, seed) by test name
TESTS = {
    "ksw_strike_slice_kill": ("slice", "kill", 821),
    "ksw_strike_slice_key_error": ("slice", "read", 822),
    "ksw_strike_in_place_kill": ("in_place", "kill", 823),
    "ksw_strike_beside_kill": ("beside", "kill", 824),
    "ksw_strike_beside_key_error": ("beside", "read", 825),
    "ksw_strike_held_kill": ("held", "kill", 826),
    "ksw_strike_held_key_error": ("held", "read", 827),
    "ksw_strike_dnum4_kill": ("dnum4", "kill", 828),
    "ksw_strike_dnum4_key_error": ("dnum4", "read", 829),
    "ksw_strike_levels_kill": ("levels", "kill", 830),
    "ksw_strike_levels_key_error": ("levels", "read", 831),
    "ksw_strike_in_place_key_error": ("in_place", "read", 832),
    "ksw_strike_last_pass_kill": ("last_pass", "kill", 833),
    "ksw_strike_last_pass_key_error": ("last_pass", "read", 834),
    "ksw_strike_in_place_moddown_kill": ("in_place_moddown", "kill", 835),
    "ksw_strike_in_place_moddown_key_error": ("in_place_moddown", "read", 836),
    "ksw_strike_dnum1_beside_dnum4_kill": ("dnum1_beside_dnum4", "kill", 837),
    "ksw_strike_dnum1_beside_dnum4_key_error": ("dnum1_beside_dnum4", "read", 838),
    "ksw_strike_dnum4_beside_dnum1_kill": ("dnum4_beside_dnum1", "kill", 839),
    "ksw_strike_dnum4_beside_dnum1_key_error": ("dnum4_beside_dnum1", "read", 840),
}

for _name, (_scenario, _kind, _seed) in TESTS.items():
    globals()[_name] = make_test(_name, _scenario, _kind, _seed)
