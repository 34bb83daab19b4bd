"""KEYSWITCH kills and key read errors where slices, phases and two jobs meet."""

import os
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from agt_env import RESP_SLVERR, AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ksw_overlap_tests import PREFETCH_REACH, Boundary
from ksw_tests import (KILL_SLACK, STREAM_LATENCY, TIMEOUT_US, KeyBuilder, Stream,
                       decryption_check, destination_failures, key_poly_address,
                       keyswitch_cycles, serialize_apb, spec_lengths, wait_victim)
from ops_tests import RING_LOG2, prepare, ring_base
from usecase_tests import RECOVERY_BUDGET, Requests, largest_partition_job, outstanding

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
    }[scenario]


# The second context's KEYSWITCH, four digits so that it outlasts the victim's digit 2
BESIDE_SHAPE = (12, 8, 2, 2, 8)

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


def model_plan(build, scenario):
    """The scenario's KEYSWITCH alone, for a run on the model with the decryption check."""
    builder = KeyBuilder(build, 820)
    shape = strike_shape(build, scenario)
    params = builder.shape_params(*shape[:3], skip=3)
    builder.new_phase({VICTIM: builder.slot(params)})
    builder.keyswitch(VICTIM, params, shape[3], shape[4],
                      in_place=2 if scenario == "in_place" else None)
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
    scenario beside, context 2's own KEYSWITCH on another job slot. A clean run
    (with the special-limb writes held in the scenario held) must be exact and
    decrypt, and it gives the strike point. The struck run then kills the job, or
    answers SLVERR to the latest key read of the job that is outstanding there
    (to the next key block of the clean run's order if none is). The job must end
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
    if scenario == "beside":
        other_params = builder.shape_params(*BESIDE_SHAPE[:3], skip=5)
        binds[OTHER_CTX] = builder.slot(other_params)
    builder.new_phase(binds)
    job = builder.keyswitch(VICTIM, params, shape[3], shape[4],
                            in_place=2 if scenario == "in_place" else None)
    if scenario == "beside":
        other_job = builder.keyswitch(OTHER_CTX, other_params, BESIDE_SHAPE[3], BESIDE_SHAPE[4],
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
           f"aimed_points={sum(tracker.points)} strike_point={index} aimed={int(aimed)}")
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
    context = env.model.contexts[VICTIM]
    status_line = context.entry_address(context.tail)
    snapshot = {}
    strike = {}

    def on_write(address, size):
        if address == status_line and "cycle" not in snapshot:
            snapshot["cycle"] = env.cycle
            snapshot["outstanding"] = outstanding(env, operands)
    requests.on_write = on_write

    def act(point_aimed):
        strike.update(cycle=env.cycle, aimed=point_aimed,
                      other=case["other"] is not None
                      and env.model.contexts[OTHER_CTX].job is not None)
        if kind != "read":
            return
        waiting = [(port, read) for port, read in tracker.outstanding_keys()
                   if not read["beat"] and read["resp"] == 0]
        if waiting:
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

    # The fault of a key read error is its first erroneous beat, from which the
    # stop bound counts
    senders = []
    for port in env.ports:
        send = port.r.send_nowait

        def send_beat(response, send=send):
            if int(response.rresp) != 0 and "beat" not in strike and "block" in strike:
                strike["beat"] = env.cycle
            return send(response)
        port.r.send_nowait = send_beat
        senders.append((port, send))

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
    if kind == "kill":
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_KILL)
        struck = env.cycle
    end = await wait_victim(env, VICTIM, ends, budget, label)
    requests.on_write = None
    for port, send in senders:
        port.r.send_nowait = send
    if kind == "read":
        if "beat" not in strike:
            env.error(f"{label}: no erroneous beat of 0x{strike.get('block', 0):x} was sent")
        struck = strike.get("beat", strike["cycle"])
    status = d.decode_status(end[1].status)
    intended = (d.CODE_KILLED, d.CAUSE_KILL) if kind == "kill" else (d.CODE_FAULT, d.CAUSE_READ)
    if (status["code"], status["cause"]) != intended:
        env.error(f"{label}: status {status}, intended code and cause {intended}")
    if "cycle" not in snapshot:
        env.error(f"{label}: no status write of the victim's entry was seen")
    status_cycle = snapshot.get("cycle", end[3])
    case["stop"] = status_cycle - struck
    case["key_block"] = strike.get("path", "none")
    if case["stop"] > case["bound"]:
        env.error(f"{label}: status write {case['stop']} cycles after the strike, above the "
                  f"stop bound {case['bound']}")
    for entry in snapshot.get("outstanding", []):
        env.error(f"{label}: {entry[0]} of 0x{entry[2]:x} on port {entry[1]} still outstanding "
                  f"at the status write")
    if kind == "kill":
        for entry in requests.touching(operands, struck + KILL_SLACK, status_cycle)[:8]:
            env.error(f"{label}: {entry[1]} of 0x{entry[3]:x} issued {entry[0] - struck} "
                      f"cycles after the kill write")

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

    # No partition left: the largest one fits on a third context
    ends = len(env.ends)
    await env.submit(LARGE_CTX, [case["large_job"]])
    large = await wait_victim(env, LARGE_CTX, ends, RECOVERY_BUDGET,
                              f"largest partition after the {label}")
    if d.decode_status(large[1].status)["code"] != d.CODE_DONE:
        env.error(f"largest partition after the {label}: {d.decode_status(large[1].status)}")

    # Nothing of the victim until software enables it again
    for entry in requests.touching(case["ring"], status_cycle + 1, env.cycle):
        env.error(f"{label}: {entry[1]} of the victim's ring 0x{entry[3]:x} after its status")
    if kind == "read":
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    else:
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE)
    for entry in requests.touching(operands, status_cycle + 1, env.cycle)[:8]:
        env.error(f"{label}: {entry[1]} of 0x{entry[3]:x} {entry[0] - status_cycle} cycles "
                  f"after the status write")

    # The same job on a new source, so that nothing read ahead can pass. In place,
    # this also puts back the source that the killed ModDown overwrote.
    builder = case["builder"]
    source = builder.residues(params, job.limbs)
    env.place_limbs(job.addr[0], source)
    check = decryption_check(builder.case(params, job.alpha), source, job.addr)
    tracker.reset()
    ends = len(env.ends)
    await env.submit(VICTIM, [job])
    end = await wait_victim(env, VICTIM, ends, 2 * budget, f"the job after the {label}")
    if d.decode_status(end[1].status)["code"] != d.CODE_DONE:
        env.error(f"the job after the {label}: status {d.decode_status(end[1].status)}")
    message = check(env.memory)
    if message:
        env.error(f"the job after the {label}: {message}")
    for failure in destination_failures(env, job, params, f"the job after the {label}"):
        env.error(failure)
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
}

for _name, (_scenario, _kind, _seed) in TESTS.items():
    globals()[_name] = make_test(_name, _scenario, _kind, _seed)
