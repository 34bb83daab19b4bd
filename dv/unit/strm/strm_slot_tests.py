"""Directed tests of the read slot protocol, one per counterexample of the slot models."""

import cocotb
from cocotb.triggers import ClockCycles

from strm_model import BLOCK, limb_bytes, limb_coefs
from strm_env import boosted_limit, field_of
from strm_tests import (
    CAUSE_KILL,
    PF_ADAPTIVE,
    PF_DEGREE_ONE,
    PF_OFF,
    Limb,
    check_done,
    check_rows,
    load_task,
    start,
    store_task,
    wait_dones,
    wait_quiet,
    wait_until,
)

HOLD = 1 << 30
SLOTS = 32


def block(addr):
    return addr >> BLOCK.bit_length() - 1


def reads_of(env, addr, since=0):
    return [entry for entry in env.ar_log if entry[3] == addr and entry[4] > 1 and entry[0] >= since]


def watch_misses(env):
    """Blocks reported to the prefetcher, with their cycle."""
    misses = []

    def sample(env):
        valid = int(env.dut.miss_valid.value)
        if valid:
            blocks = int(env.dut.miss_blk.value)
            width = len(env.dut.miss_blk) // env.ports
            for port in range(env.ports):
                if (valid >> port) & 1:
                    misses.append((env.cycle, (blocks >> (port * width)) & ((1 << width) - 1)))

    env.checks.append(sample)
    return misses


def release(env, addr=None):
    """Let held bursts return, all of them or those of one address."""
    for port in env.axi:
        for burst in port.reads:
            if burst.due >= HOLD and (addr is None or burst.addr == addr):
                burst.due = env.cycle


def limb_from(env, log_n, addr, raw):
    return Limb(env, log_n, addr, coefs=limb_coefs(raw, 1 << log_n))


async def prefetch_next(env, base, row, tag, hold=False):
    """Load a limb whose operand goes on, until the block after it is prefetched.

    Returns the address X of that block. Whether the last block of a limb misses
    depends on timing, so a few limbs are tried."""
    for attempt in range(4):
        limb = Limb(env, 12, base + attempt * 0x20000)
        limb.place(env)
        after = Limb(env, 12, limb.addr + limb.blocks * BLOCK)
        after.place(env)
        x = after.addr
        if hold:
            env.read_delay = lambda port, addr, beats, x=x: HOLD if addr == x else 0
        env.spad.expect(row, len(limb.rows))
        count = len(env.dones)
        env.task_queues[0].append(load_task(limb, row, oper_end=after.end, tag=tag))
        await wait_dones(env, count + 1, 50000)
        check_done(env.dones[-1], tag)
        check_rows(env, limb, row)
        await ClockCycles(env.dut.clk_i, 60)
        if reads_of(env, x):
            return x, after
    raise AssertionError("no prefetch of the block after a limb in four tries")


