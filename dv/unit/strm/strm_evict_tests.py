"""A demand miss that evicts a landed prefetched slot, taken at once by its stream."""

import cocotb
from cocotb.triggers import ClockCycles

from strm_model import BLOCK
from strm_env import boosted_limit
from strm_slot_tests import HOLD, release
from strm_tests import (PF_ADAPTIVE, Limb, check_done, check_rows, load_task, start, wait_dones,
                        wait_until)

SLOTS = 32


def spare_slots(env, port):
    """Slots of a port that hold a landed prefetch nobody has claimed."""
    rd = env.dut.u_dut.g_port[port].u_rd
    alloc, claimed, landed = (int(rd.alloc_q.value), int(rd.claimed_q.value),
                              int(rd.landed_q.value))
    return bin(alloc & landed & ~claimed & ((1 << SLOTS) - 1)).count("1")


def port_of(env, addr):
    return (addr // BLOCK) % env.ports


def free_slots(env, port):
    rd = env.dut.u_dut.g_port[port].u_rd
    return SLOTS - bin(int(rd.alloc_q.value)).count("1")


@cocotb.test()
async def evict_landed_to_idle_stream(dut):
    """A load's first block misses on a port full of held claims and landed prefetches.

    Short loads of job 0 whose operand runs on leave landed prefetches behind,
    unclaimed. Another load of job 0 then claims slots whose bursts the memory
    holds, until a port has no free slot. A load of job 1 on another stream
    misses on that port with nothing ahead of it in its stream and the unpacker
    idle, so it takes the evicted slot as soon as the slot is reported landed.
    Its rows must hold the new block's data and never the evicted block's.
    """
    env = await start(dut, 31, PF_ADAPTIVE)
    held = Limb(env, 13, 0x1000000)
    # Leftovers needed on one port so that the held load's claims fill it
    target_spares = SLOTS - min(boosted_limit(env), held.blocks // env.ports)
    count = 0
    for index in range(40):
        limb = Limb(env, 12, 0x100000 + index * 0x20000)
        limb.place(env)
        env.spad.expect(256 * (index % 2), len(limb.rows))
        env.task_queues[0].append(load_task(limb, 256 * (index % 2), job=0, ctx=1,
                                            oper_end=limb.addr + 96 * BLOCK, tag=index))
        count += 1
        await wait_dones(env, count, 50000)
        check_done(env.dones[-1], index)
        check_rows(env, limb, 256 * (index % 2))
        await ClockCycles(dut.clk_i, 400)
        spares = [spare_slots(env, port) for port in range(env.ports)]
        dut._log.info("fill %d: landed unclaimed slots per port %s", index, spares)
        if max(spares) >= target_spares:
            break

    # A load whose bursts the memory holds claims slots until a port is full
    held.place(env)
    env.read_delay = lambda port, addr, beats: (
        HOLD if held.addr <= addr < held.addr + held.blocks * BLOCK else 0)
    env.spad.expect(512, len(held.rows))
    env.task_queues[0].append(load_task(held, 512, job=0, ctx=1, tag=98))
    count += 1
    full = None
    for _ in range(4000):
        await ClockCycles(dut.clk_i, 1)
        full = next((port for port in range(env.ports)
                     if free_slots(env, port) == 0 and spare_slots(env, port) > 0), None)
        if full is not None:
            break
    dut._log.info("free slots per port %s, landed unclaimed %s",
                  [free_slots(env, port) for port in range(env.ports)],
                  [spare_slots(env, port) for port in range(env.ports)])
    assert full is not None, "no port ran out of free slots"

    # A limb of another job whose first block goes to the full port
    evictions = env.evictions
    target = Limb(env, 12, 0x1800000 + full * BLOCK)
    assert port_of(env, target.addr) == full
    target.place(env)
    seq = 1 if env.seqs > 1 else 0
    env.spad.expect(1024, len(target.rows))
    env.task_queues[seq].append(load_task(target, 1024, job=1, ctx=2, tag=99))
    count += 1
    await wait_until(env, lambda: any(done.tag == 99 for done in env.dones), 50000,
                     "the evicting load")
    assert env.evictions > evictions, "the load's first block evicted no slot"
    check_rows(env, target, 1024)

    env.read_delay = None
    release(env)
    await wait_dones(env, count, 50000)
    for done in env.dones:
        check_done(done, done.tag)
    check_rows(env, held, 512)
    for job in range(2):
        env.job_end = job
        await ClockCycles(dut.clk_i, 1)
