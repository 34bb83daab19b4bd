"""KEYSWITCH tests of overlapping digits, in-place ModDown and two key switches at once."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from agt_env import RESP_SLVERR, AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import keyswitch_descriptor, keyswitch_layout, keyswitch_placements
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ksw_tests import (STREAM_LATENCY, TIMEOUT_US, KeyBuilder, Stream, check_kill_requests,
                       decryption_check, destination_failures, key_poly_address,
                       keyswitch_cycles, kill_write, run_phase, serialize_apb, spec_lengths,
                       stop_bound, wait_victim)
from ops_tests import RING_LOG2, background, prepare, ring_base
from usecase_tests import RECOVERY_BUDGET, Requests, largest_partition_job, outstanding

LONG = os.environ.get("AGT_KSW_LONG") == "1"

# Three digits, so that digit 1's passes read accumulators back, (log N, Q, K, alpha, l)
OVERLAP_SHAPE = (12, 6, 3, 2, 6)

# A prefetch that a read of digit j starts reaches at most this many blocks past it
PREFETCH_REACH = 16

VICTIM = 1
STREAM_CTX = 2
LARGE_CTX = 3


# Digit boundaries seen at the read ports


class Boundary:
    """Reads of digit j + 1's source beside the key reads of digit j's other limbs.

    Every pass of digit j reads a key limb of an extended limb outside the digit,
    and with l = Q the job reads every such block. Key reads of digit j are still
    going while one of those blocks has not been requested or is outstanding at
    the memory. A source read of digit j + 1 at least PREFETCH_REACH blocks into
    that digit cannot be a prefetch of digit j, so it is the next digit's own
    load. Accumulator reads are not used, because a workspace prefetch of digit j
    may still be in flight after its last pass has ended.
    """

    def __init__(self, env, params, job, digit):
        self.env = env
        self.digit = digit
        step = limb_bytes(params.log_n)
        alpha, limbs = job.alpha, job.limbs
        first, last = (digit + 1) * alpha, min((digit + 2) * alpha, limbs)
        self.source = (job.addr[0] + first * step + PREFETCH_REACH * BLOCK_BYTES,
                       job.addr[0] + last * step)
        own = range(digit * alpha, min((digit + 1) * alpha, limbs))
        extended = limbs + params.p_limbs
        self.keys = set()
        for component in (0, 1):
            poly = key_poly_address(params, job, digit, component)
            for limb in range(extended):
                if limb in own:
                    continue
                slot_limb = limb if limb < limbs else params.q_limbs + limb - limbs
                start = poly + slot_limb * step
                self.keys.update(range(start, start + step, BLOCK_BYTES))
        # Digit j + 1's key past the reach of digit j's last key read
        next_poly = key_poly_address(params, job, digit + 1, 0)
        self.next_keys = [next_poly + PREFETCH_REACH * BLOCK_BYTES + index * BLOCK_BYTES
                          for index in range(step // BLOCK_BYTES)]
        self.requested = set()
        self.source_reads = 0
        self.overlaps = []

    def is_source(self, kind, address):
        return kind == "ar" and self.source[0] <= address < self.source[1]

    def see(self, kind, address):
        """Called for every request; returns True on a source read of the next digit."""
        if kind == "ar" and address in self.keys:
            self.requested.add(address)
        if not self.is_source(kind, address):
            return False
        self.overlaps.append(self.keys_going())
        self.source_reads += 1
        return True

    def outstanding_keys(self):
        return [(port, read) for port in self.env.ports for read in port.reads
                if read["range"][0] in self.keys]

    def keys_going(self):
        return len(self.requested) < len(self.keys) or bool(self.outstanding_keys())

    def strike_index(self):
        """The source read to strike at, from a clean run: the middle of the overlap.

        With no overlap (phases one after the other) it is the first read of the
        next digit's source.
        """
        hits = [index for index, going in enumerate(self.overlaps) if going]
        return (hits[0] + hits[-1]) // 2 if hits else 0

    def reset(self):
        self.requested = set()
        self.source_reads = 0
        self.overlaps = []


class Striker:
    """Watches every request and runs an action at the chosen source read of a boundary."""

    def __init__(self, env):
        self.env = env
        self.boundaries = []
        self.armed = None
        env.request_watchers.append(self._seen)

    def watch(self, boundaries):
        self.boundaries = boundaries
        for boundary in boundaries:
            boundary.reset()

    def arm(self, boundary, index, action):
        self.armed = (boundary, index, action)

    def _seen(self, kind, port, address, size):
        for boundary in self.boundaries:
            if not boundary.see(kind, address) or self.armed is None:
                continue
            armed, index, action = self.armed
            if armed is boundary and boundary.source_reads - 1 == index:
                self.armed = None
                action(boundary.overlaps[-1])


# Kill or key read error at a digit boundary


def overlap_keyswitch(builder):
    log_n, q_limbs, p_limbs, alpha, limbs = OVERLAP_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=3)
    slot = builder.slot(params)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    builder.new_phase({VICTIM: slot})
    return params, slot, plain, plain_slot, builder.keyswitch(VICTIM, params, alpha, limbs)


def boundaries_of(build):
    """Digit 2 beside digit 1's MAC passes, and with AGT_KSW_LONG=1 digit 1 beside digit 0."""
    digits = -(-OVERLAP_SHAPE[4] // OVERLAP_SHAPE[3])
    return list(range(digits - 1)) if LONG else [digits - 2]


async def overlap_fault(dut, seed, kind):
    """A kill or an SLVERR on a key read while the next digit's source loads.

    The KEYSWITCH has three digits and runs on context 1 while context 2 keeps
    its ring filled with NTT, ADD and MUL jobs. A clean run finds, at each digit
    boundary, the source reads of digit j + 1 that came while digit j still
    read keys. Each struck run then kills the job, or answers SLVERR to a key
    read of digit j that is outstanding, at the middle one of them. Where no
    source read overlapped digit j's key reads, as when the phases run one after
    the other, the strike is at the first source read of digit j + 1 and the
    SLVERR hits a key block of digit j + 1. After the status write nothing of the
    job may be outstanding or issued, a BCONV of the largest partition runs on
    context 3, and the same KEYSWITCH on a new source must run exactly.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    params, slot, plain, plain_slot, job = overlap_keyswitch(builder)
    stream = Stream(env, builder, plain, STREAM_CTX)
    _, large_slot, large_job = largest_partition_job(builder, build)
    plan = builder.plan
    await prepare(env, plan)
    await env.setup_ring(STREAM_CTX, ring_base(STREAM_CTX), log2=RING_LOG2, bind=plain_slot)
    await env.setup_ring(LARGE_CTX, ring_base(LARGE_CTX), log2=RING_LOG2, bind=large_slot)
    requests = Requests(env)
    striker = Striker(env)
    await env.write(b.ctx_reg(VICTIM, b.CTX_BIND), slot)
    budget = keyswitch_cycles(build, params, plan.phases[0].jobs[0])
    lengths = spec_lengths(params.log_n, params.q_limbs, params.p_limbs, job.alpha, job.limbs)
    operands = [(address, address + length + PREFETCH_REACH * BLOCK_BYTES)
                for address, length in zip(job.addr, lengths)]
    ring = [(ring_base(VICTIM), ring_base(VICTIM) + (64 << RING_LOG2))]
    case = {"params": params, "job": job, "slot": slot, "operands": operands, "ring": ring,
            "budget": budget, "large_job": large_job, "builder": builder}
    stream.start()
    await ClockCycles(dut.clk_i, 2000)

    # Clean run, for the strike points
    boundaries = [Boundary(env, params, job, digit) for digit in boundaries_of(build)]
    striker.watch(boundaries)
    ends = len(env.ends)
    await env.submit(VICTIM, [job])
    doorbell = env.cycle
    end = await wait_victim(env, VICTIM, ends, budget, "clean run")
    clean_cycles = end[3] - doorbell
    points = []
    for boundary in boundaries:
        if not boundary.source_reads:
            raise AssertionError(f"clean run: no source read of digit {boundary.digit + 1}")
        index = boundary.strike_index()
        points.append((boundary.digit, index, any(boundary.overlaps),
                       sum(boundary.overlaps), boundary.source_reads))
        env.log.info("digit %d: %d of %d source reads of the next digit beside its key reads",
                     boundary.digit, sum(boundary.overlaps), boundary.source_reads)

    for digit, index, overlapped, overlapping, reads in points:
        label = f"{kind} at digit {digit + 1}'s source read {index}"
        await struck_run(env, requests, striker, case, kind, digit, index, overlapped, label)
        print(f"KSW_OVERLAP_FAULT build={build.name} kind={kind} digit={digit + 1} "
              f"strike_read={index} source_reads={reads} overlapping_reads={overlapping} "
              f"overlap={int(overlapped)} clean_cycles={clean_cycles} "
              f"stop={case['stop']} stop_bound={stop_bound(build, STREAM_LATENCY)}")
    stream.stop()
    await env.wait_idle(RECOVERY_BUDGET)
    for port in env.ports:
        if port.reads or port.pending_b:
            env.error(f"port {port.port} has bursts outstanding after the run")
    await env.check_registers()
    await env.finish()


async def struck_run(env, requests, striker, case, kind, digit, index, overlapped, label):
    """One killed or faulted KEYSWITCH, the checks after it and the same job on a new source."""
    dut = env.dut
    params, job, operands = case["params"], case["job"], case["operands"]
    budget = case["budget"]
    boundary = Boundary(env, params, job, digit)
    striker.watch([boundary])
    snapshot = watch_status_write(env, requests, operands)
    strike = {}

    def hit_key(going):
        strike.update(cycle=env.cycle, going=going)
        if kind != "read":
            return
        # The latest outstanding key read of digit j, whole if one has sent no beat yet
        waiting = boundary.outstanding_keys()
        whole = [(port, read) for port, read in waiting if not read["beat"]]
        unrequested = boundary.keys - boundary.requested
        if going and (whole or not unrequested):
            port, read = max(whole or waiting, key=lambda entry: entry[1]["due"])
            read["resp"] = RESP_SLVERR
            block = read["range"][0]
        elif going:
            block = min(unrequested)
        else:
            block = next(address for address in boundary.next_keys
                         if address not in requests_seen(requests, strike["start"]))
        strike["block"] = block
        env.error_ranges.append((block, block + BLOCK_BYTES, "read"))

    senders = watch_error_beats(env, strike)
    ends = len(env.ends)
    strike["start"] = env.cycle
    striker.arm(boundary, index, hit_key)
    await env.submit(VICTIM, [job])
    doorbell = env.cycle
    while "cycle" not in strike:
        if [entry for entry in env.ends[ends:] if entry[0] == VICTIM]:
            raise AssertionError(f"{label}: the job ended before the strike")
        if env.cycle - doorbell > budget:
            raise AssertionError(f"{label}: source read {index} of digit {digit + 1} never came")
        await ClockCycles(dut.clk_i, 1)
    if overlapped and not strike["going"]:
        env.error(f"{label}: the clean run read digit {digit + 1}'s source beside digit "
                  f"{digit}'s keys, but the key reads had ended at the strike")
    end, status_cycle, case["stop"] = await strike_end(
        env, requests, kind, label, strike, snapshot, senders, operands, ends, budget,
        stop_bound(env.build, STREAM_LATENCY))
    await ClockCycles(dut.clk_i, 64)
    await env.check_registers(contexts=[VICTIM], slots=[case["slot"]])
    if kind == "read":
        low = await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_LO))
        high = await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_HI))
        if low | high << 32 != strike["block"]:
            env.error(f"{label}: FAULT_ADDR 0x{low | high << 32:x}, intended "
                      f"0x{strike['block']:x}")
        env.error_ranges.clear()

    await recover_victim(env, requests, case, operands, status_cycle, label,
                         killed=kind != "read")

    # The same job on a new source, so that nothing read ahead can pass
    await rerun_victim(env, case, params, job, budget, label)
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")


def watch_error_beats(env, strike):
    """Notes in strike["beat"] the first erroneous R beat once strike["block"] is set.

    The fault of a read error is that beat, from which the stop bound counts.
    Returns the original senders for strike_end to put back.
    """
    senders = []
    for port in env.ports:
        send = port.r.send_nowait

        def send_beat(response, send=send):
            if int(response.rresp) != 0 and "beat" not in strike and "block" in strike:
                strike["beat"] = env.cycle
            return send(response)
        port.r.send_nowait = send_beat
        senders.append((port, send))
    return senders


def watch_status_write(env, requests, operands):
    """The cycle of the victim's next status write, and its operands outstanding then.

    Both go into the returned dictionary once the write is seen. The watch stays
    on requests.on_write until the caller clears it after the victim's end.
    """
    context = env.model.contexts[VICTIM]
    status_line = context.entry_address(context.tail)
    snapshot = {}

    def on_write(address, size):
        if address == status_line and "cycle" not in snapshot:
            snapshot["cycle"] = env.cycle
            snapshot["outstanding"] = outstanding(env, operands)
    requests.on_write = on_write
    return snapshot


async def strike_end(env, requests, kind, label, strike, snapshot, senders, operands, ends,
                     budget, bound):
    """The victim's end after a kill ("kill") or a read error ("read"), checked.

    A kill is written here. The job must end with the intended status within the
    stop bound, counted from the kill write or the first erroneous beat to the
    status write, with nothing of its operands outstanding at the status write
    and, after a kill, no request of them first valid more than
    KILL_REQUEST_STOP cycles after the kill edge. Returns the end, the cycle of
    the status write and the stop time.
    """
    if kind == "kill":
        struck = await kill_write(env, VICTIM)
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
    stop = status_cycle - struck
    if stop > bound:
        env.error(f"{label}: status write {stop} cycles after the strike, above the "
                  f"stop bound {bound}")
    for entry in snapshot.get("outstanding", []):
        env.error(f"{label}: {entry[0]} of 0x{entry[2]:x} on port {entry[1]} still outstanding "
                  f"at the status write")
    if kind == "kill":
        check_kill_requests(env, label, operands, struck, status_cycle)
    return end, status_cycle, stop


async def recover_victim(env, requests, case, operands, status_cycle, label, killed):
    """The largest partition on a third context, then the struck victim enabled again.

    Neither the victim's ring nor its operands may be requested between its
    status write and the enable.
    """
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
    if killed:
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE)
    else:
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    for entry in requests.touching(operands, status_cycle + 1, env.cycle)[:8]:
        env.error(f"{label}: {entry[1]} of 0x{entry[3]:x} {entry[0] - status_cycle} cycles "
                  f"after the status write")


async def rerun_victim(env, case, params, job, budget, label):
    """The struck job again on a new source, decrypted and its destinations checked."""
    builder = case["builder"]
    source = builder.residues(params, job.limbs)
    env.place_limbs(job.addr[0], source)
    check = decryption_check(builder.case(params, job.alpha), source, job.addr)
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


def requests_seen(requests, start):
    return {entry[3] for entry in requests.log if entry[0] >= start and entry[1] == "ar"}


# In-place ModDown and two key switches at once

# (log N, Q, K, alpha, l, destination that takes the source's address)
IN_PLACE_SHAPES = [(12, 6, 3, 2, 6, 2), (12, 6, 3, 2, 5, 3), (12, 4, 4, 4, 4, 2),
                   (12, 8, 2, 2, 8, 2)]
IN_PLACE_LONG_SHAPES = [(12, 6, 3, 2, 6, 3), (12, 4, 4, 4, 3, 3), (12, 8, 2, 2, 7, 2),
                        (12, 6, 3, 3, 6, 2)]


def dirty_workspace(builder, params, job):
    """Random 36-bit values in the workspace, which the job must never read."""
    limbs = 2 * (job.limbs + params.p_limbs)
    values = builder.rng.integers(0, 1 << 36, (limbs, 1 << params.log_n), dtype=np.uint64)
    builder.plan.placements.append((job.addr[5], values))


def in_place_job(builder, ctx, shape, index, changes=None, cause=d.CAUSE_NONE, check=True,
                 name=""):
    """A KEYSWITCH with a destination at the source, or with the given address changes."""
    log_n, q_limbs, p_limbs, alpha, limbs, in_place = shape
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=index)
    case = builder.case(params, alpha)
    source = builder.residues(params, limbs)
    step = limb_bytes(log_n)
    base = builder.region(params, limbs + 2, alpha)
    addresses, _ = keyswitch_layout(params, limbs, alpha, base, gap=2 * step)
    if in_place is not None:
        addresses[in_place] = addresses[0]
    for operand, address in (changes or {}).items():
        addresses[operand] = address(addresses)
    builder.plan.placements += keyswitch_placements(params, limbs, alpha, addresses, source,
                                                    case.key)
    job = keyswitch_descriptor(limbs, alpha, addresses)
    dirty_workspace(builder, params, job)
    checker = decryption_check(case, source, addresses) if check and not cause else None
    builder.add(ctx, job, cause, check=checker,
                name=name or f"l={limbs} alpha={alpha} Q={q_limbs} ADDR{in_place} = ADDR0")
    return params, job


def in_place_plan(build):
    """ModDown in place: ADDR2 or ADDR3 equal to ADDR0 at dnum 1 to 4, l = Q and l < Q.

    Two contexts run one job each per phase, beside a third context's jobs. The
    last phase has the shapes the specification treats otherwise: both
    destinations at the source faults FIELD and writes nothing, and a
    destination one limb past the source passes the checks and leaves both
    destinations undefined but nothing else changed.
    """
    builder = KeyBuilder(build, 441)
    builder.plan.undefined = []
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    shapes = IN_PLACE_SHAPES + (IN_PLACE_LONG_SHAPES if LONG else [])
    for start in range(0, len(shapes), 2):
        pair = list(enumerate(shapes))[start:start + 2]
        binds = {3: plain_slot}
        for ctx, (index, shape) in zip((1, 2), pair):
            params = builder.shape_params(*shape[:3], skip=index)
            binds[ctx] = builder.slot(params)
        builder.new_phase(binds)
        for ctx, (index, shape) in zip((1, 2), pair):
            in_place_job(builder, ctx, shape, index)
        background(builder, plain, 3, 2)

    shape = IN_PLACE_SHAPES[0]
    params = builder.shape_params(*shape[:3], skip=0)
    builder.new_phase({1: builder.slot(params), 2: builder.slot(params), 3: plain_slot})
    in_place_job(builder, 1, shape, 0, {3: lambda addresses: addresses[0]}, d.CAUSE_FIELD,
                 name="ADDR2 = ADDR3 = ADDR0")
    in_place_job(builder, 1, shape, 0, name="ADDR2 = ADDR0 after the fault")
    step = limb_bytes(shape[0])
    _, job = in_place_job(builder, 2, shape[:5] + (None,), 0,
                          {2: lambda addresses: addresses[0] + step}, check=False,
                          name="ADDR2 = ADDR0 plus one limb")
    length = job.limbs * step
    builder.plan.undefined += [(job.addr[2], job.addr[2] + length),
                               (job.addr[3], job.addr[3] + length),
                               (job.addr[5], job.addr[5] + 2 * (job.limbs + params.p_limbs) * step)]
    background(builder, plain, 3, 1)
    return builder.plan


# Pairs of shapes run at once on contexts 1 and 2, (log N, Q, K, alpha, l)
CONCURRENT_PAIRS = [((12, 6, 3, 2, 6), (12, 8, 2, 2, 8)), ((12, 4, 2, 2, 4), (12, 6, 3, 3, 6))]
CONCURRENT_LONG_PAIRS = [((13, 6, 3, 2, 6), (12, 6, 3, 2, 5))]


def concurrent_plan(build):
    """Two KEYSWITCH jobs of different contexts and slots at once, each decrypted.

    The full build also runs a third context's jobs beside them. The small build
    has two job slots, which the two key switches take.
    """
    builder = KeyBuilder(build, 442)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    pairs = CONCURRENT_PAIRS + (CONCURRENT_LONG_PAIRS if LONG else [])
    for number, pair in enumerate(pairs):
        binds = {}
        jobs = []
        for ctx, shape in zip((1, 2), pair):
            params = builder.shape_params(*shape[:3], skip=2 * number + ctx)
            binds[ctx] = builder.slot(params)
            jobs.append((ctx, params, shape))
        if build.job_slots > 2:
            binds[3] = plain_slot
        builder.new_phase(binds)
        for ctx, params, shape in jobs:
            job = builder.keyswitch(ctx, params, shape[3], shape[4], top=ctx == 2,
                                    name=f"context {ctx} l={shape[4]} alpha={shape[3]}")
            dirty_workspace(builder, params, job)
        if build.job_slots > 2:
            background(builder, plain, 3, 3)
    return builder.plan


# ADDR2 = ADDR0 at three digits and at one digit, run at once, (log N, Q, K, alpha, l)
LATE_KEY_SHAPES = [(12, 6, 3, 2, 6), (12, 4, 4, 4, 4)]

# Extra latency of the first blocks of every key limb of the first ModDown's own-limb passes
LATE_KEY_CYCLES = 3000
LATE_KEY_BLOCKS = 4


def late_key_plan(build):
    """Two in-place KEYSWITCH jobs on contexts 1 and 2 at once, each decrypted."""
    builder = KeyBuilder(build, 443)
    jobs = []
    binds = {}
    for ctx, shape in zip((1, 2), LATE_KEY_SHAPES):
        params = builder.shape_params(*shape[:3], skip=ctx)
        binds[ctx] = builder.slot(params)
        jobs.append((ctx, params, shape))
    builder.new_phase(binds)
    for ctx, params, shape in jobs:
        job = builder.keyswitch(ctx, params, shape[3], shape[4], in_place=2, top=ctx == 2,
                                name=f"context {ctx} l={shape[4]} alpha={shape[3]} ADDR2 = ADDR0")
        dirty_workspace(builder, params, job)
    return builder.plan


PLANS = {"ksw_in_place_moddown": in_place_plan, "ksw_two_at_once": concurrent_plan,
         "ksw_in_place_late_keys": late_key_plan}


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


def operand_window(requests, job, params, start):
    """First and last cycle of a KEYSWITCH's requests of its operands from a cycle."""
    lengths = spec_lengths(params.log_n, params.q_limbs, params.p_limbs, job.alpha, job.limbs)
    ranges = [(address, address + length) for address, length in zip(job.addr, lengths)]
    cycles = [entry[0] for entry in requests.touching(ranges, start, 1 << 62)]
    return (min(cycles), max(cycles)) if cycles else None


def check_at_once(env, requests, plan, phase, jobs, number, start, report, tag):
    """The operand requests of two KEYSWITCH jobs of a phase overlap in time."""
    windows = []
    for job in jobs:
        params = plan.slots[phase.binds[job.ctx]]
        window = operand_window(requests, job.descriptor, params, start)
        if window is None:
            raise AssertionError(f"phase {number}: {job.name} requested no operand")
        windows.append(window)
    shared = min(window[1] for window in windows) - max(window[0] for window in windows)
    report(f"{tag} build={env.build.name} phase={number} windows={windows} shared_cycles={shared}")
    if shared <= 0:
        env.error(f"phase {number}: the two KEYSWITCH jobs did not stream at once, "
                  f"operand requests in cycles {windows}")


async def run_plan(dut, name, seed, concurrent=False):
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    plan = PLANS[name](env.build)
    await prepare(env, plan)
    env.model.ignore += getattr(plan, "undefined", [])
    requests = Requests(env)
    for number, phase in enumerate(plan.phases):
        start = env.cycle
        await run_phase(env, plan, phase, f"phase {number} of {name}")
        if not concurrent:
            continue
        jobs = [job for job in phase.jobs if job.descriptor.opcode == d.OP_KEYSWITCH]
        check_at_once(env, requests, plan, phase, jobs, number, start, print, "KSW_TWO_AT_ONCE")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_in_place_moddown(dut):
    """ModDown in place at several digit counts, and the overlapping shapes."""
    await run_plan(dut, "ksw_in_place_moddown", 641)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_two_at_once(dut):
    """Two KEYSWITCH jobs of different contexts at once, each decrypted."""
    await run_plan(dut, "ksw_two_at_once", 642, concurrent=True)


async def in_place_late_keys(dut, seed):
    """ModDown in place while the passes of the ModDown before it wait for their keys.

    With ADDR2 = ADDR0 the ModDown of component 1 runs first and reads every
    source limb in its own-limb passes, and the ModDown of component 0 then
    writes over the source. The first blocks of every key limb (t, 1, i) of
    those passes answer LATE_KEY_CYCLES late, so the first ModDown's passes
    stall at their start while the second ModDown loads, converts and writes.
    A destination limb written over the source before the first ModDown has read
    it gives a wrong destination 1, so both jobs must match the model and
    decrypt.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    plan = late_key_plan(env.build)
    await prepare(env, plan)
    phase = plan.phases[0]
    for job in phase.jobs:
        params = plan.slots[phase.binds[job.ctx]]
        descriptor = job.descriptor
        step = limb_bytes(params.log_n)
        for limb in range(descriptor.limbs):
            start = (key_poly_address(params, descriptor, limb // descriptor.alpha, 1)
                     + limb * step)
            env.read_delay_ranges.append((start, start + LATE_KEY_BLOCKS * BLOCK_BYTES,
                                          LATE_KEY_CYCLES))
    budget = sum(keyswitch_cycles(env.build, plan.slots[phase.binds[job.ctx]], job)
                 for job in phase.jobs) + 20 * LATE_KEY_CYCLES
    start = env.cycle
    await run_phase(env, plan, phase, "in place with late keys", budget=budget)
    if not env.delayed_reads:
        env.error("no key read of the first ModDown was delayed, so the case was not reached")
    print(f"KSW_IN_PLACE_LATE_KEYS build={env.build.name} cycles={env.cycle - start} "
          f"delayed_reads={env.delayed_reads} delay={LATE_KEY_CYCLES}")
    env.read_delay_ranges.clear()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_in_place_late_keys(dut):
    """ModDown in place beside the first ModDown's passes held by late keys."""
    await in_place_late_keys(dut, 643)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_overlap_kill(dut):
    """A kill while the next digit's source loads beside the digit's last passes."""
    await overlap_fault(dut, 631, "kill")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_overlap_key_error(dut):
    """SLVERR on a key read while the next digit's source loads beside it."""
    await overlap_fault(dut, 632, "read")