@cocotb.test()
async def t1_squaring_slot_limits(dut):
    """C1: two streams of one job read one 36-block operand while stream 1's data is late."""
    env = await start(dut, 21, PF_ADAPTIVE)
    limb = Limb(env, 13, 0x100000)
    limb.place(env)
    cap = boosted_limit(env) * env.ports
    seen = {}

    # The port does not name the stream, so a block's second read is taken as stream 1's
    def delay(port, addr, beats):
        seen[addr] = seen.get(addr, 0) + 1
        return 150 if seen[addr] == 2 else 0

    def limits(env):
        assert int(env.dut.claimed_max.value) <= SLOTS, "more claimed slots than a port has"
        claimed = int(env.dut.stream_claimed.value)
        for seq in range(env.seqs):
            held = (claimed >> (16 * seq)) & 0xFFFF
            assert held <= cap, f"stream {seq} holds {held} slots over its limit {cap}"

    env.read_delay = delay
    env.checks.append(limits)
    # The scratchpad takes both streams through one unpacker, so the nearest thing
    # to a consumer that pops both together is starting both in the same cycle.
    for seq in range(2):
        env.spad.expect(1024 * seq, len(limb.rows))
        env.task_queues[seq].append(load_task(limb, 1024 * seq, job=0, tag=seq))
    await wait_dones(env, 2, 60000)
    for done in env.dones:
        check_done(done, done.tag)
    for seq in range(2):
        check_rows(env, limb, 1024 * seq)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def t2_prefetch_claimed_once(dut):
    """C2, C8: two streams demand a prefetched block, landed or in flight, together or a cycle apart."""
    env = await start(dut, 22, PF_DEGREE_ONE)
    misses = watch_misses(env)
    tag = 0
    for case, (hold, gap) in enumerate(((False, 0), (False, 1), (True, 0), (True, 1))):
        x, after = await prefetch_next(env, 0x100000 + case * 0x100000, 0, tag, hold)
        tag += 1
        if not hold:
            await wait_until(env, lambda: any(entry[3] == x for entry in env.r_done_log), 2000,
                             "prefetch landing")
        env.read_delay = None
        begin = env.cycle
        claims = env.pf_claimed
        count = len(env.dones)
        for seq in range(2):
            env.spad.expect(1024 * (seq + 1), len(after.rows))
        env.task_queues[0].append(load_task(after, 1024, tag=tag))
        if gap:
            await ClockCycles(dut.clk_i, gap)
        env.task_queues[1].append(load_task(after, 2048, tag=tag + 1))
        if hold:
            await ClockCycles(dut.clk_i, 100)
            release(env, x)
        await wait_dones(env, count + 2, 50000)
        for done in env.dones[count:]:
            check_done(done, done.tag)
        check_rows(env, after, 1024)
        check_rows(env, after, 2048)
        tag += 2
        assert env.pf_claimed > claims, f"case {case}: the prefetched slot was not claimed"
        assert len(reads_of(env, x, begin)) == 1, f"case {case}: {len(reads_of(env, x, begin))} " \
            "new reads of the prefetched block, expected stream 1's one"
        reported = [cycle for cycle, blk in misses if blk == block(x) and cycle >= begin]
        assert not reported, f"case {case}: a demand of the claimed block reached the prefetcher"
        release(env)
        env.job_end = 0
        await wait_quiet(env)


@cocotb.test()
async def t3_adjacent_misses(dut):
    """C9: two streams miss in adjacent cycles, on one block and then on two blocks."""
    env = await start(dut, 23, PF_OFF)
    limbs = [Limb(env, 12, 0x100000 + i * 0x20000) for i in range(3)]
    for limb in limbs:
        limb.place(env)
    for case, (first, second) in enumerate(((0, 0), (1, 2))):
        begin = env.cycle
        count = len(env.dones)
        env.spad.expect(0, len(limbs[first].rows))
        env.spad.expect(1024, len(limbs[second].rows))
        env.task_queues[0].append(load_task(limbs[first], 0, tag=2 * case))
        await ClockCycles(dut.clk_i, 1)
        env.task_queues[1].append(load_task(limbs[second], 1024, tag=2 * case + 1))
        await wait_dones(env, count + 2, 50000)
        for done in env.dones[count:]:
            check_done(done, done.tag)
        check_rows(env, limbs[first], 0)
        check_rows(env, limbs[second], 1024)
        heads = reads_of(env, limbs[first].addr, begin)
        if second != first:
            heads += reads_of(env, limbs[second].addr, begin)
        assert len(heads) == 2, f"case {case}: {len(heads)} reads of the first blocks"
        if heads[0][1] == heads[1][1] and abs(heads[0][0] - heads[1][0]) < 16:
            assert heads[0][2] != heads[1][2], f"case {case}: both misses use ARID {heads[0][2]}"
        env.job_end = 0
        await wait_quiet(env)


