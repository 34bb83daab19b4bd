"""Load tasks queued behind a running load of the same sequencer, and the slot limits."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from strm_env import boosted_limit
from strm_model import BLOCK
from strm_tests import (CAUSE_KILL, CAUSE_READ, PF_ADAPTIVE, PF_DEGREE_ONE, Limb, check_done,
                        check_rows, load_task, restart, start, wait_dones, wait_quiet,
                        wait_until)

SLOTS = 32




def watch_limits(env):
    """Claimed slots per port and stream against the base limit and the one boost."""
    base = SLOTS // (2 * env.seqs)
    top = boosted_limit(env)
    seen = {"over": 0}

    def sample(env):
        value = int(env.dut.port_stream_claimed.value)
        for port in range(env.ports):
            over = 0
            for seq in range(env.seqs):
                held = (value >> (16 * (port * env.seqs + seq))) & 0xFFFF
                assert held <= top, f"stream {seq} holds {held} slots of port {port}"
                if held > base:
                    over += 1
            assert over <= 1, f"{over} streams above the base limit on port {port}"
            seen["over"] += over

    env.checks.append(sample)
    return seen


def accepted_before_done(env, tag_first, tag_next):
    """The next task was accepted before the completion of the one ahead of it."""
    accept = next(cycle for cycle, _, tag in env.accept_log if tag == tag_next)
    done = next(d.cycle for d in env.dones if d.tag == tag_first)
    return accept < done


@cocotb.test()
async def queued_loads_in_order(dut):
    """Back-to-back loads of one sequencer at jumping addresses complete in order, exactly."""
    env = await start(dut, 41, PF_ADAPTIVE)
    seen = watch_limits(env)
    rng = random.Random(4141)
    limbs = []
    for index in range(6):
        log_n = rng.choice(range(12, env.log_n_max + 1))
        addr = 0x100000 + index * 0x80000 + rng.randrange(8) * BLOCK
        limb = Limb(env, log_n, addr)
        limb.place(env)
        limbs.append(limb)
    for index, limb in enumerate(limbs):
        env.spad.expect(1024 * (index % 3), len(limb.rows))
        env.task_queues[0].append(load_task(limb, 1024 * (index % 3), tag=index))
    await wait_dones(env, 3, 200000)
    for index in range(3):
        check_rows(env, limbs[index], 1024 * index)
    await wait_dones(env, len(limbs), 200000)
    assert [d.tag for d in env.dones] == list(range(len(limbs))), "completions out of order"
    for done in env.dones:
        check_done(done, done.tag)
    for index in range(3, len(limbs)):
        check_rows(env, limbs[index], 1024 * (index % 3))
    overlapped = sum(accepted_before_done(env, i, i + 1) for i in range(len(limbs) - 1))
    assert overlapped == len(limbs) - 1, f"only {overlapped} tasks were queued behind a load"
    dut._log.info("QUEUE overlapped=%d boosted_port_cycles=%d", overlapped, seen["over"])
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def queued_loads_every_stream(dut):
    """Every sequencer queues loads at once, so the boost moves between streams."""
    env = await start(dut, 42, PF_ADAPTIVE)
    env.knobs.read_latency = (100, 200)
    seen = watch_limits(env)
    expected = []
    for seq in range(env.seqs):
        for index in range(3):
            limb = Limb(env, 13, 0x100000 + (seq * 4 + index) * 0x20000)
            limb.place(env)
            rows = 1024 * seq + 256 * (index % 2)
            env.spad.expect(rows, len(limb.rows))
            env.task_queues[seq].append(load_task(limb, rows, job=seq, ctx=seq, tag=index))
            expected.append((seq, index, limb, rows))
    await wait_dones(env, len(expected), 300000)
    for seq in range(env.seqs):
        tags = [d.tag for d in env.dones if d.job == seq]
        assert tags == [0, 1, 2], f"stream {seq} completions {tags}"
    for done in env.dones:
        check_done(done, done.tag)
    for seq, index, limb, rows in expected:
        if index >= 1:
            check_rows(env, limb, rows)
    assert seen["over"] > 0, "no stream ever held the boost"
    for seq in range(env.seqs):
        env.job_end = seq
        await ClockCycles(dut.clk_i, 1)
    await wait_quiet(env)


@cocotb.test()
async def kill_with_queued_load(dut):
    """An abort while a second load is queued completes both with a kill, in order."""
    env = await start(dut, 43, PF_ADAPTIVE)
    env.knobs.read_latency = (150, 250)
    watch_limits(env)
    log_n = env.log_n_max
    first = Limb(env, log_n, 0x100000)
    second = Limb(env, log_n, 0x400000 + 3 * BLOCK)
    for limb in (first, second):
        limb.place(env)
    env.spad.expect(0, len(first.rows))
    env.spad.expect(1024, len(second.rows))
    env.task_queues[0].append(load_task(first, 0, tag=1))
    env.task_queues[0].append(load_task(second, 1024, tag=2))
    await wait_until(env, lambda: len(env.accept_log) >= 2, 20000, "queued task")
    await ClockCycles(dut.clk_i, 400)
    assert not env.dones, "a load ended before the abort"
    env.abort = 1
    await wait_dones(env, 2, 20000)
    assert [d.tag for d in env.dones] == [1, 2], "kill completions out of order"
    for done in env.dones:
        check_done(done, done.tag, 1, CAUSE_KILL)
    last_beat = max(cycle for cycle, *_ in env.r_done_log)
    assert env.dones[0].cycle > last_beat, "kill completion before the last beat of the job"
    assert env.busy()[0] == 0, "slots left after the kill"
    env.abort = 0
    env.job_end = 0
    await wait_quiet(env)

    # The next job loads both limbs exactly
    env.task_queues[0].append(load_task(first, 0, tag=3))
    env.task_queues[0].append(load_task(second, 1024, tag=4))
    await wait_dones(env, 4, 100000)
    for done in env.dones[2:]:
        check_done(done, done.tag)
    check_rows(env, first, 0)
    check_rows(env, second, 1024)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def read_error_with_queued_load(dut):
    """A read error fails the current load only, and the queued load then runs from its start."""
    env = await start(dut, 44, PF_DEGREE_ONE)
    watch_limits(env)
    first = Limb(env, 13, 0x100000)
    second = Limb(env, 13, 0x200000 + 5 * BLOCK)
    third = Limb(env, 12, 0x300000 + 2 * BLOCK)
    for limb in (first, second, third):
        limb.place(env)

    # Error in the current load
    bad = first.addr + 20 * BLOCK
    env.mem.read_errors.add(bad >> 10)
    env.spad.expect(0, len(first.rows))
    env.spad.expect(1024, len(second.rows))
    env.task_queues[0].append(load_task(first, 0, tag=1))
    env.task_queues[0].append(load_task(second, 1024, tag=2))
    await wait_dones(env, 1, 50000)
    check_done(env.dones[0], 1, 1, CAUSE_READ, bad)
    await wait_dones(env, 2, 50000)
    assert [d.tag for d in env.dones] == [1, 2]
    check_done(env.dones[1], 2)
    check_rows(env, second, 1024)
    # Unclaimed prefetched slots stay until the job end, claimed ones are consumed
    assert int(env.dut.stream_claimed.value) == 0, "claimed slots left after the loads"
    env.mem.read_errors.clear()
    env.job_end = 0
    await wait_quiet(env)

    # Error in the queued load only
    bad = second.addr + 7 * BLOCK
    env.mem.read_errors.add(bad >> 10)
    env.task_queues[0].append(load_task(first, 0, tag=3))
    env.task_queues[0].append(load_task(second, 1024, tag=4))
    await wait_dones(env, 4, 50000)
    check_done(env.dones[2], 3)
    check_rows(env, first, 0)
    check_done(env.dones[3], 4, 1, CAUSE_READ, bad)
    env.mem.read_errors.clear()
    env.job_end = 0
    await wait_quiet(env)

    # The stream runs normally afterwards
    env.spad.expect(2048, len(third.rows))
    env.task_queues[0].append(load_task(second, 1024, tag=5))
    env.task_queues[0].append(load_task(third, 2048, tag=6))
    await wait_dones(env, 6, 50000)
    for done in env.dones[4:]:
        check_done(done, done.tag)
    check_rows(env, second, 1024)
    check_rows(env, third, 2048)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def job_end_mid_stream(dut):
    """Another job's end lands while a stream runs queued loads with prefetches."""
    env = await start(dut, 45, PF_ADAPTIVE)
    watch_limits(env)
    other = 1 % env.seqs
    poly = [Limb(env, 13, 0x100000 + i * 36 * BLOCK) for i in range(4)]
    for limb in poly:
        limb.place(env)
    short = Limb(env, 12, 0x600000)
    short.place(env)
    env.spad.expect(3072, len(short.rows))
    if other != 0:
        env.task_queues[other].append(load_task(short, 3072, job=other, ctx=5,
                                                oper_end=short.end + 40 * BLOCK, tag=9))
        await wait_dones(env, 1, 50000)
        check_done(env.dones[0], 9)
    count = len(env.dones)
    for index, limb in enumerate(poly):
        env.spad.expect(1024 * (index % 2), len(limb.rows))
        env.task_queues[0].append(load_task(limb, 1024 * (index % 2), oper_end=poly[-1].end,
                                            tag=index))
    ends = 0
    while len(env.dones) < count + len(poly):
        await ClockCycles(dut.clk_i, 97)
        env.job_end = other
        ends += 1
        assert ends < 2000, "loads did not finish"
    for done in env.dones[count:]:
        check_done(done, done.tag)
    assert [d.tag for d in env.dones[count:]] == list(range(len(poly)))
    check_rows(env, poly[-2], 1024 * ((len(poly) - 2) % 2))
    check_rows(env, poly[-1], 1024 * ((len(poly) - 1) % 2))
    dut._log.info("JOB_END_MID_STREAM job_ends=%d", ends)
    env.job_end = 0
    await ClockCycles(dut.clk_i, 1)
    await wait_quiet(env)


