"""Directed tests of reads beside writes of the same block and of drops beside claims."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from strm_env import field_of
from strm_model import BLOCK
from strm_slot_tests import (
    HOLD,
    ar_on_bus,
    block,
    limb_from,
    port_of,
    queued_reads,
    reads_of,
    resume_ar,
    stall_ar,
    watch_misses,
)
from strm_tests import (
    PF_ADAPTIVE,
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


def mixed_raw(base, other, blocks):
    """The bytes of base with the listed block indices taken from other."""
    raw = bytearray(base)
    for index in blocks:
        raw[index * BLOCK : (index + 1) * BLOCK] = other[index * BLOCK : (index + 1) * BLOCK]
    return bytes(raw)


def release_writes(env, predicate):
    """Let the held B responses of the writes that match return."""
    for port in env.axi:
        for pending in port.b_pending:
            if pending.due >= HOLD and predicate(pending):
                pending.due = env.cycle


def b_cycles(env, addr):
    return [cycle for cycle, _, waddr in env.b_log if waddr == addr]


async def end_jobs(env, jobs):
    for job in jobs:
        env.job_end = job
        await ClockCycles(env.dut.clk_i, 1)


@cocotb.test()
async def read_on_bus_before_write(dut):
    """A read already on AR when a write of its block is issued may be accepted before the B."""
    env = await start(dut, 40, PF_OFF)
    env.knobs.write_latency = (300, 300)
    env.knobs.read_latency = (1, 4)
    store_seq = 1 % env.seqs
    old = Limb(env, 12, 0x200000)
    old.place(env)
    fresh = Limb(env, 12, old.addr)
    env.spad.place(3072, fresh.rows)

    # The first demand of every port waits on AR with ARREADY low
    stall_ar(env)
    env.spad.expect(0, len(old.rows))
    env.task_queues[0].append(load_task(old, 0, tag=1))
    await wait_until(env, lambda: len(ar_on_bus(env)) == env.ports, 2000, "reads on AR")
    on_bus = {addr for _, addr in ar_on_bus(env).values()}
    assert all(old.addr <= addr <= old.end for addr in on_bus), "AR of another block"

    # Another job slot writes the whole limb while those reads wait on AR
    env.task_queues[store_seq].append(store_task(fresh, 3072, old.addr, job=store_seq, tag=2))
    await wait_until(env, lambda: on_bus <= {e[2] for e in env.aw_log}, 20000,
                     "write addresses of the reads on AR")
    assert {addr for _, addr in ar_on_bus(env).values()} == on_bus, "AR changed while stalled"
    resume_ar(env)
    await wait_dones(env, 2, 50000)
    for done in env.dones:
        check_done(done, done.tag)

    # The reads on AR were accepted while their writes waited. Memory takes a
    # write at its B, so a block read before its B holds the old data.
    before_b = []
    for index in range(old.blocks):
        addr = old.addr + index * BLOCK
        accepted = [entry[0] for entry in reads_of(env, addr)]
        landed = [entry[0] for entry in env.r_done_log if entry[3] == addr]
        b_cycle = b_cycles(env, addr)[0]
        assert len(accepted) == 1 and len(landed) == 1, f"{len(accepted)} reads of {addr:#x}"
        assert landed[0] < b_cycle or accepted[0] > b_cycle, f"read of {addr:#x} spans its B"
        if landed[0] < b_cycle:
            before_b.append(index)
        if addr in on_bus:
            aw_cycle = next(e[0] for e in env.aw_log if e[2] == addr)
            assert aw_cycle < accepted[0] < b_cycle, f"read of {addr:#x} not accepted in its wait"
    expected = limb_from(env, 12, old.addr, mixed_raw(fresh.raw, old.raw, before_b))
    check_rows(env, expected, 0)
    await end_jobs(env, (0, store_seq))
    await wait_quiet(env)


async def two_writes_then_read(env, queued, tag):
    """A STORE and a status write of block X held at B, with a load of X queued or behind them.

    The load's reads either wait in the AR queues behind descriptor reads held
    on AR before the writes are issued, or meet the writes at lookup. The store's
    B responses come back first, and X must still wait for the status write."""
    dut = env.dut
    store_seq = 1 % env.seqs
    old = Limb(env, 12, 0x200000 + tag * 0x10000)
    old.place(env)
    fresh = Limb(env, 12, old.addr)
    env.spad.place(3072, fresh.rows)
    x = old.addr
    x_port = port_of(env, x)
    status = random.getrandbits(64)
    env.knobs.write_latency = (HOLD, HOLD)
    env.spad.expect(0, len(old.rows))
    count = len(env.dones)

    if queued:
        stall_ar(env)
        for port in range(env.ports):
            env.dfetch_queue.append((3, 0x300000 + port * BLOCK))
        await wait_until(env, lambda: len(ar_on_bus(env)) == env.ports, 2000, "descriptor reads")
        misses = watch_misses(env)
        env.task_queues[0].append(load_task(old, 0, tag=tag))
        await wait_until(env, lambda: any(blk == block(x) for _, blk in misses), 2000,
                         "demand of X")
        await ClockCycles(dut.clk_i, 10)
        head = dut.u_dut.g_port[x_port].u_rd
        assert int(head.ar_count.value) > 0, "no demand queued behind the descriptor read"

    # Two writes of X, a block of the STORE and a status write into its first line
    env.task_queues[store_seq].append(store_task(fresh, 3072, old.addr, job=store_seq,
                                                 tag=tag + 1))
    await wait_until(env, lambda: sum(1 for e in env.aw_log if e[3] > 1 and old.addr <= e[2]
                                      <= old.end) == old.blocks, 20000, "write addresses")
    env.swb_queue.append((2, x, status))
    await wait_until(env, lambda: any(e[2] == x and e[3] == 1 for e in env.aw_log), 2000,
                     "status write address")
    await ClockCycles(dut.clk_i, 20)
    assert len(env.axi[x_port].writes_of(block(x))) == 2, "X has not two writes outstanding"
    table = dut.u_dut.g_port[x_port].u_wr
    valid = int(table.wt_valid_q.value)
    slots = len(table.wt_valid_q)
    width = len(table.wt_blk_q) // slots
    blocks = int(table.wt_blk_q.value)
    entries = sum(1 for slot in range(slots)
                  if (valid >> slot) & 1 and field_of(blocks, slot, width) == block(x))
    assert entries == 2, f"{entries} write entries of X"

    if queued:
        resume_ar(env)
    else:
        env.task_queues[0].append(load_task(old, 0, tag=tag))
    await ClockCycles(dut.clk_i, 100)
    assert not reads_of(env, x), "read of X with two writes outstanding"

    # The store's B responses, then the status write's. With the reads queued,
    # the blocks of the other ports go meanwhile. At lookup, X holds its stream.
    def store_answered():
        release_writes(env, lambda pending: len(pending.beats) > 1)
        return any(d.tag == tag + 1 for d in env.dones)

    await wait_until(env, store_answered, 20000, "store")
    await ClockCycles(dut.clk_i, 150)
    assert not reads_of(env, x), "read of X before the status write's B"
    others = [x + index * BLOCK for index in range(old.blocks)
              if port_of(env, x + index * BLOCK) != x_port]
    if queued:
        assert all(reads_of(env, addr) for addr in others), "a block of another port not read"
    release_writes(env, lambda pending: pending.addr == x)
    await wait_dones(env, count + 2, 50000)
    for done in env.dones[count:]:
        check_done(done, done.tag)
    assert env.swb_rsps and env.swb_rsps[-1] == (2, 0), "status write not answered"
    last_b = max(b_cycles(env, x))
    assert len(b_cycles(env, x)) == 2, "X did not get two B responses"
    accepted = [entry[0] for entry in reads_of(env, x)]
    assert accepted and min(accepted) > last_b, f"read of X at {accepted}, last B at {last_b}"

    # The load sees the stored limb with the status in bytes 56 to 63 of X
    raw = bytearray(fresh.raw)
    raw[56:64] = status.to_bytes(8, "little")
    check_rows(env, limb_from(env, 12, old.addr, bytes(raw)), 0)
    env.knobs.write_latency = (1, 40)
    resume_ar(env)
    env.dfetch_rsps.clear()
    await end_jobs(env, (0, store_seq))
    await wait_quiet(env)


@cocotb.test()
async def read_waits_for_two_writes(dut):
    """Two writes of one block outstanding: a read of the block waits for both B responses."""
    env = await start(dut, 41, PF_OFF)
    await two_writes_then_read(env, queued=True, tag=10)
    await two_writes_then_read(env, queued=False, tag=20)


def job_slots(env, port, job):
    """Unclaimed slots of a job on a port that no drop has reached yet."""
    rd = env.dut.u_dut.g_port[port].u_rd
    live = int(rd.alloc_q.value) & ~int(rd.claimed_q.value) & ~int(rd.dropping_q.value)
    slots = len(rd.alloc_q)
    jobs = int(rd.job_q.value)
    width = len(rd.job_q) // slots
    return [slot for slot in range(slots)
            if (live >> slot) & 1 and field_of(jobs, slot, width) == job]


@cocotb.test()
async def job_end_beside_claim(dut):
    """A job end retires a job's prefetched slot in the cycle another stream claims a prefetch."""
    env = await start(dut, 42, PF_ADAPTIVE)
    ended = 0
    other = 1 % env.seqs
    assert other != ended, "the build has one job slot"

    # Job slot 0 leaves prefetched slots behind on its ports
    limbs = [Limb(env, 12, 0x100000 + i * 18 * BLOCK) for i in range(3)]
    for limb in limbs:
        limb.place(env)
    env.spad.expect(0, len(limbs[0].rows))
    env.task_queues[0].append(load_task(limbs[0], 0, job=ended, ctx=1, oper_end=limbs[2].end,
                                        tag=1))
    await wait_dones(env, 1)
    check_done(env.dones[0], 1)
    await ClockCycles(dut.clk_i, 400)
    left = {port: job_slots(env, port, ended) for port in range(env.ports)}
    assert any(left.values()), "no prefetched slot of the job is left"

    # Another context streams with prefetch. The job end is driven in the cycle
    # after lookup claims a prefetch on a port that holds a slot of the ended job,
    # so the claim is in allocate when the job end arrives.
    seen = []

    def end_at_claim(env):
        if seen:
            if len(seen) == 1:
                seen.append((env.cycle, int(env.dut.job_end_valid.value),
                             int(env.dut.pf_claim.value)))
            return
        for port in range(env.ports):
            if int(env.dut.u_dut.g_port[port].u_rd.lk_claim.value) and job_slots(env, port, ended):
                seen.append((env.cycle, port, job_slots(env, port, ended)))
                env.job_end = ended
                return

    long_limb = Limb(env, env.log_n_max, 0x400000)
    long_limb.place(env)
    env.spad.expect(1024, len(long_limb.rows))
    env.checks.append(end_at_claim)
    env.task_queues[other].append(load_task(long_limb, 1024, job=other, ctx=2,
                                            oper_end=long_limb.end + 40 * BLOCK, tag=2))
    await wait_until(env, lambda: len(seen) == 2, 20000, "a prefetch claim beside the job's slot")
    env.checks.remove(end_at_claim)
    (_, port, slots), (_, end_valid, claims) = seen
    assert end_valid == 1 and (claims >> port) & 1, "the job end missed the claim's allocate cycle"
    await ClockCycles(dut.clk_i, 2)
    assert not job_slots(env, port, ended), f"slots {slots} of the ended job not retired"

    await wait_dones(env, 2, 100000)
    check_done(env.dones[1], 2)
    check_rows(env, long_limb, 1024)
    await end_jobs(env, (other,))
    await wait_quiet(env)