@cocotb.test()
async def t4_demand_behind_write(dut):
    """C3, C5, C10: demands and a prefetch of a block whose write waits 200 cycles for its B."""
    env = await start(dut, 24, PF_DEGREE_ONE)
    env.knobs.write_latency = (200, 200)
    misses = watch_misses(env)
    base = 0x200000
    old = Limb(env, 12, base)
    old.place(env)
    tail = Limb(env, 12, old.addr + old.blocks * BLOCK)
    tail.place(env)
    fresh = Limb(env, 12, base)
    env.spad.place(3072, fresh.rows)
    x = base + (old.blocks - 1) * BLOCK

    # Memory as the test expects it once the write has landed
    image = bytearray(old.raw + tail.raw)
    image[: len(fresh.raw)] = fresh.raw
    from_x = limb_from(env, 12, x, bytes(image[x - base : x - base + old.blocks * BLOCK]))
    from_x1 = limb_from(env, 12, x - BLOCK,
                        bytes(image[x - BLOCK - base : x - BLOCK - base + old.blocks * BLOCK]))
    env.spad.expect(0, len(from_x1.rows))
    env.spad.expect(1024, len(from_x.rows))

    # Both loads go in at the first cycle after the AW of X that the task ports allow
    started = []

    def after_aw(env):
        if not started and any(entry[2] == x and entry[3] > 1 for entry in env.aw_log):
            started.append(env.cycle)
            env.task_queues[1].append(load_task(from_x, 1024, tag=2, oper_end=tail.end))
            env.task_queues[0].append(load_task(from_x1, 0, tag=3, oper_end=tail.end))

    env.checks.append(after_aw)
    env.task_queues[0].append(store_task(fresh, 3072, base, tag=1))
    await wait_dones(env, 3, 60000)
    for done in env.dones:
        check_done(done, done.tag)
    b_cycle = min(cycle for cycle, _, addr in env.b_log if addr == x)
    early = [entry for entry in reads_of(env, x) if entry[0] <= b_cycle]
    assert not early, f"read of X at cycle {early[0][0]} before its B at {b_cycle}"
    assert any(blk == block(x) - 1 and cycle > started[0] for cycle, blk in misses), \
        "the load at X-1 did not miss there"
    check_rows(env, from_x, 1024)
    check_rows(env, from_x1, 0)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def t5_write_retires_prefetch(dut):
    """C4: a landed prefetch of X, a write of X, then a demand of X after the B."""
    env = await start(dut, 25, PF_DEGREE_ONE)
    x, after = await prefetch_next(env, 0x100000, 0, 0)
    await wait_until(env, lambda: any(entry[3] == x for entry in env.r_done_log), 2000,
                     "prefetch landing")
    fresh = Limb(env, 12, x)
    env.spad.place(3072, fresh.rows)
    env.task_queues[0].append(store_task(fresh, 3072, x, tag=1))
    count = len(env.dones)
    await wait_dones(env, count + 1, 50000)
    check_done(env.dones[-1], 1)
    b_cycle = max(cycle for cycle, _, addr in env.b_log if addr == x)
    env.spad.expect(1024, len(fresh.rows))
    env.task_queues[0].append(load_task(fresh, 1024, tag=2))
    await wait_dones(env, count + 2, 50000)
    check_done(env.dones[-1], 2)
    assert reads_of(env, x, b_cycle), "no fresh read of X after the write's B"
    check_rows(env, fresh, 1024)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def t6_job_end_cancels_prefetch(dut):
    """C6, C11: prefetches still queued at a job end are dropped, and the next job sees new data."""
    env = await start(dut, 26, PF_ADAPTIVE)
    env.knobs.ar_ready = 1.0
    env.knobs.write_latency = (300, 300)

    # Job 1 writes W, and its later load of W holds the lookup until the B responses
    w_limb = Limb(env, 12, 0x400000)
    env.spad.place(3072, w_limb.rows)
    env.task_queues[1].append(store_task(w_limb, 3072, w_limb.addr, job=1, tag=1))
    await wait_until(env, lambda: sum(1 for e in env.aw_log if e[3] > 1) >= w_limb.blocks, 20000,
                     "write addresses")
    env.knobs.write_latency = (1, 40)

    limb = Limb(env, 12, 0x100000)
    limb.place(env)
    beyond = Limb(env, 12, limb.addr + limb.blocks * BLOCK)
    beyond.place(env)
    oper_end = beyond.end + 18 * BLOCK
    env.spad.expect(0, len(limb.rows))
    env.spad.expect(1024, len(w_limb.rows))
    blocked = []

    def block_lookup(env):
        if not blocked and int(env.dut.requests_sent.value) & 1:
            blocked.append(env.cycle)
            env.task_queues[1].append(load_task(w_limb, 1024, job=1, ctx=2, tag=2))

    env.checks.append(block_lookup)
    env.task_queues[0].append(load_task(limb, 0, job=0, ctx=1, oper_end=oper_end, tag=3))
    await wait_until(env, lambda: any(d.tag == 3 for d in env.dones), 50000, "job 0 load")
    env.job_end = 0
    end_cycle = env.cycle + 1
    await wait_until(env, lambda: len(env.dones) >= 3, 50000, "job 1 load")
    for done in env.dones:
        check_done(done, done.tag)
    check_rows(env, limb, 0)
    check_rows(env, w_limb, 1024)
    env.job_end = 1
    await wait_until(env, env.idle, 20000, "memory traffic")
    late = [entry for entry in env.ar_log if entry[0] > end_cycle + 3
            and limb.addr <= entry[3] <= oper_end]
    assert not late, f"read of {late[0][3]:#x} for job 0 at cycle {late[0][0]}, job end at {end_cycle}"

    # The host rewrites the blocks the job prefetched, and the context's next job reads them
    fresh = Limb(env, 12, beyond.addr)
    fresh.place(env)
    env.spad.expect(2048, len(fresh.rows))
    env.task_queues[0].append(load_task(fresh, 2048, job=0, ctx=1, oper_end=oper_end, tag=4))
    await wait_dones(env, 4, 50000)
    check_done(env.dones[-1], 4)
    check_rows(env, fresh, 2048)
    env.job_end = 0
    await wait_quiet(env)