@cocotb.test()
async def second_load_fault_address(dut):
    """SLVERR in a block of the second of two loads in flight reports that block's address."""
    env = await start(dut, 46, PF_ADAPTIVE)
    watch_limits(env)
    base = 0x100000
    probe = Limb(env, 12, base)
    positions = (0, 3, probe.blocks // 2, probe.blocks - 1)
    tag = 0
    for mode in (PF_DEGREE_ONE, PF_ADAPTIVE):
        for latency in ((1, 40), (150, 250)):
            for position in positions:
                await restart(env, mode)
                env.knobs.read_latency = latency
                first = Limb(env, 12, base)
                second = Limb(env, 12, base + first.blocks * BLOCK)
                for limb in (first, second):
                    limb.place(env)
                bad = second.addr + position * BLOCK
                env.mem.read_errors.add(bad >> 10)
                env.spad.expect(0, len(first.rows))
                env.task_queues[0].append(load_task(first, 0, oper_end=second.end, tag=tag))
                env.task_queues[0].append(load_task(second, 1024, oper_end=second.end,
                                                    tag=tag + 1))
                await wait_dones(env, 2, 50000)
                assert accepted_before_done(env, tag, tag + 1), "second load not queued"
                check_done(env.dones[0], tag)
                check_rows(env, first, 0)
                check_done(env.dones[1], tag + 1, 1, CAUSE_READ, bad)
                env.mem.read_errors.clear()
                env.job_end = 0
                await ClockCycles(dut.clk_i, 1)
                await wait_quiet(env)
                assert env.busy()[0] == 0, "slots left after the read error"
                tag += 2


@cocotb.test()
async def kill_second_load(dut):
    """An abort around the first completion of two loads in flight kills what is left."""
    env = await start(dut, 47, PF_ADAPTIVE)
    watch_limits(env)
    base = 0x100000
    first = Limb(env, 12, base)
    second = Limb(env, 12, base + first.blocks * BLOCK)
    for limb in (first, second):
        limb.place(env)

    async def offer(tag):
        await restart(env, PF_ADAPTIVE)
        env.knobs.read_latency = (20, 80)
        env.knobs.done_ready = 1.0
        accepted = len(env.accept_log)
        env.spad.expect(0, len(first.rows))
        env.spad.expect(1024, len(second.rows))
        env.task_queues[0].append(load_task(first, 0, oper_end=second.end, tag=tag))
        env.task_queues[0].append(load_task(second, 1024, oper_end=second.end, tag=tag + 1))
        await wait_until(env, lambda: len(env.accept_log) >= accepted + 2, 20000, "queued task")
        return env.cycle

    # Time from the queued task's acceptance to the first completion, undisturbed
    accepted = await offer(0)
    await wait_dones(env, 2, 50000)
    first_done = env.dones[0].cycle - accepted
    env.job_end = 0
    await ClockCycles(dut.clk_i, 1)
    await wait_quiet(env)

    tag = 2
    # Cycles from the first completion to the abort, negative for before it
    for offset in (-60, -20, -1, 0, 1, 30):
        await offer(tag)
        if offset < 0:
            await ClockCycles(dut.clk_i, first_done + offset)
        else:
            await wait_dones(env, 1, 20000)
            await ClockCycles(dut.clk_i, offset)
        env.abort = 1
        await wait_dones(env, 2, 20000)
        assert [d.tag for d in env.dones] == [tag, tag + 1], "completions out of order"
        if env.dones[0].err:
            check_done(env.dones[0], tag, 1, CAUSE_KILL)
        check_done(env.dones[1], tag + 1, 1, CAUSE_KILL)
        last_beat = max(cycle for cycle, *_ in env.r_done_log)
        assert env.dones[-1].cycle > last_beat, "kill completion before the last beat"
        assert env.busy()[0] == 0, "slots left after the kill"
        env.abort = 0
        env.job_end = 0
        await ClockCycles(dut.clk_i, 1)
        await wait_quiet(env)
        dut._log.info("KILL_SECOND_LOAD offset=%d first_err=%d", offset, env.dones[0].err)

        # The next job loads both limbs exactly
        env.task_queues[0].append(load_task(first, 0, oper_end=second.end, tag=tag + 2))
        env.task_queues[0].append(load_task(second, 1024, oper_end=second.end, tag=tag + 3))
        await wait_dones(env, 4, 50000)
        for done in env.dones[2:]:
            check_done(done, done.tag)
        check_rows(env, first, 0)
        check_rows(env, second, 1024)
        env.job_end = 0
        await ClockCycles(dut.clk_i, 1)
        await wait_quiet(env)
        tag += 4


@cocotb.test()
async def read_error_busy(dut):
    """A job's read bursts keep its busy bit up through a read error and the abort.

    Every cycle with a burst in flight must show the bit, and once the abort has
    dropped the job's slots and the bit falls, no read is left or issued. The
    bursts still in flight at the failed completion are logged.
    """
    env = await start(dut, 44, PF_ADAPTIVE)
    env.knobs.read_latency = (100, 200)
    env.knobs.ar_ready = 0.3
    log_n = env.log_n_max
    limb = Limb(env, log_n, 0x100000)
    after = Limb(env, log_n, limb.end + BLOCK)
    for placed in (limb, after):
        placed.place(env)
    bad = limb.addr + 2 * BLOCK
    env.mem.read_errors.add(bad >> 10)
    seen = {"at_done": None}

    def in_flight(env):
        return sum(burst.beats > 1 for port in env.axi for burst in port.reads)

    def busy_covers(env):
        if in_flight(env):
            assert int(env.dut.read_busy.value) & 1, "read burst in flight with the job not busy"
        if env.dones and seen["at_done"] is None:
            seen["at_done"] = in_flight(env)

    env.checks.append(busy_covers)
    env.task_queues[0].append(load_task(limb, 0, oper_end=after.end, tag=1))
    await wait_dones(env, 1)
    check_done(env.dones[0], 1, 1, CAUSE_READ, bad)
    await ClockCycles(dut.clk_i, 150)
    env.abort = 1
    await wait_until(env, lambda: (int(dut.read_busy.value) & 1) == 0, 2000, "busy bit to fall")
    assert not in_flight(env), "busy bit fell with a burst in flight"
    cleared = env.cycle
    await ClockCycles(dut.clk_i, 300)
    assert not [entry for entry in env.ar_log if entry[0] >= cleared], "read after the busy bit fell"
    dut._log.info("READ_ERROR_BUSY in_flight_at_done=%d busy_until=%d", seen["at_done"], cleared)
    env.abort = 0
    env.job_end = 0
    env.mem.read_errors.clear()
    await wait_quiet(env)
