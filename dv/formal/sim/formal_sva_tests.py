"""Random stimulus for the property wrappers, whose concurrent assertions do the checking."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

CYCLES = 20_000

# Slot states of agt_strm_route_check
SLOT_VALID = 2
SLOT_DROPPING = 3
RESET_RATE = 1 / 2_000


async def start(dut, inputs):
    """Clock and reset low before the first evaluation, then a reset of three cycles."""
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    for name in inputs:
        getattr(dut, name).value = Immediate(0)
    Clock(dut.clk_i, 2.5, unit="ns").start()
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def run(dut, rng, drive, sample, cycles=CYCLES):
    """Drive new inputs after each falling edge, with an occasional reset in mid-traffic."""
    resets = 0
    reset_left = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        if reset_left:
            reset_left -= 1
            dut.rst_ni.value = 0 if reset_left else 1
        elif rng.random() < RESET_RATE:
            resets += 1
            reset_left = rng.randint(1, 3)
            dut.rst_ni.value = 0
        drive()
        await ReadOnly()
        if int(dut.rst_ni.value):
            sample()
    return resets


def value(handle):
    return int(handle.value)


@cocotb.test()
async def fifo_random(dut):
    rng = random.Random(211)
    depth = int(dut.DEPTH.value)
    data_w = len(dut.in_i)
    await start(dut, ["flush_i", "in_valid_i", "in_i", "out_ready_i", "track_i"])
    seen = {"full": 0, "deepest": 0, "flush": 0}
    phase = {"fill": 0.5, "drain": 0.5}

    def drive():
        if rng.random() < 0.01:
            phase["fill"], phase["drain"] = rng.choice([(0.9, 0.2), (0.2, 0.9), (0.6, 0.6)])
        dut.in_valid_i.value = rng.random() < phase["fill"]
        dut.out_ready_i.value = rng.random() < phase["drain"]
        dut.in_i.value = rng.getrandbits(data_w)
        dut.track_i.value = rng.random() < 0.2
        dut.flush_i.value = rng.random() < 0.005

    def sample():
        if value(dut.count) == depth:
            seen["full"] += 1
        if value(dut.tracked_q) and value(dut.ahead_q) == depth - 1 and value(dut.pop):
            seen["deepest"] += 1
        if value(dut.flush_i) and value(dut.occupancy_q):
            seen["flush"] += 1

    resets = await run(dut, rng, drive, sample)
    dut._log.info("fifo depth %d: %s, %d resets", depth, seen, resets)
    assert all(seen.values()), seen
    assert resets > 0


@cocotb.test()
async def arb_random(dut):
    rng = random.Random(223)
    count = len(dut.req_i)
    await start(dut, ["req_i", "advance_i"])
    seen = {"longest": 0, "grants": 0}
    held = [False] * count
    advance_rate = {"value": 0.8}

    def drive():
        # A request is held until its grant is used, then may drop
        gnt = value(dut.gnt)
        used = int(dut.advance_i.value)
        for requester in range(count):
            if held[requester] and (gnt >> requester) & 1 and used:
                held[requester] = rng.random() < 0.5
            elif not held[requester]:
                held[requester] = rng.random() < 0.4
        if rng.random() < 0.01:
            advance_rate["value"] = rng.choice([0.3, 0.8, 1.0])
        dut.req_i.value = sum(1 << r for r in range(count) if held[r])
        dut.advance_i.value = rng.random() < advance_rate["value"]

    def sample():
        waits = value(dut.waits_q)
        width = len(dut.waits_q) // count
        for requester in range(count):
            wait = (waits >> (requester * width)) & ((1 << width) - 1)
            if wait == count - 1 and (value(dut.req_i) >> requester) & 1:
                seen["longest"] += 1
        if value(dut.advance_i) and value(dut.valid):
            seen["grants"] += 1

    resets = await run(dut, rng, drive, sample)
    dut._log.info("arbiter of %d: %s, %d resets", count, seen, resets)
    assert all(seen.values()), seen


@cocotb.test()
async def alloc_random(dut):
    rng = random.Random(227)
    spad_pages = int(dut.SPAD_PAGES.value)
    jobs = len(dut.live_q)
    await start(
        dut,
        [
            "pages_i",
            "align_i",
            "alloc_i",
            "alloc_job_i",
            "free_valid_i",
            "free_job_i",
            "probe_page_i",
        ],
    )
    seen = {"all_live": 0, "refused": 0, "probe_fit": 0, "reuse": 0}
    row_w = len(dut.base)
    freed = []

    def drive():
        dut.pages_i.value = rng.choice([1, 1, 2, 3, 4, rng.randint(1, spad_pages), spad_pages + 1])
        dut.align_i.value = rng.randint(0, 3)
        dut.alloc_i.value = rng.random() < 0.5
        dut.alloc_job_i.value = rng.randrange(jobs)
        dut.free_valid_i.value = rng.random() < 0.15
        dut.free_job_i.value = rng.randrange(jobs)
        dut.probe_page_i.value = rng.randint(0, spad_pages)

    def sample():
        live = value(dut.live_q)
        if live == (1 << jobs) - 1:
            seen["all_live"] += 1
        if value(dut.alloc_i) and not value(dut.fit) and not value(dut.free_valid_i):
            seen["refused"] += 1
        if value(dut.probe_clear) and not value(dut.free_valid_i):
            seen["probe_fit"] += 1
        # A freed range granted again
        if value(dut.free_valid_i):
            job = value(dut.free_job_i)
            if (live >> job) & 1:
                word = (value(dut.part) >> (job * 2 * row_w)) & ((1 << (2 * row_w)) - 1)
                freed.append((word >> row_w, word & ((1 << row_w) - 1)))
        elif value(dut.alloc_valid):
            base = value(dut.base)
            if any(low <= base < high for low, high in freed):
                seen["reuse"] += 1
                freed.clear()

    resets = await run(dut, rng, drive, sample)
    dut._log.info("allocator over %d pages: %s, %d resets", spad_pages, seen, resets)
    assert all(seen.values()), seen


PKIND_REFCOUNT = 8
PKIND_COMMIT = 9
PKIND_EPOCH = 10


@cocotb.test()
async def param_random(dut):
    rng = random.Random(229)
    jobs = 1 << len(dut.acquire_job_i)
    slots = 1 << len(dut.acquire_slot_i)
    limb_w = len(dut.const_req_limb_i)
    await start(
        dut,
        [
            "req_valid_i",
            "req_i",
            "acquire_i",
            "acquire_job_i",
            "acquire_slot_i",
            "release_i",
            "release_job_i",
            "const_req_valid_i",
            "const_req_slot_i",
            "const_req_limb_i",
        ],
    )
    seen = {"commits": 0, "waited": 0, "held_off": 0, "acquires": 0}
    focus = {"slots": 4}

    def request():
        # write, slot, kind, limb, data from the top bit down
        kind = rng.choice([PKIND_COMMIT] * 4 + [PKIND_REFCOUNT, PKIND_EPOCH, rng.randrange(16)])
        write = 1 if kind == PKIND_COMMIT else rng.getrandbits(1)
        slot = rng.randrange(focus["slots"])
        data = rng.getrandbits(64) | (1 if kind == PKIND_COMMIT else 0)
        limb = rng.getrandbits(limb_w)
        word = write
        word = (word << 4) | slot
        word = (word << 4) | kind
        word = (word << limb_w) | limb
        return (word << 64) | data

    def drive():
        if rng.random() < 0.002:
            focus["slots"] = rng.choice([2, 4, slots])
        dut.req_valid_i.value = rng.random() < 0.3
        dut.req_i.value = request()
        dut.acquire_i.value = rng.random() < 0.3
        dut.acquire_job_i.value = rng.randrange(jobs)
        dut.acquire_slot_i.value = rng.randrange(focus["slots"])
        dut.release_i.value = rng.random() < 0.15
        dut.release_job_i.value = rng.randrange(jobs)
        dut.const_req_valid_i.value = rng.random() < 0.3
        dut.const_req_slot_i.value = rng.randrange(slots)
        dut.const_req_limb_i.value = rng.getrandbits(limb_w)

    def sample():
        if value(dut.commit_done_valid):
            seen["commits"] += 1
            slot = value(dut.commit_done_slot)
            width = len(dut.drained_wait_q) // slots
            if (value(dut.drained_wait_q) >> (slot * width)) & ((1 << width) - 1) > 1:
                seen["waited"] += 1
        if value(dut.acquire_i) and not value(dut.acquire_valid):
            seen["held_off"] += 1
        if value(dut.acquire_valid):
            seen["acquires"] += 1

    resets = await run(dut, rng, drive, sample)
    dut._log.info("parameter slots: %s, %d resets", seen, resets)
    assert all(seen.values()), seen


def pack(fields):
    """Pack (value, width) pairs, first pair in the top bits."""
    word = 0
    for field, width in fields:
        word = (word << width) | (field & ((1 << width) - 1))
    return word


def ones(vector):
    return [i for i in range(vector.bit_length()) if (vector >> i) & 1]


@cocotb.test()
async def strm_random(dut):
    rng = random.Random(233)
    streams = len(dut.dm_valid_i)
    jobs = len(dut.job_abort_i)
    job_w = len(dut.job_end_i)
    blk_w = len(dut.wdrop_blk_i)
    ctx_w = len(dut.pf_req_i) - 16 - job_w - blk_w
    entry_w = len(dut.dm_req_i) // streams - (ctx_w + 16 + job_w + 2 * blk_w)
    await start(
        dut,
        [
            "dm_valid_i",
            "dm_req_i",
            "dm_first_i",
            "dm_second_i",
            "pf_valid_i",
            "pf_req_i",
            "raw_hit_i",
            "wdrop_valid_i",
            "wdrop_blk_i",
            "wb_valid_i",
            "wb_blk_i",
            "job_end_valid_i",
            "job_end_i",
            "job_abort_i",
            "sweep_i",
            "ur_en_i",
            "ur_slot_i",
            "ur_cib_i",
            "free_i",
            "free_slot_i",
            "ar_ready_i",
            "r_i",
            "r_slot_i",
            "r_resp_i",
        ],
    )
    seen = {
        "handed": 0,
        "claimed_in_flight": 0,
        "freed": 0,
        "swept": 0,
        "landed": 0,
        "claimed_landed": 0,
        "evicted": 0,
        "dropped_in_flight": 0,
        "withdrawn": 0,
    }
    burst = {"slot": 0}
    load = {"demand": 0.3, "prefetch": 0.3}

    def tag():
        # Mostly one context, one epoch and four blocks, so streams and prefetches collide
        if rng.random() < 0.8:
            return 0, 0, rng.randrange(jobs), rng.randrange(4)
        return rng.randrange(2), rng.randrange(2), rng.randrange(jobs), rng.randrange(6)

    def drive():
        demands = 0
        for stream in range(streams):
            ctx, epoch, job, blk = tag()
            entry = rng.getrandbits(entry_w)
            fields = [(ctx, ctx_w), (epoch, 16), (job, job_w), (blk, blk_w), (blk + 4, blk_w)]
            demands |= pack(fields + [(entry, entry_w)]) << (stream * len(dut.dm_req_i) // streams)
        # Load phases, because the port lands only one burst per 16 cycles. The
        # prefetch-only and demand-only phases let prefetches land before a
        # demand claims them.
        if rng.random() < 0.005:
            load["demand"], load["prefetch"] = rng.choice(
                [(0.3, 0.3), (0.02, 0.05), (0.1, 0.02), (0.0, 0.1), (0.1, 0.0)]
            )
        dut.dm_req_i.value = demands
        demand = load["demand"] * 4 / streams
        dut.dm_valid_i.value = sum(1 << s for s in range(streams) if rng.random() < demand)
        dut.dm_first_i.value = rng.getrandbits(streams) if rng.random() < 0.3 else 0
        dut.dm_second_i.value = rng.getrandbits(streams) if rng.random() < 0.3 else 0
        ctx, epoch, job, blk = tag()
        dut.pf_req_i.value = pack([(ctx, ctx_w), (epoch, 16), (job, job_w), (blk, blk_w)])
        dut.pf_valid_i.value = rng.random() < load["prefetch"]
        dut.raw_hit_i.value = rng.random() < 0.05
        dut.wdrop_valid_i.value = rng.random() < 0.01
        dut.wdrop_blk_i.value = rng.randrange(6)
        # B responses outnumber writes, so queued reads that count a write do not wait long
        dut.wb_valid_i.value = rng.random() < 0.03
        dut.wb_blk_i.value = rng.randrange(6)
        dut.job_end_valid_i.value = rng.random() < 0.005
        dut.job_end_i.value = rng.randrange(jobs)
        dut.job_abort_i.value = sum(1 << j for j in range(jobs) if rng.random() < 0.002)
        dut.sweep_i.value = sum(1 << s for s in range(streams) if rng.random() < 0.005)
        landed = value(dut.landed)
        settled = value(dut.settled_q) & landed
        in_flight = value(dut.in_flight_q)
        dut.ur_en_i.value = rng.random() < 0.3
        dut.ur_slot_i.value = rng.choice(ones(landed) or [0])
        dut.ur_cib_i.value = rng.getrandbits(len(dut.ur_cib_i))
        dut.free_i.value = rng.random() < 0.3
        dut.free_slot_i.value = rng.choice(ones(settled) or [0])
        dut.ar_ready_i.value = rng.random() < 0.7
        dut.r_i.value = rng.random() < 0.8
        # Mostly one burst after another, sometimes interleaved
        if not (in_flight >> burst["slot"]) & 1 or rng.random() < 0.2:
            burst["slot"] = rng.choice(ones(in_flight) or [0])
        dut.r_slot_i.value = burst["slot"]
        dut.r_resp_i.value = 2 if rng.random() < 0.01 else 0

    def sample():
        if value(dut.dm_slot_valid):
            seen["handed"] += 1
            slot = value(dut.dm_slot)
            if (value(dut.in_flight_q) >> slot) & 1 and not (value(dut.landed) >> slot) & 1:
                seen["claimed_in_flight"] += 1
        if value(dut.free_valid):
            seen["freed"] += 1
        if value(dut.sweep) and value(dut.owned_q):
            seen["swept"] += 1
        if value(dut.landed):
            seen["landed"] += 1
        route = dut.u_route
        if value(route.demand_claim) or value(route.demand_fill):
            state = value(route.g_slot[value(route.alloc_hand_q)].state_q)
            if value(route.demand_claim) and state == SLOT_VALID:
                seen["claimed_landed"] += 1
            if value(route.demand_fill) and state == SLOT_VALID:
                seen["evicted"] += 1
        if value(route.withdraw_valid_i):
            seen["withdrawn"] += 1
        if value(dut.r_valid) and value(dut.r_last):
            if value(route.g_slot[value(dut.r_slot_i)].state_q) == SLOT_DROPPING:
                seen["dropped_in_flight"] += 1

    resets = await run(dut, rng, drive, sample)
    dut._log.info("read port: %s, %d resets", seen, resets)
    assert all(seen.values()), seen