# The fill below does not reach a port full of prefetches in flight: nearly every
# prefetch of these short streams finds its block already taken by a demand miss
# and is skipped, so the C7 case is not produced yet. Longer limbs, one stream at
# a time or a slow scratchpad leave the held prefetches well short of a full port
# too. A prefetch takes only a free slot and never evicts, and the stream whose
# misses start a run still holds slots for its own demands while the run issues.
@cocotb.test(expect_fail=True)
async def t7_miss_waits_for_drain(dut):
    """C7: every slot holds an unclaimed prefetch in flight when a demand misses."""
    env = await start(dut, 27, PF_ADAPTIVE)
    misses = watch_misses(env)
    demanded = set()

    def hold_prefetches(port, addr, beats):
        return HOLD if beats > 1 and block(addr) not in demanded else 0

    env.read_delay = hold_prefetches
    limbs = []
    expected = 0

    def full_ports():
        flight = int(env.dut.pf_in_flight.value)
        return {p for p in range(env.ports) if ((flight >> (16 * p)) & 0xFFFF) == SLOTS}

    def full():
        return bool(full_ports())

    for round_index in range(4):
        if full():
            break
        for seq in range(env.seqs):
            limb = Limb(env, 12, 0x100000 + (round_index * env.seqs + seq) * 0x10000)
            limb.place(env)
            demanded.update(range(block(limb.addr), block(limb.addr) + limb.blocks))
            row = 512 * seq + 256 * (round_index % 2)
            env.spad.expect(row, len(limb.rows))
            env.task_queues[seq].append(load_task(limb, row, job=seq, ctx=seq + 1,
                                                  oper_end=limb.end + 32 * BLOCK, tag=expected))
            limbs.append((limb, row, expected))
            expected += 1
        await wait_until(env, lambda: full() or len(env.dones) == expected, 50000, "fill round")
        dut._log.info("fill round %d: prefetches in flight %#x, issued %d, misses %d", round_index,
                      int(env.dut.pf_in_flight.value), env.pf_issued, len(misses))
    assert full(), "the slots never filled with prefetches in flight"

    # A demand miss on another block finds no free slot and must not read
    extra = Limb(env, 12, 0xC00000)
    extra.place(env)
    demanded.update(range(block(extra.addr), block(extra.addr) + extra.blocks))
    env.spad.expect(3072, len(extra.rows))
    env.task_queues[0].append(load_task(extra, 3072, job=0, ctx=1, tag=expected))
    expected += 1
    await ClockCycles(dut.clk_i, 8)
    ports = full_ports()
    quiet_from = env.cycle
    await ClockCycles(dut.clk_i, 150)
    new_reads = [entry for entry in env.ar_log if entry[0] >= quiet_from and entry[1] in ports]
    assert not new_reads, f"AR at cycle {new_reads[0][0]} with every slot of its port in flight"

    # Release the oldest held burst of a full port, and nothing reads there before its last beat
    held = sorted((entry for entry in env.ar_log
                   if block(entry[3]) not in demanded and entry[1] in ports),
                  key=lambda entry: entry[0])
    port = held[0][1]
    first_release = env.cycle
    release(env, held[0][3])
    await wait_until(env, lambda: any(e[0] > first_release and e[3] == held[0][3]
                                      for e in env.r_done_log), 2000, "released burst")
    landed = min(e[0] for e in env.r_done_log if e[0] > first_release and e[3] == held[0][3])
    early = [entry for entry in env.ar_log if first_release <= entry[0] <= landed
             and entry[1] == port]
    assert not early, f"AR at cycle {early[0][0]} before the freed slot's last beat at {landed}"
    env.read_delay = None
    release(env)
    await wait_dones(env, expected, 100000)
    for done in env.dones:
        check_done(done, done.tag)
    for limb, row, _ in limbs:
        check_rows(env, limb, row)
    check_rows(env, extra, 3072)
    for seq in range(env.seqs):
        env.job_end = seq
        await ClockCycles(dut.clk_i, 1)
    await wait_quiet(env)


@cocotb.test()
async def t8_abort_drains_bursts(dut):
    """Kill: an abort with claimed and prefetched bursts in flight completes after they drain."""
    env = await start(dut, 28, PF_ADAPTIVE)
    env.knobs.read_latency = (120, 160)
    # A limb longer than a stream's slot limit, so misses past the demand front prefetch
    limb = Limb(env, env.log_n_max, 0x100000)
    limb.place(env)
    env.spad.expect(0, len(limb.rows))
    writes = []

    def spad_writes(env):
        if int(env.dut.wr_req_valid.value) and env.spad.wr_ready:
            writes.append(env.cycle)

    env.checks.append(spad_writes)
    env.task_queues[0].append(load_task(limb, 0, job=0, ctx=1, oper_end=limb.end + 40 * BLOCK,
                                        tag=1))
    await wait_until(env, lambda: int(env.dut.pf_issue.value) != 0 or env.pf_issued > 0, 5000,
                     "first prefetch")
    await ClockCycles(dut.clk_i, 30)
    in_flight = [entry for entry in env.ar_log if entry[4] > 1]
    assert in_flight and env.pf_issued > 0, "no bursts in flight at the abort"
    env.abort = 1
    await wait_dones(env, 1, 20000)
    done = env.dones[0]
    check_done(done, 1, 1, CAUSE_KILL)
    issued = [entry for entry in env.ar_log if entry[4] > 1 and entry[0] <= done.cycle]
    drained = {(e[1], e[2], e[3]) for e in env.r_done_log if e[0] < done.cycle}
    open_bursts = [e for e in issued if (e[1], e[2], e[3]) not in drained]
    assert not open_bursts, f"completion at {done.cycle} with {len(open_bursts)} bursts in flight"
    late = [cycle for cycle in writes if cycle > done.cycle]
    assert not late, f"scratchpad write at cycle {late[0]} after the abort completed"
    env.abort = 0
    env.job_end = 0
    await wait_quiet(env)

    env.knobs.read_latency = (1, 40)
    env.task_queues[0].append(load_task(limb, 0, job=0, ctx=1, tag=2))
    await wait_dones(env, 2, 50000)
    check_done(env.dones[-1], 2)
    check_rows(env, limb, 0)
    env.job_end = 0
    await wait_quiet(env)


def ar_on_bus(env):
    """The address each port shows on AR in this cycle, accepted or not."""
    valid = int(env.dut.ar_valid.value)
    ids = int(env.dut.ar_id.value)
    addrs = int(env.dut.ar_addr.value)
    return {p: (field_of(ids, p, 6), field_of(addrs, p, 48))
            for p in range(env.ports) if (valid >> p) & 1}


def port_of(env, addr):
    return block(addr) % env.ports


def stall_ar(env):
    env.knobs.ar_ready = 0.0


def resume_ar(env):
    env.knobs.ar_ready = 0.8


def queued_reads(env):
    return sum(int(env.dut.u_dut.g_port[p].u_rd.ar_count.value) for p in range(env.ports))


@cocotb.test()
async def t9_abort_with_reads_queued(dut):
    """Kill: an abort while ARREADY is low lets out only the addresses already on AR."""
    env = await start(dut, 29, PF_ADAPTIVE)
    limb = Limb(env, env.log_n_max, 0x100000)
    limb.place(env)
    env.spad.expect(0, len(limb.rows))
    abort_seen = []
    held = {}

    def watch_abort(env):
        if not abort_seen and int(env.dut.job_abort.value) & 1:
            abort_seen.append(env.cycle)
            held.update(ar_on_bus(env))

    env.checks.append(watch_abort)
    env.task_queues[0].append(load_task(limb, 0, job=0, ctx=1, oper_end=limb.end + 40 * BLOCK,
                                        tag=1))
    await wait_until(env, lambda: len(env.ar_log) >= 8, 5000, "first reads")
    stall_ar(env)
    await ClockCycles(dut.clk_i, 50)
    assert queued_reads(env) > 0, "no read queued behind the stalled AR"
    env.abort = 1
    await ClockCycles(dut.clk_i, 250)
    resume_ar(env)
    await wait_dones(env, 1, 20000)
    check_done(env.dones[0], 1, 1, CAUSE_KILL)
    late = [entry for entry in env.ar_log if entry[0] > abort_seen[0] and entry[4] > 1
            and held.get(entry[1]) != (entry[2], entry[3])]
    assert not late, f"{len(late)} reads issued after the abort at cycle {abort_seen[0]}, " \
        f"the first at cycle {late[0][0]} of {late[0][3]:#x}"
    env.abort = 0
    env.job_end = 0
    await wait_quiet(env)

    # Every slot came back, so the context's next job reads its limb
    env.task_queues[0].append(load_task(limb, 0, job=0, ctx=1, tag=2))
    await wait_dones(env, 2, 50000)
    check_done(env.dones[-1], 2)
    check_rows(env, limb, 0)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def t10_queued_prefetch_then_write(dut):
    """C3: a prefetch of X waits behind a stalled AR when a write of X is issued."""
    env = await start(dut, 30, PF_DEGREE_ONE)
    env.knobs.write_latency = (300, 300)
    store_seq = 1 % env.seqs
    for attempt in range(4):
        limb = Limb(env, 12, 0x100000 + attempt * 0x40000)
        limb.place(env)
        after = Limb(env, 12, limb.addr + limb.blocks * BLOCK)
        after.place(env)
        x = after.addr
        x_port = port_of(env, x)
        stalled = []
        issued = []

        # Stall AR at the demand miss of the limb's last block, and park a
        # descriptor read in the AR register of X's port, so the prefetch of X
        # that the miss starts waits in that port's queue
        def stall_at_last_miss(env, limb=limb, x_port=x_port, stalled=stalled, issued=issued):
            if not stalled:
                valid = int(env.dut.miss_valid.value)
                blocks = int(env.dut.miss_blk.value)
                width = len(env.dut.miss_blk) // env.ports
                for port in range(env.ports):
                    blk = (blocks >> (port * width)) & ((1 << width) - 1)
                    if (valid >> port) & 1 and blk == block(limb.end):
                        stalled.append(env.cycle)
                        stall_ar(env)
                        env.dfetch_queue.append((3, 0x300000 + x_port * BLOCK))
            elif (int(env.dut.pf_issue.value) >> x_port) & 1:
                issued.append(env.cycle)

        env.checks.append(stall_at_last_miss)
        env.spad.expect(0, len(limb.rows))
        count = len(env.dones)
        env.task_queues[0].append(load_task(limb, 0, oper_end=after.end, tag=2 * attempt))
        await wait_until(env, lambda: len(env.dones) > count or stalled, 50000, "load")
        if stalled:
            await ClockCycles(dut.clk_i, 30)
        env.checks.remove(stall_at_last_miss)
        if issued:
            break
        resume_ar(env)
        await wait_dones(env, count + 1, 50000)
        check_done(env.dones[-1], 2 * attempt)
        env.dfetch_rsps.clear()
        env.job_end = 0
        await wait_quiet(env)
    else:
        raise AssertionError("no prefetch of the block after a limb in four tries")

    assert not reads_of(env, x), "the prefetch of X went out before the stall"
    on_bus = ar_on_bus(env).get(x_port)
    assert on_bus is not None and on_bus[1] != x, "the prefetch of X is not queued behind an AR"

    # A write of X from another job slot while the prefetch waits
    fresh = Limb(env, 12, x)
    env.spad.place(3072, fresh.rows)
    env.task_queues[store_seq].append(store_task(fresh, 3072, x, job=store_seq, tag=100))
    await wait_until(env, lambda: any(entry[2] == x and entry[3] > 1 for entry in env.aw_log),
                     5000, "AW of X")
    await ClockCycles(dut.clk_i, 20)
    resume_ar(env)
    await wait_until(env, lambda: sum(1 for d in env.dones if d.tag in (100, 2 * attempt)) == 2,
                     50000, "load and store")
    for done in env.dones[count:]:
        check_done(done, done.tag)
    check_rows(env, limb, 0)
    b_cycle = min(cycle for cycle, _, addr in env.b_log if addr == x)
    early = [entry for entry in reads_of(env, x) if entry[0] <= b_cycle]
    assert not early, f"read of X at cycle {early[0][0]} before its write's B at {b_cycle}"
    env.job_end = 0
    await ClockCycles(dut.clk_i, 1)
    env.job_end = store_seq
    await wait_quiet(env)

    # The dropped prefetch left no slot behind, and X reads the new data
    env.spad.expect(1024, len(fresh.rows))
    env.task_queues[0].append(load_task(fresh, 1024, tag=101))
    await wait_until(env, lambda: any(d.tag == 101 for d in env.dones), 50000, "load of X")
    check_done(env.dones[-1], 101)
    check_rows(env, fresh, 1024)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def t11_queued_demand_then_write(dut):
    """C5: demands of a limb wait behind stalled AR registers when a write of the limb is issued."""
    env = await start(dut, 31, PF_OFF)
    env.knobs.write_latency = (300, 300)
    store_seq = 1 % env.seqs
    old = Limb(env, 12, 0x200000)
    old.place(env)
    fresh = Limb(env, 12, old.addr)
    env.spad.place(3072, fresh.rows)

    # Descriptor reads hold every AR register, so each demand waits in its port's queue
    stall_ar(env)
    for port in range(env.ports):
        env.dfetch_queue.append((3, 0x300000 + port * BLOCK))
    await wait_until(env, lambda: len(ar_on_bus(env)) == env.ports, 2000, "descriptor reads")
    misses = watch_misses(env)
    env.spad.expect(0, len(fresh.rows))
    env.task_queues[0].append(load_task(old, 0, tag=1))
    await wait_until(env, lambda: any(blk == block(old.addr) for _, blk in misses), 2000,
                     "demand of the first block")
    await ClockCycles(dut.clk_i, 10)
    assert queued_reads(env) > 0, "no demand queued behind the descriptor reads"

    # The write of the whole limb goes out while the reads wait
    env.task_queues[store_seq].append(store_task(fresh, 3072, old.addr, job=store_seq, tag=2))
    await wait_until(env, lambda: sum(1 for e in env.aw_log if e[3] > 1) == old.blocks, 20000,
                     "write addresses")
    resume_ar(env)
    await wait_dones(env, 2, 50000)
    for done in env.dones:
        check_done(done, done.tag)
    for index in range(old.blocks):
        addr = old.addr + index * BLOCK
        b_cycle = min(cycle for cycle, _, waddr in env.b_log if waddr == addr)
        early = [entry for entry in reads_of(env, addr) if entry[0] <= b_cycle]
        assert not early, f"read of {addr:#x} at cycle {early[0][0]} before its B at {b_cycle}"
    check_rows(env, fresh, 0)
    env.job_end = 0
    await ClockCycles(dut.clk_i, 1)
    env.job_end = store_seq
    await wait_quiet(env)


@cocotb.test()
async def t12_queued_read_then_other_reads(dut):
    """A demand queued behind a stalled AR keeps waiting for its block's B while other reads queue."""
    env = await start(dut, 32, PF_OFF)
    env.knobs.write_latency = (300, 300)
    store_seq = 1 % env.seqs
    for attempt in range(4):
        limb = Limb(env, 12, 0x100000 + attempt * 0x40000)
        limb.place(env)
        last_port = port_of(env, limb.end)
        stalled = []

        # Stall AR at the miss of the limb's last block, with a descriptor read
        # parked in that port's AR register, so the last demand waits in the queue
        def stall_at_last_miss(env, limb=limb, last_port=last_port, stalled=stalled):
            if stalled:
                return
            valid = int(env.dut.miss_valid.value)
            blocks = int(env.dut.miss_blk.value)
            width = len(env.dut.miss_blk) // env.ports
            for port in range(env.ports):
                blk = (blocks >> (port * width)) & ((1 << width) - 1)
                if (valid >> port) & 1 and blk == block(limb.end):
                    stalled.append(env.cycle)
                    stall_ar(env)
                    env.dfetch_queue.append((3, 0x300000 + last_port * BLOCK))

        env.checks.append(stall_at_last_miss)
        env.spad.expect(0, len(limb.rows))
        count = len(env.dones)
        env.task_queues[0].append(load_task(limb, 0, tag=2 * attempt))
        await wait_until(env, lambda: len(env.dones) > count or stalled, 50000, "load")
        if stalled:
            await ClockCycles(dut.clk_i, 30)
        env.checks.remove(stall_at_last_miss)
        on_bus = ar_on_bus(env).get(last_port)
        if stalled and not reads_of(env, limb.end) and on_bus is not None \
                and on_bus[1] != limb.end:
            break
        resume_ar(env)
        await wait_dones(env, count + 1, 50000)
        check_done(env.dones[-1], 2 * attempt)
        env.dfetch_rsps.clear()
        env.job_end = 0
        await wait_quiet(env)
    else:
        raise AssertionError("the last demand of a limb was not queued behind an AR in four tries")

    # A write of the last block from another job slot, then a load of another
    # limb from the same slot, whose reads join the queue behind the demand
    x = limb.end
    fresh = Limb(env, 12, x)
    env.spad.place(3072, fresh.rows)
    other = Limb(env, 12, 0x600000)
    other.place(env)
    env.spad.expect(1024, len(other.rows))
    env.task_queues[store_seq].append(store_task(fresh, 3072, x, job=store_seq, tag=100))
    await wait_until(env, lambda: any(entry[2] == x and entry[3] > 1 for entry in env.aw_log),
                     5000, "AW of the last block")
    env.task_queues[store_seq].append(load_task(other, 1024, job=store_seq, tag=101))
    await ClockCycles(dut.clk_i, 20)
    resume_ar(env)
    await wait_until(env, lambda: sum(1 for d in env.dones if d.tag in (100, 101, 2 * attempt)) == 3,
                     50000, "loads and store")
    for done in env.dones[count:]:
        check_done(done, done.tag)
    check_rows(env, other, 1024)
    assert reads_of(env, other.addr), "the other limb was never read"
    b_cycle = min(cycle for cycle, _, addr in env.b_log if addr == x)
    early = [entry for entry in reads_of(env, x) if entry[0] <= b_cycle]
    assert not early, f"read of {x:#x} at cycle {early[0][0]} before its write's B at {b_cycle}"
    env.job_end = 0
    await ClockCycles(dut.clk_i, 1)
    env.job_end = store_seq
    await wait_quiet(env)
