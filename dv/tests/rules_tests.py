"""Top-level tests of Interface specification rules that no other test checks at the ports."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from agt_env import AxiProfile
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import bconv_table, random_limbs, rescale_table, slot_writes
from agt_model.memory import limb_bytes
from top_tests import params_for, ready_slot, region, ring_base, rng_for, start

TIMEOUT_US = 20000
JOB_CYCLES = 60000
QUIET_CYCLES = 2000
APB_TIMEOUT = 2000

# Fewest wait states of a register access
MIN_WAIT_STATES = 2

# Descriptors a context may fetch ahead of the job it runs
FETCH_AHEAD = 2

GARBAGE = (0xFFFF_FFFF_FFFF_FFFF, 0x0001_2345_6789_ABC1, 1 << 48, 0x3F)


# Register access at the pins

async def apb(env, address, data=None, strb=0xF, prot=0):
    """One APB access driven by hand, outside the register model.

    Returns PSLVERR, PRDATA and the number of access cycles with PREADY low.
    """
    dut = env.dut
    await RisingEdge(dut.clk_i)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(data is not None)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = data or 0
    dut.apb_pstrb.value = strb
    dut.apb_pprot.value = prot
    await RisingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    waits = 0
    while True:
        await FallingEdge(dut.clk_i)
        if str(dut.apb_pready.value) == "1":
            break
        waits += 1
        if waits > APB_TIMEOUT:
            raise TimeoutError(f"APB access 0x{address:04x} got no PREADY")
    pslverr = int(dut.apb_pslverr.value)
    prdata = int(dut.apb_prdata.value)
    await RisingEdge(dut.clk_i)
    for signal in (dut.apb_psel, dut.apb_penable, dut.apb_pwrite, dut.apb_paddr, dut.apb_pwdata,
                   dut.apb_pstrb, dut.apb_pprot):
        signal.value = 0
    return pslverr, prdata, waits


async def checked(env, address, data=None, strb=0xF, prot=0):
    """An access by hand, compared with the register model, wait states included."""
    pslverr, prdata, waits = await apb(env, address, data, strb, prot)
    label = (f"{'write' if data is not None else 'read'} 0x{address:04x} strb 0x{strb:x} "
             f"prot {prot}")
    if waits < MIN_WAIT_STATES:
        env.error(f"{label}: {waits} wait states")
    if data is not None:
        expected = env.model.apb_write(address, data, strb)
        if pslverr != int(expected):
            env.error(f"{label} = 0x{data:08x}: PSLVERR expected {int(expected)} seen {pslverr}")
        return prdata
    expected, expected_err = env.model.apb_read(address)
    if pslverr != int(expected_err) or expected is not None and prdata != expected:
        shown = "undefined" if expected is None else f"0x{expected:08x}"
        env.error(f"{label}: expected {shown} err {int(expected_err)} seen 0x{prdata:08x} "
                  f"err {pslverr}")
    return prdata


# Requests at the memory

class Requests:
    """Every AR and AW the memory accepts, with its cycle and length."""

    def __init__(self, env):
        self.env = env
        self.seen = []
        env.request_watchers.append(self._seen)

    def _seen(self, kind, port, address, size):
        self.seen.append((self.env.cycle, kind, address, size))

    def since(self, cycle):
        return [request for request in self.seen if request[0] >= cycle]


def inside(address, size, ranges):
    return any(start <= address and address + size <= end for start, end in ranges)


def ring_range(ctx, log2):
    return (ring_base(ctx), ring_base(ctx) + (64 << log2))


def ranges_of(descriptor, params, kind):
    return [(start, start + length)
            for start, length in b.operand_ranges(descriptor, params)[kind]]


def check_requests(env, requests, reads, writes, label):
    """Every AR must lie inside reads and every AW inside writes."""
    stray = [(cycle, kind, address, size) for cycle, kind, address, size in requests
             if not inside(address, size, reads if kind == "ar" else writes)]
    for cycle, kind, address, size in stray[:4]:
        env.error(f"{label}: {kind} of {size} bytes at 0x{address:x} (cycle {cycle}) lies "
                  f"outside the operands")
    return not stray


async def wait_model_idle(env, label):
    if not await env.wait_idle(JOB_CYCLES):
        raise AssertionError(f"{label}: jobs did not end")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def apb_rules(dut):
    """Wait states, PPROT, read strobes, unaligned addresses, field bits and W1C masks.

    Then accesses placed in the synchronizer window after a reset and just after it.
    """
    env = await start(dut, 31, AxiProfile())
    build = env.build
    ctx = build.contexts - 1
    slot, other = 13, 14
    env.contexts_used.add(ctx)
    env.slots_used.update({slot, other})

    # PPROT and PSTRB are ignored on reads
    for prot in range(8):
        for strb in (0x0, 0x5, 0xF):
            for address in (b.REG_ID, b.REG_BUILD0, b.REG_PF_MODE, b.ctx_reg(ctx, b.CTX_STATUS),
                            b.slot_reg(slot, b.SLOT_COMMIT)):
                await checked(env, address, strb=strb, prot=prot)

    # PPROT is ignored on writes
    for prot, value in zip(range(8), (1, 0, 2, 1, 0, 2, 1, 2)):
        await checked(env, b.REG_PF_MODE, value, prot=prot)
        await checked(env, b.ctx_reg(ctx, b.CTX_BIND), prot + 3, prot=prot)
        await checked(env, b.REG_PF_MODE)
        await checked(env, b.ctx_reg(ctx, b.CTX_BIND))

    # Any strobe but all ones refuses a write
    for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
        await checked(env, b.REG_PF_MODE, 0, strb=strb)
        await checked(env, b.ctx_reg(ctx, b.CTX_BIND), 9, strb=strb)
        await checked(env, b.slot_reg(slot, b.SLOT_LOG_N), 12, strb=strb)
    for address in (b.REG_PF_MODE, b.ctx_reg(ctx, b.CTX_BIND), b.slot_reg(slot, b.SLOT_LOG_N)):
        await checked(env, address)

    # An address that is not word aligned is unmapped
    unaligned = [b.REG_PF_MODE + 1, b.REG_PF_MODE + 2, b.REG_PF_MODE + 3, b.REG_ID + 2,
                 b.ctx_reg(ctx, b.CTX_BIND) + 2, b.ctx_reg(ctx, b.CTX_IRQ_ENABLE) + 1,
                 b.slot_reg(slot, b.SLOT_LOG_N) + 2, b.slot_reg(slot, b.SLOT_PLAIN_T_LO) + 3]
    for address in unaligned:
        await checked(env, address)
        await checked(env, address, 0xFFFF_FFFF)
    for address in (b.REG_PF_MODE, b.ctx_reg(ctx, b.CTX_BIND), b.ctx_reg(ctx, b.CTX_IRQ_ENABLE),
                    b.slot_reg(slot, b.SLOT_LOG_N), b.slot_reg(slot, b.SLOT_PLAIN_T_LO)):
        await checked(env, address)

    # Range checks look at the field bits only
    field_writes = [
        (b.REG_PF_MODE, 0xFFFF_FFF1), (b.REG_PF_MODE, 0xFFFF_FFF7), (b.REG_PF_MODE, 0x0000_0004),
        (b.REG_GLOBAL_IRQ_ENABLE, 0xFFFF_FFF8), (b.REG_GLOBAL_IRQ_ENABLE, 0xFFFF_FFFD),
        (b.ctx_reg(ctx, b.CTX_RING_LOG2), 0xFFFF_FFF3), (b.ctx_reg(ctx, b.CTX_RING_LOG2), 0x10),
        (b.ctx_reg(ctx, b.CTX_RING_LOG2), 0xFFFF_FFFD), (b.ctx_reg(ctx, b.CTX_RING_LOG2), 0xC),
        (b.ctx_reg(ctx, b.CTX_RING_BASE_LO), 0x1234_567F),
        (b.ctx_reg(ctx, b.CTX_RING_BASE_HI), 0xFFFF_ABCD),
        (b.ctx_reg(ctx, b.CTX_BIND), 0xFFFF_FFF5), (b.ctx_reg(ctx, b.CTX_IRQ_ENABLE), 0xFFFF_FFFA),
        (b.slot_reg(slot, b.SLOT_LOG_N), 0xFFFF_FFEC), (b.slot_reg(slot, b.SLOT_LOG_N), 0x2D),
        (b.slot_reg(slot, b.SLOT_LOG_N), 0xFFFF_FFE0 | build.log_n_max + 1),
        (b.slot_reg(slot, b.SLOT_LIMBS), 0xFFFF_0000 | 2 << 8 | 3),
        (b.slot_reg(slot, b.SLOT_WIN_INDEX), 0xFFFF_F880 | build.limbs_max - 1),
        (b.slot_reg(slot, b.SLOT_WIN_INDEX), 0x0000_0080 | 5 << 8),
    ]
    for address, value in field_writes:
        await checked(env, address, value)
        await checked(env, address)

    # Constants keep their field width, and only WIN_DATA_HI stores
    for field_index in range(len(b.FIELDS)):
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_INDEX), 1 | field_index << 8)
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_LO), 0xFFFF_FFFF)
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_HI), 0xFFFF_FFFF)
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_LO), 0x1234_5678)
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_LO))
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_HI))
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_HI), 0x2)
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_LO))
        await checked(env, b.slot_reg(slot, b.SLOT_WIN_DATA_HI))

    # PLAIN_T halves are independent
    for address, value in ((b.SLOT_PLAIN_T_LO, 0x1111_1111), (b.SLOT_PLAIN_T_HI, 0x2222_2222),
                           (b.SLOT_PLAIN_T_LO, 0x3333_3333)):
        await checked(env, b.slot_reg(slot, address), value)
        await checked(env, b.slot_reg(slot, b.SLOT_PLAIN_T_LO))
        await checked(env, b.slot_reg(slot, b.SLOT_PLAIN_T_HI))

    # COMMIT without bit 0 requests nothing, then two idle slots commit
    await checked(env, b.slot_reg(slot, b.SLOT_LOG_N), 12)
    await checked(env, b.slot_reg(slot, b.SLOT_LIMBS), 1)
    await checked(env, b.slot_reg(slot, b.SLOT_COMMIT), 0xFFFF_FFFE)
    await ClockCycles(dut.clk_i, 400)
    await checked(env, b.slot_reg(slot, b.SLOT_COMMIT))
    await checked(env, b.slot_reg(slot, b.SLOT_EPOCH))
    await checked(env, b.REG_COMMIT_DONE)
    await checked(env, b.slot_reg(other, b.SLOT_LOG_N), 12)
    await checked(env, b.slot_reg(other, b.SLOT_LIMBS), 1)
    for target in (slot, other):
        await checked(env, b.slot_reg(target, b.SLOT_COMMIT), 1)
    await ClockCycles(dut.clk_i, 400)

    # Write-one-to-clear takes only the bits written as one
    for address, mask in ((b.REG_COMMIT_DONE, 0), (b.REG_COMMIT_DONE, 1 << slot),
                          (b.REG_GLOBAL_IRQ_STATUS, 0x6), (b.REG_COMMIT_DONE, 0xFFFF),
                          (b.REG_GLOBAL_IRQ_STATUS, 0x1)):
        await checked(env, address, mask)
        await checked(env, b.REG_COMMIT_DONE)
        await checked(env, b.REG_GLOBAL_IRQ_STATUS)
    for target in (slot, other):
        for offset in (b.SLOT_COMMIT, b.SLOT_EPOCH, b.SLOT_ACTIVE_LOG_N, b.SLOT_ACTIVE_LIMBS):
            await checked(env, b.slot_reg(target, offset))
    await env.check_registers()

    # Accesses set up in the synchronizer window and in the cycles after it
    for offset in range(4):
        reset = cocotb.start_soon(env.reset(cycles=8))
        await RisingEdge(dut.rst_ni)
        for _ in range(offset):
            await RisingEdge(dut.clk_i)
        await checked(env, b.REG_PF_MODE, 1)
        await reset
        await checked(env, b.REG_PF_MODE)
        await checked(env, b.REG_ID)
        for target in (slot, other):
            await checked(env, b.slot_reg(target, b.SLOT_COMMIT))
        await checked(env, b.ctx_reg(ctx, b.CTX_BIND))
    await env.finish()


def ntt_job(opcode, limbs, source, destination, unused=(0, 0, 0, 0)):
    return d.Descriptor(opcode=opcode, limbs=limbs,
                        addr=[source, unused[0], destination, unused[1], unused[2], unused[3]])


@cocotb.test(timeout_time=TIMEOUT_US * 4, timeout_unit="us")
async def ring_rules(dut):
    """Fetch order and window, one job at a time, one status write each, ENABLE, refetch.

    A context whose ENABLE is clear fetches nothing, a job running when ENABLE
    clears ends and the next waits, RING_BASE is refused while that job runs, a
    doorbell fault completes without PSLVERR, a descriptor fetched ahead of a
    fault is fetched again after CLEAR_FAULT, and a kill leaves the other
    IRQ_STATUS bits.
    """
    env = await start(dut, 32, AxiProfile(latency=(1, 80), stall=0.3, interleave=True))
    build = env.build
    rng = rng_for(env, 32)
    params = params_for(build, 12, 4)
    await ready_slot(env, 0, params)
    ctx, log2 = 2, 3
    env.contexts_used.add(ctx)
    env.order.logging = True
    env.order.track_beats = True
    requests = Requests(env)
    ring = ring_range(ctx, log2)
    step = limb_bytes(12)
    for index in range(16):
        env.place_limbs(region(index), random_limbs(rng, params, 4))

    # Doorbell of a disabled context
    await env.write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), ring_base(ctx) & 0xFFFF_FFFF)
    await env.write(b.ctx_reg(ctx, b.CTX_RING_BASE_HI), ring_base(ctx) >> 32)
    await env.write(b.ctx_reg(ctx, b.CTX_RING_LOG2), log2)
    await env.write(b.ctx_reg(ctx, b.CTX_IRQ_ENABLE), 0x7)
    mark = env.cycle
    await env.submit(ctx, [ntt_job(d.OP_NTT, 1, region(0), region(20))])
    await ClockCycles(dut.clk_i, QUIET_CYCLES)
    if requests.since(mark):
        env.error(f"disabled context made {len(requests.since(mark))} requests")
    await env.check_registers()
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
    await wait_model_idle(env, "first job")

    # Two rounds of six jobs around the ring of eight
    clean = []
    for round_index in range(2):
        jobs = [ntt_job(d.OP_NTT, 1, region(1 + job), region(21 + job + 6 * round_index))
                for job in range(6)]
        first = env.model.contexts[ctx].tail
        mark = env.cycle
        await env.submit(ctx, jobs)
        await wait_model_idle(env, "ring round")
        clean.append((mark, env.cycle, first, jobs))
    await env.check_registers()

    # ENABLE cleared while a job runs
    long_job = ntt_job(d.OP_NTT, 4, region(8), region(40))
    queued = [ntt_job(d.OP_NTT, 1, region(9 + job), region(41 + job)) for job in range(2)]
    await env.submit(ctx, [long_job] + queued)
    await env.wait_busy(ctx)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), 0)
    await env.write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), 0x4000)
    await env.write(b.ctx_reg(ctx, b.CTX_RING_LOG2), 4)
    while env.model.contexts[ctx].job is not None:
        await ClockCycles(dut.clk_i, 16)
    ended = env.cycle
    await ClockCycles(dut.clk_i, QUIET_CYCLES)
    queued_reads = [(start, start + step) for start in (region(9), region(10))]
    for cycle, kind, address, size in requests.since(ended):
        if kind == "ar" and inside(address, size, queued_reads):
            env.error(f"queued job read 0x{address:x} at cycle {cycle} with ENABLE clear")
    await env.check_registers()
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
    await wait_model_idle(env, "jobs after ENABLE")

    # A doorbell fault completes without PSLVERR and keeps TAIL, also one behind HEAD
    for ahead in (9, 0xFFFF):
        await env.write(b.ctx_reg(ctx, b.CTX_TAIL),
                        (env.model.contexts[ctx].head + ahead) & 0xFFFF)
        await ClockCycles(dut.clk_i, 8)
        await env.check_registers()
        await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)

    # Descriptors fetched ahead of a fault are fetched again after CLEAR_FAULT
    bad = ntt_job(d.OP_NTT, 1, region(12), region(50))
    bad.flags = 1
    behind = [ntt_job(d.OP_NTT, 1, region(13 + job), region(51 + job)) for job in range(2)]
    head = env.model.contexts[ctx].tail
    submitted = env.cycle
    await env.submit(ctx, [ntt_job(d.OP_NTT, 4, region(11), region(49)), bad] + behind)
    await wait_model_idle(env, "fault")
    await ClockCycles(dut.clk_i, 200)
    await env.check_registers()
    entry = env.model.contexts[ctx].entry_address(head + 2)
    ahead = [request for request in requests.since(submitted)
             if request[1] == "ar" and request[2] == entry]
    env.log.info("entry behind the fault fetched %d times before CLEAR_FAULT", len(ahead))
    cleared = env.cycle
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    await wait_model_idle(env, "jobs after CLEAR_FAULT")
    if not any(request[1] == "ar" and request[2] == entry for request in requests.since(cleared)):
        env.error("the descriptor behind the fault was not fetched again after CLEAR_FAULT")

    # A kill sets KILLED and leaves DONE and FAULT as they are
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_KILL)
    await ClockCycles(dut.clk_i, 20)
    await env.check_registers()

    # Fetches: 64 bytes, in order, one at a time, at most two ahead of the running job
    fetches = [read for read in env.order.ar_log if inside(read["range"][0], 64, [ring])]
    for read in fetches:
        if read["range"][1] - read["range"][0] != 64:
            env.error(f"descriptor fetch at 0x{read['range'][0]:x} of "
                      f"{read['range'][1] - read['range'][0]} bytes")
    for earlier, later in zip(fetches, fetches[1:]):
        if earlier["last"] is None or later["presented"] <= earlier["last"]:
            env.error(f"fetch of 0x{later['range'][0]:x} at cycle {later['presented']} while "
                      f"the fetch of 0x{earlier['range'][0]:x} was unanswered")
    status_writes = [write for write in env.order.aw_log if inside(write["range"][0], 64, [ring])]
    for write in status_writes:
        if write["range"][1] - write["range"][0] != 64:
            env.error(f"status write at 0x{write['range'][0]:x} of "
                      f"{write['range'][1] - write['range'][0]} bytes")
    if len(status_writes) != len(env.ends):
        env.error(f"{len(status_writes)} status writes for {len(env.ends)} ended jobs")
    for mark, done, first, jobs in clean:
        check_clean_round(env, mark, done, first, jobs, fetches, status_writes, ctx, step)
    await env.finish()


def check_clean_round(env, mark, done, first, jobs, fetches, status_writes, ctx, step):
    """Fetch window, order and one job at a time over a round with no fault."""
    context = env.model.contexts[ctx]
    fetch_at = []
    for number in range(len(jobs)):
        entry = context.entry_address(first + number)
        seen = [read["presented"] for read in fetches
                if read["range"][0] == entry and mark <= read["presented"] <= done]
        fetch_at.append(seen[0] if seen else None)
    if None in fetch_at:
        env.error(f"round from cycle {mark}: descriptors fetched {fetch_at}")
        return
    if fetch_at != sorted(fetch_at):
        env.error(f"round from cycle {mark}: descriptors fetched out of order {fetch_at}")
    ends = []
    statuses = []
    for number, job in enumerate(jobs):
        destination = (job.addr[2], job.addr[2] + step)
        data_b = [write["b"] for write in env.order.aw_log
                  if write["b"] is not None and inside(write["range"][0], 1, [destination])]
        ends.append(max(data_b) if data_b else None)
        entry = context.entry_address(first + number)
        status = [write["presented"] for write in status_writes
                  if write["range"][0] == entry and mark <= write["presented"] <= done]
        statuses.append(status)
    for number, job in enumerate(jobs):
        if len(statuses[number]) != 1:
            env.error(f"job {number} of the round from cycle {mark}: "
                      f"{len(statuses[number])} status writes")
            continue
        if number + FETCH_AHEAD + 1 < len(jobs):
            later = fetch_at[number + FETCH_AHEAD + 1]
            if ends[number] is None or later < ends[number]:
                env.error(f"round from cycle {mark}: descriptor {number + FETCH_AHEAD + 1} "
                          f"fetched at {later} before job {number} ended at {ends[number]}")
        if number + 1 < len(jobs):
            source = (jobs[number + 1].addr[0], jobs[number + 1].addr[0] + step)
            reads = [read["presented"] for read in env.order.ar_log
                     if inside(read["range"][0], 1, [source]) and mark <= read["presented"]]
            if reads and min(reads) <= statuses[number][0]:
                env.error(f"round from cycle {mark}: job {number + 1} read its source at "
                          f"{min(reads)} before job {number}'s status write at "
                          f"{statuses[number][0]}")


def failing_jobs(params):
    """Jobs that fail a check, with the slot each runs on. The model gives each its cause."""
    galois_limit = 2 << params.log_n
    jobs = [
        ("opcode zero", d.Descriptor(opcode=0x00, limbs=1, addr=[region(0), 0, region(30), 0, 0,
                                                                 0])),
        ("opcode 0x0C", d.Descriptor(opcode=0x0C, limbs=1, addr=[region(0), 0, region(30), 0, 0,
                                                                 0])),
        ("opcode 0xFF", d.Descriptor(opcode=0xFF, limbs=1, addr=[region(0), 0, region(30), 0, 0,
                                                                 0])),
        ("NTT limbs over", ntt_job(d.OP_NTT, 6, region(0), region(30))),
        ("INTT reserved flag", d.Descriptor(opcode=d.OP_INTT, limbs=1, flags=0x80,
                                            addr=[region(0), 0, region(30), 0, 0, 0])),
        ("ADD alpha", d.Descriptor(opcode=d.OP_ADD, limbs=1, alpha=1,
                                   addr=[region(0), region(1), region(30), 0, 0, 0])),
        ("MUL galois", d.Descriptor(opcode=d.OP_MUL, limbs=1, galois=1,
                                    addr=[region(0), region(1), region(30), 0, 0, 0])),
        ("AUTOMORPHISM g = 2N + 1", d.Descriptor(opcode=d.OP_AUTOMORPHISM, limbs=1,
                                                 galois=galois_limit + 1,
                                                 addr=[region(0), 0, region(30), 0, 0, 0])),
        ("AUTOMORPHISM alpha", d.Descriptor(opcode=d.OP_AUTOMORPHISM, limbs=1, galois=5, alpha=1,
                                            addr=[region(0), 0, region(30), 0, 0, 0])),
        ("RESCALE limbs over Q", d.Descriptor(opcode=d.OP_RESCALE, limbs=4,
                                              addr=[region(0), region(2), region(30), 0, 0, 0])),
        ("MODSWITCH galois", d.Descriptor(opcode=d.OP_MODSWITCH, limbs=3, galois=1,
                                          addr=[region(0), region(2), region(30), 0, 0, 0])),
        ("BCONV galois high", d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2,
                                           galois=d.bconv_galois(0, 3) | 1 << 16,
                                           addr=[region(0), region(4), region(30), 0, 0, 0])),
        ("BCONV ranges meet", d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2,
                                           galois=d.bconv_galois(0, 1),
                                           addr=[region(0), region(4), region(30), 0, 0, 0])),
        ("BCONV destination on source", d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2,
                                                     galois=d.bconv_galois(0, 3),
                                                     addr=[region(0), region(4), region(0) + 1024,
                                                           0, 0, 0])),
        ("BCONV destination on table", d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2,
                                                    galois=d.bconv_galois(0, 3),
                                                    addr=[region(0), region(4), region(4), 0, 0,
                                                          0])),
        ("ADD ADDR1 unaligned", d.Descriptor(opcode=d.OP_ADD, limbs=1,
                                             addr=[region(0), region(1) + 0x200, region(30), 0, 0,
                                                   0])),
        ("RESCALE ADDR1 high", d.Descriptor(opcode=d.OP_RESCALE, limbs=3,
                                            addr=[region(0), region(2) | 1 << 48, region(30), 0,
                                                  0, 0])),
        ("AUTOMORPHISM ADDR2 unaligned", d.Descriptor(opcode=d.OP_AUTOMORPHISM, limbs=1,
                                                      galois=5,
                                                      addr=[region(0), 0, region(30) + 0x40, 0, 0,
                                                            0])),
        ("BCONV ADDR0 unaligned", d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2,
                                               galois=d.bconv_galois(0, 3),
                                               addr=[region(0) + 0x10, region(4), region(30), 0,
                                                     0, 0])),
    ]
    cases = [(name, 0, job) for name, job in jobs]
    cases.insert(1, ("opcode zero", 9, jobs[0][1]))
    cases.insert(2, ("slot never committed", 9, ntt_job(d.OP_NTT, 1, region(0), region(30))))
    return cases


@cocotb.test(timeout_time=TIMEOUT_US * 4, timeout_unit="us")
async def check_rules(dut):
    """Failed checks move no data, unused addresses are ignored, reads stay in operands.

    Every job that fails its checks, on a never-committed slot or by cause
    OPCODE, FIELD or ALIGN, must make no request but its status write. Good
    jobs of every opcode but KEYSWITCH carry unaligned and out-of-range values
    in the addresses they do not use and ignored table values that are not
    zero, and must end exact. In PF_MODE 2 and 1 every read must lie inside
    one of the job's operands or the ring, and every write inside its
    destination or the ring.
    """
    env = await start(dut, 33)
    build = env.build
    rng = rng_for(env, 33)
    params = params_for(build, 12, 3, 2)
    await ready_slot(env, 0, params)
    ctx, partner = 3, 4
    log2 = 5
    await env.setup_ring(ctx, ring_base(ctx), log2=log2, bind=0)
    await env.setup_ring(partner, ring_base(partner), log2=log2, bind=0)
    rings = [ring_range(ctx, log2), ring_range(partner, log2)]
    requests = Requests(env)

    # Operands and tables, with values that the jobs must ignore filled in
    for index in (0, 1, 3, 5, 6, 7):
        env.place_limbs(region(index), random_limbs(rng, params, 5))
    table = rescale_table(params, 3)
    modswitch = rescale_table(params, 3, modswitch=True)
    conversion = bconv_table(params, 0, 2, 3, 2)
    for values, listed in ((table, (2, 3, 3)), (modswitch, (2, 3, 3))):
        noise = rng.integers(0, 1 << 36, values.shape, dtype=np.uint64)
        mask = np.ones(values.shape[1], dtype=bool)
        for record, count in enumerate(listed):
            mask[64 * record:64 * record + count] = False
        values[:, mask] = noise[:, mask]
    flat = conversion.reshape(-1)
    noise = rng.integers(0, 1 << 36, flat.shape, dtype=np.uint64)
    mask = np.ones(flat.shape, dtype=bool)
    for record in range(3):
        mask[64 * record:64 * record + 2] = False
    flat[mask] = noise[mask]
    env.place_limbs(region(2), table)
    env.place_limbs(region(8), modswitch)
    env.place_limbs(region(4), conversion)

    # Failed checks, each alone
    for name, bind, job in failing_jobs(params):
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), bind)
        mark = env.cycle
        await env.submit(ctx, [job])
        await wait_model_idle(env, name)
        if env.ends[-1][1].status & 0xFF != d.CODE_FAULT:
            env.error(f"{name}: the model gives no fault, so the case is wrong")
        check_requests(env, requests.since(mark), rings, rings, f"{name} (slot {bind})")
        await env.check_registers(contexts=[ctx], slots=[0])
        await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), 0x7)
        await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    await env.write(b.ctx_reg(ctx, b.CTX_BIND), 0)

    # Good jobs with garbage in the addresses they do not use
    def good_jobs(base):
        return [
            (ctx, ntt_job(d.OP_NTT, 3, region(0), region(base), GARBAGE)),
            (ctx, ntt_job(d.OP_INTT, 2, region(base), region(base), GARBAGE)),
            (partner, d.Descriptor(opcode=d.OP_ADD, limbs=3,
                                   addr=[region(0), region(1), region(base + 1), *GARBAGE[1:]])),
            (partner, d.Descriptor(opcode=d.OP_MAC, limbs=2,
                                   addr=[region(5), region(1), region(base + 2), *GARBAGE[1:]])),
            (ctx, d.Descriptor(opcode=d.OP_AUTOMORPHISM, limbs=2, galois=5, flags=d.FLAG_EVAL,
                               addr=[region(3), GARBAGE[0], region(base + 3), *GARBAGE[1:]])),
            (partner, d.Descriptor(opcode=d.OP_RESCALE, limbs=3,
                                   addr=[region(6), region(2), region(base + 4), *GARBAGE[1:]])),
            (ctx, d.Descriptor(opcode=d.OP_MODSWITCH, limbs=3, flags=d.FLAG_EVAL,
                               addr=[region(7), region(8), region(base + 5), *GARBAGE[1:]])),
            (partner, d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2,
                                   galois=d.bconv_galois(0, 3),
                                   addr=[region(3), region(4), region(base + 6), *GARBAGE[1:]])),
        ]

    for mode, base in ((2, 40), (1, 50)):
        await env.write(b.REG_PF_MODE, mode)
        jobs = good_jobs(base)
        for index in range(7):
            env.place_limbs(region(base + index), random_limbs(rng, params, 3))
        reads, writes = list(rings), list(rings)
        for _, job in jobs:
            reads += ranges_of(job, params, "read")
            writes += ranges_of(job, params, "write")
        mark = env.cycle
        for owner in (ctx, partner):
            await env.submit(owner, [job for who, job in jobs if who == owner])
        await wait_model_idle(env, f"PF_MODE {mode}")
        for end in env.ends[-len(jobs):]:
            if end[2] is None or end[2] & 0xFF != d.CODE_DONE:
                env.error(f"PF_MODE {mode}: context {end[0]} entry {end[1].entry} did not end "
                          f"done")
        check_requests(env, requests.since(mark), reads, writes, f"PF_MODE {mode}")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def bconv_record_zero(dut):
    """Record 0 of a BCONV table is not checked, so values at their modulus fault nothing.

    The job must end done, with its destination undefined, and the next job
    must be exact.
    """
    env = await start(dut, 37)
    build = env.build
    rng = rng_for(env, 37)
    params = params_for(build, 12, 3, 2)
    await ready_slot(env, 0, params)
    ctx = 4
    await env.setup_ring(ctx, ring_base(ctx), bind=0)
    env.place_limbs(region(0), random_limbs(rng, params, 2))
    good = bconv_table(params, 0, 2, 3, 2)
    env.place_limbs(region(1), good)
    for index, value in enumerate((params.consts[1]["q"], (1 << 36) - 1)):
        table = good.copy()
        table.reshape(-1)[index] = value
        env.place_limbs(region(2 + index), table)
        destination = region(10 + index)
        env.model.ignore.append((destination, destination + 2 * limb_bytes(params.log_n)))
        job = d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2, galois=d.bconv_galois(0, 3),
                           addr=[region(0), region(2 + index), destination, 0, 0, 0])
        exact = d.Descriptor(opcode=d.OP_BCONV, limbs=2, alpha=2, galois=d.bconv_galois(0, 3),
                             addr=[region(0), region(1), region(20 + index), 0, 0, 0])
        await env.submit(ctx, [job, exact])
        await wait_model_idle(env, f"record 0 value {index}")
        if any(end[2] is None or end[2] & 0xFF != d.CODE_DONE for end in env.ends[-2:]):
            env.error(f"record 0 value {index} at or above its modulus: a job did not end done")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US * 2, timeout_unit="us")
async def intt_n_inv(dut):
    """INTT inverts NTT exactly whatever the slot's N_INV holds, and both run in place."""
    env = await start(dut, 34)
    build = env.build
    rng = rng_for(env, 34)
    await env.setup_ring(5, ring_base(5), log2=4, bind=0)
    for slot, log_n in enumerate((12, 13)):
        params = params_for(build, log_n, 2, skip=slot).copy()
        for limb, value in enumerate((0, 0xF_FFFF_FFFF)):
            params.consts[limb]["n_inv"] = value
        await ready_slot(env, slot, params)
        base = 10 * slot
        source = random_limbs(rng, params, 2)
        env.place_limbs(region(base), source)
        env.place_limbs(region(base + 3), random_limbs(rng, params, 2))
        env.place_limbs(region(base + 4), source)
        await env.write(b.ctx_reg(5, b.CTX_BIND), slot)
        await env.submit(5, [ntt_job(d.OP_NTT, 2, region(base), region(base + 1)),
                             ntt_job(d.OP_INTT, 2, region(base + 1), region(base + 2)),
                             ntt_job(d.OP_INTT, 2, region(base + 3), region(base + 3)),
                             ntt_job(d.OP_NTT, 2, region(base + 4), region(base + 4))])
        await wait_model_idle(env, f"N = 2^{log_n}")
        back = env.memory.read_limbs(region(base + 2), log_n, 2)
        if not np.array_equal(back, source):
            env.error(f"N = 2^{log_n}: INTT of NTT differs from the source")
    await env.finish()


async def irq_rise(env, budget):
    """The cycle of the first edge at which global_irq_o is sampled high."""
    for _ in range(budget):
        await RisingEdge(env.dut.clk_i)
        if str(env.dut.global_irq_o.value) == "1":
            return env.cycle
    return None


async def timed_commit(env, slot, bound, label):
    """COMMIT of a slot with no holding job, timed from the write to global_irq_o."""
    start_cycle = env.cycle + 4
    complete, pslverr = await env.write_at(b.slot_reg(slot, b.SLOT_COMMIT), 1, start_cycle)
    env.model.apb_write(b.slot_reg(slot, b.SLOT_COMMIT), 1)
    if pslverr:
        env.error(f"{label}: COMMIT answered with PSLVERR")
    risen = await irq_rise(env, bound + 100)
    taken = None if risen is None else risen - complete
    env.log.info("%s: commit seen %s cycles after the COMMIT write, bound %d", label, taken, bound)
    if taken is None or taken > bound:
        env.error(f"{label}: commit seen {taken} cycles after the COMMIT write, bound {bound}")
    await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_COMMIT)


@cocotb.test(timeout_time=TIMEOUT_US * 4, timeout_unit="us")
async def commit_rules(dut):
    """First and idle commits against N/32 + 200, and the slot registers while pending."""
    env = await start(dut, 35, AxiProfile.fixed(200))
    build = env.build
    rng = rng_for(env, 35)
    slot = 11
    large = params_for(build, build.log_n_max, 2)
    small = params_for(build, 12, 2, skip=2)
    env.slots_used.add(slot)
    await env.write(b.REG_GLOBAL_IRQ_ENABLE, b.GLOBAL_IRQ_COMMIT)

    # First commit: N of the new set, timed from the COMMIT write
    for address, data in slot_writes(slot, large):
        await env.write(address, data)
    await timed_commit(env, slot, (1 << build.log_n_max) // 32 + 200, "first commit")

    # A job holds the slot while a 2^12 set is committed
    ctx = 6
    await env.setup_ring(ctx, ring_base(ctx), bind=slot)
    env.place_limbs(region(0), random_limbs(rng, large, 2))
    await env.submit(ctx, [ntt_job(d.OP_NTT, 2, region(0), region(1))])
    await env.wait_busy(ctx)
    for address, data in slot_writes(slot, small):
        await env.write(address, data)
    await env.write(b.slot_reg(slot, b.SLOT_COMMIT), 1)
    if not env.model.slots[slot].pending:
        env.error("the model's commit is not pending, the holding job ended too soon")

    # While pending: window selection and reads pass, shadow writes are refused
    await env.read(b.slot_reg(slot, b.SLOT_COMMIT))
    await env.read(b.slot_reg(slot, b.SLOT_REFCOUNT))
    for index in (1 | 2 << 8, 0 | 4 << 8):
        await env.write(b.slot_reg(slot, b.SLOT_WIN_INDEX), index)
        await env.read(b.slot_reg(slot, b.SLOT_WIN_INDEX))
        await env.read(b.slot_reg(slot, b.SLOT_WIN_DATA_LO))
        await env.read(b.slot_reg(slot, b.SLOT_WIN_DATA_HI))
    for offset, value in ((b.SLOT_LOG_N, 13), (b.SLOT_LIMBS, 1), (b.SLOT_PLAIN_T_LO, 7),
                          (b.SLOT_PLAIN_T_HI, 7), (b.SLOT_WIN_DATA_LO, 0x5A5A_5A5A),
                          (b.SLOT_WIN_DATA_HI, 0x5)):
        await env.write(b.slot_reg(slot, offset), value)
    await env.write(b.slot_reg(slot, b.SLOT_COMMIT), 1)
    for offset in range(b.SLOT_LOG_N, b.SLOT_ACTIVE_LIMBS + 4, 4):
        await env.read(b.slot_reg(slot, offset))
    await wait_model_idle(env, "holding job")
    await ClockCycles(env.dut.clk_i, 400)
    await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_COMMIT)

    # The refused WIN_DATA_LO staged nothing, so the staged half is the one before
    await env.write(b.slot_reg(slot, b.SLOT_WIN_DATA_HI), 0x3)
    await env.read(b.slot_reg(slot, b.SLOT_WIN_DATA_LO))
    await env.read(b.slot_reg(slot, b.SLOT_WIN_DATA_HI))
    await env.write(b.slot_reg(slot, b.SLOT_WIN_DATA_LO),
                    large.consts[0]["n_inv"] & b.WORD_MASK)
    await env.write(b.slot_reg(slot, b.SLOT_WIN_DATA_HI), large.consts[0]["n_inv"] >> 32)
    for offset in range(b.SLOT_LOG_N, b.SLOT_ACTIVE_LIMBS + 4, 4):
        await env.read(b.slot_reg(slot, offset))

    # Idle commit back to the large set: N is the smaller of the two
    await timed_commit(env, slot, (1 << 12) // 32 + 200, "idle commit")
    await env.submit(ctx, [ntt_job(d.OP_INTT, 2, region(1), region(2))])
    await wait_model_idle(env, "job on the recommitted set")
    await env.finish()


# Offsets of a meeting write's PREADY edge from the status B, and the lead
# before the release at which the write is set up
MEET_OFFSETS = range(-3, 7)
RELEASE_LEAD = 60


async def held_status_b(env, ports, ctx, hold, offset, address, data, lead):
    """Releases a held status B and places one raw APB write around it.

    Returns the write's PREADY edge counted from the B handshake.
    """
    while not hold.taken:
        await ClockCycles(env.dut.clk_i, 1)
    release = env.cycle + RELEASE_LEAD
    hold.release(release)
    complete, pslverr = await env.write_at(address, data, release + 1 + offset - lead)
    if pslverr:
        env.error(f"write 0x{address:04x} = 0x{data:x} answered with PSLVERR")
    await ClockCycles(env.dut.clk_i, 40)
    edges = [cycle for cycle, _, _ in ports.b if cycle >= release]
    if not edges:
        raise AssertionError("no B handshake after the release")
    return complete - edges[0], edges[0]


@cocotb.test(timeout_time=TIMEOUT_US * 2, timeout_unit="us")
async def same_cycle_writes(dut):
    """IRQ_STATUS write-one-to-clear and CTRL.ENABLE writes around the events they meet.

    A job's status B is held and released at a known cycle, and one write is
    placed at each edge from 3 before to 6 after the B. A write of one to
    IRQ_STATUS.DONE must never lose the event: DONE reads set afterwards, or
    ctx_irq_o was seen high between the B and the read. The same holds for
    KILLED at the end of a kill. A CTRL write of ENABLE meeting the end of a
    kill must leave ENABLE clear exactly where a write-one-to-clear at the same
    offset leaves KILLED set, because both registers change at the edge that
    the Register timing table gives the same figure.
    """
    from agt_env import Hold
    from timing_tests import Ports

    env = await start(dut, 36, AxiProfile())
    ports = Ports(env)
    build = env.build
    rng = rng_for(env, 36)
    params = params_for(build, 12, 4)
    await ready_slot(env, 0, params)
    ctx = 1
    await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=0x7)
    env.place_limbs(region(0), random_limbs(rng, params, 4))
    irq_status = b.ctx_reg(ctx, b.CTX_IRQ_STATUS)
    ctrl = b.ctx_reg(ctx, b.CTX_CTRL)

    # The lead of a raw write, from its setup edge to its PREADY edge
    begin = env.cycle + 4
    complete, _ = await env.write_at(b.ctx_reg(ctx, b.CTX_IRQ_ENABLE), 0x7, begin)
    lead = complete - begin

    async def trial(kind, offset):
        context = env.model.contexts[ctx]
        status = context.entry_address(context.tail) + d.STATUS_OFFSET
        hold = Hold(status, status + 8, count=1)
        env.write_holds.append(hold)
        if kind == "done":
            await env.submit(ctx, [ntt_job(d.OP_NTT, 1, region(0), region(1))])
            address, data, bit = irq_status, b.IRQ_DONE, b.IRQ_DONE
        else:
            await env.submit(ctx, [ntt_job(d.OP_NTT, 4, region(0), region(2))])
            await env.wait_busy(ctx)
            await ClockCycles(dut.clk_i, 200)
            await env.write(ctrl, b.CTRL_KILL)
            if kind == "killed":
                address, data, bit = irq_status, b.IRQ_KILLED, b.IRQ_KILLED
            else:
                address, data, bit = ctrl, b.CTRL_ENABLE, b.CTRL_ENABLE
        seen, edge = await held_status_b(env, ports, ctx, hold, offset, address, data, lead)
        env.write_holds.remove(hold)
        _, value, _ = await apb(env, address)
        pulse = any(cycle > edge and vector >> ctx & 1 for cycle, vector in ports.irq)
        if kind != "enable" and not value & bit and not pulse:
            env.error(f"{kind}: write at {seen:+d} from the B lost the event")
        await env.write(irq_status, 0x7)
        await env.write(ctrl, b.CTRL_ENABLE)
        await ClockCycles(dut.clk_i, 8)
        ports.irq.clear()
        return seen, bool(value & bit)

    outcomes = {}
    for kind in ("done", "killed", "enable"):
        for offset in MEET_OFFSETS:
            seen, value = await trial(kind, offset)
            outcomes.setdefault(kind, {})[seen] = value
        print(f"SAME_CYCLE {kind} " + " ".join(f"{seen:+d}:{int(value)}"
                                                for seen, value in sorted(outcomes[kind].items())))
    for kind in ("done", "killed"):
        if len(set(outcomes[kind].values())) != 2:
            env.error(f"{kind}: the writes did not straddle the event, {outcomes[kind]}")
    for seen, killed in outcomes["killed"].items():
        enabled = outcomes["enable"].get(seen)
        if enabled is not None and enabled == killed:
            env.error(f"a CTRL write of ENABLE at {seen:+d} from the kill's B left ENABLE "
                      f"{'set' if enabled else 'clear'}, where KILLED "
                      f"{'stays' if killed else 'is cleared'}")
    await env.check_registers()
    await env.finish()


# Plans of whole jobs, run like the opcode tests

VICTIM = 1
OTHER = 2


def bconv_destination_plan(build):
    """A sliced BCONV into a destination full of garbage, then one whose read-back fails."""
    from ops_tests import PLAIN_T, Builder, background, check_bconv, descriptor
    from agt_model.host import make_params

    builder = Builder(build, 716)
    limbs, outputs = 20, 2
    params = make_params(build, 12, limbs + outputs, 0, plain_t=PLAIN_T)
    slot = builder.slot(params)
    values = builder.residues(params, limbs)
    source = builder.place(values)
    table = builder.place(bconv_table(params, 0, limbs, limbs, outputs))
    galois = d.bconv_galois(0, limbs)
    size = 1 << params.log_n

    def job(destination):
        return descriptor(d.OP_BCONV, limbs, source, table, destination, galois=galois,
                          alpha=outputs)

    builder.new_phase({VICTIM: slot})
    destination = builder.place(builder.rng.integers(0, 1 << 36, (outputs, size),
                                                     dtype=np.uint64))
    builder.add(VICTIM, job(destination),
                check=check_bconv(params, values, destination, 0, limbs, outputs),
                name="bconv_garbage_destination")

    failing = builder.reserve(12, outputs)
    block = failing + 2048
    builder.new_phase({VICTIM: slot, OTHER: slot}, errors=[(block, block + 1024, "read")])
    builder.add(VICTIM, job(failing), d.CAUSE_READ, fault_addr=block,
                name="bconv_destination_read_error")
    again = builder.reserve(12, outputs)
    builder.add(VICTIM, job(again), check=check_bconv(params, values, again, 0, limbs, outputs),
                name="bconv_after_read_error")
    background(builder, params, OTHER, 2)
    return builder.plan, []


def ksw_unchecked_plan(build):
    """KEYSWITCH tables with an unchecked record at its modulus, each followed by an exact job."""
    import ksw_tests

    builder = ksw_tests.KeyBuilder(build, 715)
    log_n, q_limbs, p_limbs, alpha, limbs = ksw_tests.FAULT_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=2)
    slot = builder.slot(params)
    record = b.TABLE_RECORD
    down = -(-limbs // alpha) * (1 + limbs + p_limbs)
    cases = [("ksw_digit_inverse", record * 0 + 1, params.consts[1]["q"]),
             ("ksw_special_inverse", record * down, params.consts[q_limbs]["q"]),
             ("ksw_p_inverse", record * (down + 1), (1 << 36) - 1),
             ("ksw_q_minus_one", record * (down + 3), params.consts[0]["q"])]
    undefined = []
    step = limb_bytes(log_n)
    for name, index, value in cases:
        builder.new_phase({VICTIM: slot})
        job = builder.keyswitch(VICTIM, params, alpha, limbs, check=False, name=name)
        placements = builder.plan.placements
        number = next(n for n, (address, _) in enumerate(placements) if address == job.addr[1])
        table = np.array(placements[number][1], dtype=np.uint64)
        table[index // table.shape[1], index % table.shape[1]] = value
        placements[number] = (job.addr[1], table)
        undefined += [(job.addr[2], job.addr[2] + limbs * step),
                      (job.addr[3], job.addr[3] + limbs * step)]
        builder.keyswitch(VICTIM, params, alpha, limbs, name=name + "_next")
    return builder.plan, undefined


async def run_whole_plan(dut, seed, make_plan, budget):
    from ops_tests import prepare, run_phase

    env = await start(dut, seed)
    plan, undefined = make_plan(env.build)
    env.model.ignore += undefined
    await prepare(env, plan)
    for number, phase in enumerate(plan.phases):
        label = f"phase {number}"
        await run_phase(env, phase, budget(env.build, plan, phase), label)
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US * 10, timeout_unit="us")
async def bconv_sliced_destination(dut):
    """A sliced BCONV needs no initial destination, and a read error on it gives READ."""
    from ops_tests import phase_cycles

    await run_whole_plan(dut, 38, bconv_destination_plan, phase_cycles)


@cocotb.test(timeout_time=TIMEOUT_US * 10, timeout_unit="us")
async def ksw_unchecked_records(dut):
    """Unchecked KEYSWITCH records at or above their modulus end done with no fault."""
    import ksw_tests

    await run_whole_plan(dut, 39, ksw_unchecked_plan, ksw_tests.phase_cycles)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def event_order(dut):
    """A FETCH fault and another context's job end recorded in one cycle.

    A job's status B and another context's failing descriptor fetch are held
    and released at several distances. The Register timing table puts every
    FETCH figure one cycle after the status B figure, so the two events are
    recorded in one cycle when the error beat comes one edge before the B.
    The FETCH fault is recorded first, so its first edge sampling ctx_irq_o
    high must stay 4 after the error beat, and the job end's must be 3 after
    its B, or 4 when the two are recorded together.
    """
    from agt_env import RESP_SLVERR, Hold
    from timing_tests import B_IRQ_LINE, FETCH_IRQ_LINE, Ports

    env = await start(dut, 40, AxiProfile())
    ports = Ports(env)
    build = env.build
    rng = rng_for(env, 40)
    params = params_for(build, 12, 1)
    await ready_slot(env, 0, params)
    env.place_limbs(region(0), random_limbs(rng, params, 1))
    ender, fetcher = 1, 2
    await env.setup_ring(ender, ring_base(ender), log2=4, bind=0, irq_enable=b.IRQ_DONE)
    await env.setup_ring(fetcher, ring_base(fetcher), log2=4, bind=0, irq_enable=b.IRQ_FAULT)
    met = set()
    for delta in (-1, 0, 1, -2, -1, 2, -1):
        context = env.model.contexts[ender]
        status = context.entry_address(context.tail) + d.STATUS_OFFSET
        status_hold = Hold(status, status + 8, count=1)
        env.write_holds.append(status_hold)
        entry = env.model.contexts[fetcher].entry_address(env.model.contexts[fetcher].tail)
        fetch_hold = Hold(entry, entry + d.DESC_BYTES, resp=RESP_SLVERR, count=1)
        env.read_holds.append(fetch_hold)
        await env.submit(ender, [ntt_job(d.OP_NTT, 1, region(0), region(1))])
        for _ in range(JOB_CYCLES):
            if status_hold.taken:
                break
            await ClockCycles(dut.clk_i, 1)
        await env.submit(fetcher, [ntt_job(d.OP_NTT, 1, region(0), region(2))])
        for _ in range(JOB_CYCLES):
            if fetch_hold.taken:
                break
            await ClockCycles(dut.clk_i, 1)
        if not status_hold.taken or not fetch_hold.taken:
            raise AssertionError(f"held transfers not seen: status {status_hold.taken}, "
                                 f"fetch {fetch_hold.taken}")
        release = env.cycle + 20
        status_hold.release(release)
        fetch_hold.release(release + delta)
        await ClockCycles(dut.clk_i, 60)
        env.model.fetch_error(fetcher)
        b_edge = next((cycle for cycle, _, _ in ports.b if cycle >= release), None)
        r_edge = next((cycle for cycle in ports.r_errors if cycle >= release + delta), None)
        end_rise = ports.irq_rise(ender, release - 1)
        fetch_rise = ports.irq_rise(fetcher, release - 1)
        if None in (b_edge, r_edge, end_rise, fetch_rise):
            raise AssertionError(f"B {b_edge}, error beat {r_edge}, lines {end_rise} "
                                 f"{fetch_rise}")
        same = r_edge + FETCH_IRQ_LINE == b_edge + B_IRQ_LINE
        met.add(same)
        print(f"EVENT_ORDER error beat {r_edge - b_edge:+d} from the B, job end line "
              f"{end_rise - b_edge}, FETCH line {fetch_rise - r_edge}")
        if end_rise - b_edge != B_IRQ_LINE + int(same):
            env.error(f"error beat {r_edge - b_edge:+d} from the B: the job end's line came "
                      f"{end_rise - b_edge} after its B, expected {B_IRQ_LINE + int(same)}")
        if fetch_rise - r_edge != FETCH_IRQ_LINE:
            env.error(f"error beat {r_edge - b_edge:+d} from the B: the FETCH fault's line came "
                      f"{fetch_rise - r_edge} after the beat, expected {FETCH_IRQ_LINE}")
        env.write_holds.remove(status_hold)
        env.read_holds.remove(fetch_hold)
        await env.write(b.ctx_reg(ender, b.CTX_IRQ_STATUS), b.IRQ_DONE)
        await env.write(b.ctx_reg(fetcher, b.CTX_IRQ_STATUS), b.IRQ_FAULT)
        await env.write(b.ctx_reg(fetcher, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        await env.wait_idle(JOB_CYCLES)
        await env.write(b.ctx_reg(fetcher, b.CTX_IRQ_STATUS), b.IRQ_DONE)
        ports.irq.clear()
    if met != {True, False}:
        env.error(f"the two events recorded in one cycle: {sorted(met)} only")
    await env.finish()


# Scratchpad errors through the read hook

# Tests that use the testbench's fault hooks
HOOKED = ("ecc_corrected", "ecc_corrected_pair", "ecc_uncorrectable_pair", "ecc_clear_meets_pair",
          "ecc_mixed_vector", "ecc_read_run", "ecc_after_kill")


def plusargs(name):
    return ["+agt_fault_hooks"] if name in HOOKED else []


# Tests that fail on the present design, each with its reason
KNOWN_FAILURES = {}

# Bits of a scratchpad word: four 36-bit coefficients and 9 check bits
ECC_WORD_BITS = 4 * 36 + 9
ECC_GLOBAL_BITS = b.GLOBAL_IRQ_ECC_CORRECTED | b.GLOBAL_IRQ_ECC_UNCORRECTABLE


class ReadHook:
    """The testbench's read hook, and one job of the victim context per run beside another's."""

    def __init__(self, env, builder, params, budget=200000):
        self.env = env
        self.builder = builder
        self.params = params
        self.budget = budget
        self.background = (builder.place(builder.residues(params, 2)),
                           builder.place(builder.residues(params, 2)))

    @staticmethod
    def disarm(dut, victim):
        for signal in (dut.tb_ecc_arm_i, dut.tb_bounds_arm_i, dut.tb_ecc_read_arm_i,
                       dut.tb_ecc_read_at_i, dut.tb_ecc_read_client_i, dut.tb_ecc_single_i,
                       dut.tb_ecc_bit_i, dut.tb_ecc_both_i, dut.tb_ecc_split_i,
                       dut.tb_ecc_read_span_i):
            signal.value = 0
        dut.tb_fault_ctx_i.value = victim

    async def run(self, client, job, at, label, bit=None, both=False):
        """Runs the job with read number at of the client hit, none for at zero.

        bit gives a one-bit flip, otherwise two bits flip. Returns the victim's
        end and the client's read count.
        """
        from fault_tests import OTHER, VICTIM, wait_end
        from ops_tests import descriptor

        env, dut = self.env, self.env.dut
        dut.tb_ecc_read_arm_i.value = 0
        await ClockCycles(dut.clk_i, 2)
        dut.tb_ecc_read_client_i.value = client
        dut.tb_ecc_single_i.value = int(bit is not None)
        dut.tb_ecc_bit_i.value = bit or 0
        dut.tb_ecc_both_i.value = int(both)
        dut.tb_ecc_read_at_i.value = at
        dut.tb_ecc_read_arm_i.value = 1
        ends = len(env.ends)
        await env.submit(OTHER, [descriptor(d.OP_ADD, 2, *self.background,
                                            self.builder.reserve(self.params.log_n, 2))])
        await env.submit(VICTIM, [job])
        model_job = env.model.contexts[VICTIM].job
        if model_job is None:
            raise AssertionError(f"{label}: the model has no job after the doorbell")
        if at and bit is None:
            # The model cannot foresee a scratchpad error, so the test gives the cause
            model_job.cause, model_job.fault_addr = d.CAUSE_ECC, 0
            env.model.ignore += env.model.destination_ranges(model_job)
        end = await wait_end(env, VICTIM, ends, self.budget, label)
        reads = int(dut.tb_ecc_reads_o.value)
        fired = int(dut.tb_ecc_read_fired_o.value)
        dut.tb_ecc_read_arm_i.value = 0
        await wait_end(env, OTHER, ends, self.budget, label)
        await env.wait_idle(JOB_CYCLES)
        if at and not fired:
            raise AssertionError(f"{label}: the read hook did not fire at read {at}")
        return end, reads

    async def check_end(self, end, label, words, corrected):
        """The job's status, the ECC counters and interrupts, and the memory."""
        from fault_tests import VICTIM

        env = self.env
        status = d.decode_status(end[1].status)
        intended = (d.CODE_DONE, 0) if corrected else (d.CODE_FAULT, d.CAUSE_ECC)
        if (status["code"], status["cause"]) != intended:
            env.error(f"{label}: the model's status {status}, intended code and cause "
                      f"{intended}")
        env.model.ecc_words(words, corrected)
        for address in (b.REG_ECC_CORRECTED, b.REG_ECC_UNCORRECTABLE, b.REG_GLOBAL_IRQ_STATUS):
            await env.read(address)
        await env.check_registers()
        env.check_memory()
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
        if not corrected:
            await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
            await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)


async def start_hooked(dut, seed, profile=None):
    from fault_tests import OTHER, VICTIM, late_ecc_jobs
    from ops_tests import PLAIN_T, RING_LOG2, Builder, prepare
    from ops_tests import ring_base as ops_ring_base
    from agt_model.host import make_params

    ReadHook.disarm(dut, VICTIM)
    env = await start(dut, seed, profile)
    builder = Builder(env.build, seed)
    params = make_params(env.build, 12, 3, 2, plain_t=PLAIN_T)
    builder.slot(params)
    jobs = late_ecc_jobs(builder, params, ("store", "ntt", "alu", "bconv", "auto"))
    hook = ReadHook(env, builder, params)
    await prepare(env, builder.plan)
    for ctx in (VICTIM, OTHER):
        await env.setup_ring(ctx, ops_ring_base(ctx), log2=RING_LOG2, bind=0)
    await env.write(b.REG_GLOBAL_IRQ_ENABLE, ECC_GLOBAL_BITS)
    return env, hook, jobs


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def ecc_corrected(dut):
    """One-bit scratchpad errors are corrected and counted in ECC_CORRECTED alone.

    A clean run of a job counts the reads that one read client makes for it, and
    the job then runs with one bit of the bank 0 word of one of those reads
    flipped: the first, a middle and the last read of the store, and the last
    read of agt_ntt, agt_alu, agt_bconv and agt_perm_auto, each at another bit of
    the word. Every job must end done with exact results, ECC_CORRECTED must
    count one word more each time, and ECC_UNCORRECTABLE, the context's fault
    record and every other register must stay as the model has them. Any write
    then clears the count. A kill in mid-job follows, and the test prints how
    many scratchpad reads were made for a job slot with no job in flight.
    """
    from fault_tests import VICTIM

    env, hook, jobs = await start_hooked(dut, 717)
    bits = iter((0, ECC_WORD_BITS - 1, 75, 36, 143, 144, 1))
    for name, client, make in jobs:
        _, reads = await hook.run(client, make(), 0, f"{name} clean")
        if reads < 3:
            raise AssertionError(f"{name}: client {client} made {reads} reads for the job")
        hits = (1, reads // 2, reads) if name == "store" else (reads,)
        for at in hits:
            bit = next(bits)
            label = f"{name} read {at} of {reads}, bit {bit}"
            end, _ = await hook.run(client, make(), at, label, bit=bit)
            env.log.info("%s: status %s", label, d.decode_status(end[1].status))
            await hook.check_end(end, label, 1, corrected=True)

    # A kill in mid-job, for the count of reads made for a job slot without a job
    _, _, make = jobs[1]
    await env.submit(VICTIM, [make()])
    await env.wait_busy(VICTIM)
    await ClockCycles(dut.clk_i, 300)
    await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_KILL)
    await wait_model_idle(env, "kill")
    await env.check_registers()
    print(f"ECC_CORRECTED {env.model.ecc_corrected} words, reads for a job slot without a "
          f"job {int(dut.tb_idle_reads_o.value)}")

    # Any write clears the count, and the status bit clears by its write of one
    await env.write(b.REG_ECC_CORRECTED, 0x8000_0000)
    await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_ECC_CORRECTED)
    await env.read(b.REG_ECC_CORRECTED)
    await env.finish()


async def ecc_word_pair(dut, seed, bit):
    """Bits of the bank 0 and bank 1 words of a middle read of the store flipped."""
    corrected = bit is not None
    env, hook, jobs = await start_hooked(dut, seed)
    name, client, make = jobs[0]
    _, reads = await hook.run(client, make(), 0, f"{name} clean")
    at = reads // 2
    label = f"{name} read {at} of {reads}, banks 0 and 1, " + (
        f"bit {bit}" if corrected else "two bits")
    end, _ = await hook.run(client, make(), at, label, bit=bit, both=True)
    await hook.check_end(end, label, 2, corrected)
    await env.finish()


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def ecc_corrected_pair(dut):
    """Two words of one read vector with one bit flipped each count as two corrected words.

    The job must end done and exact, with ECC_CORRECTED at 2.
    """
    await ecc_word_pair(dut, 718, 5)


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def ecc_uncorrectable_pair(dut):
    """Two words of one read vector with two bits flipped each count as two uncorrectable words.

    The job must fault with cause ECC, with ECC_UNCORRECTABLE at 2.
    """
    await ecc_word_pair(dut, 719, None)


# ECC counts at the ports

class HookWatch:
    """Edges of the read hook's reads, its first flip and the first high ``global_irq_o``.

    Sampled at falling edges, so each cycle is that of the rising edge that follows.
    """

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.fired = None
        self.irq = None
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        count = 0
        while self.running:
            await FallingEdge(dut.clk_i)
            cycle = self.env.cycle
            seen = int(dut.tb_ecc_reads_o.value)
            if seen > count:
                self.reads.append((cycle, seen))
            count = seen
            if self.fired is None and str(dut.tb_ecc_read_fired_o.value) == "1":
                self.fired = cycle
            if self.irq is None and str(dut.global_irq_o.value) == "1":
                self.irq = cycle

    def reached(self, count):
        """The cycle at which the read count first reached count."""
        return next((cycle for cycle, seen in self.reads if seen >= count), None)

    def stop(self):
        self.running = False


async def hooked_job(env, hook, client, job, at, label, bit=None, both=False, split=False,
                     span=1, during=None):
    """Runs the victim's job alone with reads at to at + span - 1 of the client hit.

    bit gives a one-bit flip, otherwise two bits flip, and split flips two bits of
    the bank 1 word whatever bit says. during runs after the doorbell with the
    watch. Returns the victim's end and the watch, stopped.
    """
    from fault_tests import VICTIM, wait_end

    dut = env.dut
    dut.tb_ecc_read_arm_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    dut.tb_ecc_read_client_i.value = client
    dut.tb_ecc_single_i.value = int(bit is not None)
    dut.tb_ecc_bit_i.value = bit or 0
    dut.tb_ecc_both_i.value = int(both)
    dut.tb_ecc_split_i.value = int(split)
    dut.tb_ecc_read_span_i.value = span
    dut.tb_ecc_read_at_i.value = at
    dut.tb_ecc_read_arm_i.value = 1
    watch = HookWatch(env)
    ends = len(env.ends)
    await env.submit(VICTIM, [job])
    model_job = env.model.contexts[VICTIM].job
    if model_job is None:
        raise AssertionError(f"{label}: the model has no job after the doorbell")
    if at and (bit is None or split):
        # The model cannot foresee a scratchpad error, so the test gives the cause
        model_job.cause, model_job.fault_addr = d.CAUSE_ECC, 0
        env.model.ignore += env.model.destination_ranges(model_job)
    if during is not None:
        await during(watch)
    end = await wait_end(env, VICTIM, ends, hook.budget, label)
    await env.wait_idle(JOB_CYCLES)
    dut.tb_ecc_read_arm_i.value = 0
    watch.stop()
    return end, watch


async def ecc_settle(env, label, ended, corrected, uncorrectable):
    """The ECC registers and the rest against the model, after the victim's end.

    The status word was compared as it arrived. A victim that did not end done
    is then cleared and enabled again.
    """
    from fault_tests import VICTIM

    status = d.decode_status(ended[1].status)
    env.log.info("%s: status %s", label, status)
    if uncorrectable:
        env.model.ecc_words(uncorrectable, corrected=False)
    if corrected:
        env.model.ecc_words(corrected, corrected=True)
    for address in (b.REG_ECC_CORRECTED, b.REG_ECC_UNCORRECTABLE):
        await env.read(address)
    await env.read(b.REG_GLOBAL_IRQ_STATUS)
    await env.check_registers()
    env.check_memory()
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")
    if status["code"] != d.CODE_DONE:
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), 0x7)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)


async def clean_reads(env, hook, client, make, label, cycles=None):
    """The number of reads that the client makes for a clean run of the job.

    cycles, a list, receives the cycle of each read.
    """
    ended, watch = await hooked_job(env, hook, client, make(), 0, f"{label} clean")
    await ecc_settle(env, f"{label} clean", ended, 0, 0)
    reads = watch.reads[-1][1] if watch.reads else 0
    if reads < 8:
        raise AssertionError(f"{label}: client {client} made {reads} reads for the job")
    if cycles is not None:
        cycles += [cycle for cycle, _ in watch.reads]
    return reads


# A clearing write meets a read vector of two flagged words
# Offsets in run order, so that the runs at 0 and 1 follow one that left a count
ECC_MEET_OFFSETS = (1, -2, 0, 2, -1, 3)
ECC_MEET_LEAD = 12
MEET_RUNS = 10


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def ecc_clear_meets_pair(dut):
    """A clearing write meets a store read whose bank 0 and 1 words are both flagged.

    The memory answers at fixed latency and no other context runs, so the store's
    reads keep their spacing from run to run. Each run flips both words of a
    middle read and places one write so that its PREADY-raising edge falls at an
    offset around the edge that sets the GLOBAL_IRQ_STATUS bit of the event. That
    edge is one before the first edge that samples ``global_irq_o`` high, with the
    bit cleared before the run. A write that meets the event, or comes before it,
    must leave the count at 2 and the bit set, and a later one must leave 0 and
    the bit clear. The runs at offsets 0 and 1 start with a count of 2 or more, so
    a lost clear shows too. The sweeps are ECC_UNCORRECTABLE with two bits
    flipped in each word, ECC_CORRECTED with one, and a write of one to
    GLOBAL_IRQ_STATUS.ECC_UNCORRECTABLE. Offsets 0 and 1 must each be reached in
    every sweep. The results are printed as ``ECC_MEET`` lines.
    """
    from fault_tests import CLIENT_STORE

    env, hook, jobs = await start_hooked(dut, 721, AxiProfile())
    _, client, make = next(job for job in jobs if job[0] == "store")
    assert client == CLIENT_STORE
    reads = await clean_reads(env, hook, client, make, "store")
    at = reads // 2
    if at <= ECC_MEET_LEAD:
        raise AssertionError(f"store: {reads} reads leave no lead before read {at}")
    sweeps = (
        ("ECC_UNCORRECTABLE", b.REG_ECC_UNCORRECTABLE, None, b.GLOBAL_IRQ_ECC_UNCORRECTABLE),
        ("ECC_CORRECTED", b.REG_ECC_CORRECTED, 9, b.GLOBAL_IRQ_ECC_CORRECTED),
        ("GLOBAL_IRQ_STATUS", b.REG_GLOBAL_IRQ_STATUS, None, b.GLOBAL_IRQ_ECC_UNCORRECTABLE),
    )
    for name, register, bit, status_bit in sweeps:
        corrected = bit is not None

        # Calibration: no write, which also leaves a count of 2 or more
        await env.write(b.REG_GLOBAL_IRQ_STATUS, ECC_GLOBAL_BITS)
        start_cycle = env.cycle + 3
        complete, _ = await env.write_at(b.REG_GLOBAL_IRQ_ENABLE, ECC_GLOBAL_BITS, start_cycle)
        env.model.apb_write(b.REG_GLOBAL_IRQ_ENABLE, ECC_GLOBAL_BITS)
        access = complete - start_cycle
        label = f"{name} calibration"
        ended, watch = await hooked_job(env, hook, client, make(), at, label, bit=bit,
                                        both=True)
        await ecc_settle(env, label, ended, 2 * corrected, 2 * (not corrected))
        trigger = watch.reached(at - ECC_MEET_LEAD)
        if watch.fired is None or watch.irq is None or trigger is None:
            raise AssertionError(f"{label}: flip {watch.fired}, global_irq_o {watch.irq}, "
                                 f"read {at - ECC_MEET_LEAD} at {trigger}")
        lead = watch.irq - trigger
        print(f"ECC_MEET {name} calibration flip {watch.fired - trigger} "
              f"irq {lead} after read {at - ECC_MEET_LEAD}, access {access}")

        # Sweep, each offset taken from the edges seen, not from the plan
        reached = set()
        offsets = list(ECC_MEET_OFFSETS)
        runs = 0
        while offsets and runs < MEET_RUNS:
            planned = offsets.pop(0)
            runs += 1
            await env.write(b.REG_GLOBAL_IRQ_STATUS, ECC_GLOBAL_BITS)
            placed = {}

            async def clear(watch):
                while watch.reached(at - ECC_MEET_LEAD) is None:
                    await FallingEdge(dut.clk_i)
                    if watch.fired is not None:
                        raise AssertionError(f"{name}: the flip came before read "
                                             f"{at - ECC_MEET_LEAD}")
                first = watch.reached(at - ECC_MEET_LEAD)
                data = status_bit if name == "GLOBAL_IRQ_STATUS" else 0
                begin = max(first + lead + planned - access, env.cycle + 3)
                placed["complete"], placed["error"] = await env.write_at(register, data, begin)

            label = f"{name} offset {planned}"
            ended, watch = await hooked_job(env, hook, client, make(), at, label, bit=bit,
                                            both=True, during=clear)
            if watch.irq is None or placed.get("error") != 0:
                raise AssertionError(f"{label}: global_irq_o {watch.irq}, "
                                     f"PSLVERR {placed.get('error')}")
            offset = placed["complete"] - watch.irq
            kept = offset <= 0
            model = env.model
            if name == "GLOBAL_IRQ_STATUS":
                seen = await env.read(register, check=False) & status_bit
                model.ecc_words(2, corrected=False)
                model.global_irq_status &= ~status_bit
                model.global_irq_status |= status_bit if kept else 0
                expected = status_bit if kept else 0
            else:
                seen = await env.read(register, check=False)
                expected = 2 if kept else 0
                model.global_irq_status |= status_bit
                if corrected:
                    model.ecc_corrected = expected
                else:
                    model.ecc_uncorrectable = expected
            reached.add(offset)
            print(f"ECC_MEET {name} offset {offset} (planned {planned}) seen {seen} "
                  f"expected {expected}")
            if seen != expected:
                env.error(f"{name}: write completing {offset} edges after the first edge "
                          f"sampling global_irq_o high left {seen}, expected {expected} "
                          f"(Concurrency)")
            await ecc_settle(env, label, ended, 0, 0)
            if offset not in ECC_MEET_OFFSETS:
                offsets.append(planned)
        missing = [offset for offset in (0, 1) if offset not in reached]
        if missing:
            raise AssertionError(f"{name}: offsets {missing} never reached in {runs} runs, "
                                 f"seen {sorted(reached)}")
        if env.errors:
            raise AssertionError(env.errors[0])
    await env.finish()


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def ecc_mixed_vector(dut):
    """A corrected and an uncorrectable word in one read vector count in their own registers.

    One bit of the bank 0 word and two bits of the bank 1 word of a middle read
    of the store are flipped. The job must fault with cause ECC, ECC_CORRECTED
    and ECC_UNCORRECTABLE must each count 1 and both GLOBAL_IRQ_STATUS bits must
    be set. A second run with a count already standing adds to both.
    """
    env, hook, jobs = await start_hooked(dut, 722, AxiProfile())
    _, client, make = jobs[0]
    reads = await clean_reads(env, hook, client, make, "store")
    for at in (reads // 2, reads // 3):
        label = f"store read {at} of {reads}, bank 0 one bit, bank 1 two bits"
        ended, watch = await hooked_job(env, hook, client, make(), at, label, bit=7,
                                        both=True, split=True)
        if watch.fired is None:
            raise AssertionError(f"{label}: the read hook did not fire")
        await ecc_settle(env, label, ended, 1, 1)
    await env.finish()


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def ecc_read_run(dut):
    """Flagged read vectors in a row add up, one count per word.

    The runs start at the first read from the middle of the store that the clean
    run made in four cycles in a row. Four reads have one bit flipped in their
    bank 0 and 1 words, so ECC_CORRECTED must count 8 and the job end done and
    exact. Then three reads have two bits flipped in both words, and two reads a
    corrected and an uncorrectable word each. A job that faults on its first
    uncorrectable word may stop reading, so the expected counts take the reads
    that the hook saw flipped, and at least two of them must come in adjacent
    cycles. The flipped reads' cycles are printed as ``ECC_RUN`` lines.
    """
    env, hook, jobs = await start_hooked(dut, 723, AxiProfile())
    _, client, make = jobs[0]
    cycles = []
    reads = await clean_reads(env, hook, client, make, "store", cycles)
    at = next((index + 1 for index in range(reads // 2, reads - 3)
               if cycles[index + 3] - cycles[index] == 3), None)
    if at is None:
        raise AssertionError(f"store: no four reads in a row after read {reads // 2}")
    runs = (("one bit", 4, 11, False), ("two bits", 3, None, False),
            ("split", 2, 3, True))
    for name, span, bit, split in runs:
        label = f"store reads {at} to {at + span - 1} of {reads}, {name}"
        ended, watch = await hooked_job(env, hook, client, make(), at, label, bit=bit,
                                        both=True, split=split, span=span)
        hit = [cycle for cycle, seen in watch.reads if at <= seen < at + span]
        print(f"ECC_RUN {name} reads {at} to {at + span - 1} at cycles {hit}")
        if bit is not None and not split and len(hit) != span:
            raise AssertionError(f"{label}: {len(hit)} reads hit")
        if len(hit) < 2 or hit[1] != hit[0] + 1:
            raise AssertionError(f"{label}: reads hit at cycles {hit}, none in a row")
        if split:
            await ecc_settle(env, label, ended, len(hit), len(hit))
        elif bit is None:
            await ecc_settle(env, label, ended, 0, 2 * len(hit))
        else:
            await ecc_settle(env, label, ended, 2 * len(hit), 0)
    await env.finish()


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def ecc_after_kill(dut):
    """An uncorrectable word that a killed job reads is counted and faults nothing.

    An INTT job is killed while agt_ntt reads for it, and the hook then flips two
    bits of both words of a read made after the kill's PREADY. The status word
    must say killed, ECC_UNCORRECTABLE must count 2 and set its GLOBAL_IRQ_STATUS
    bit, and the context must end the kill with no fault recorded and only
    IRQ_STATUS.KILLED set. The job then runs clean, exact. The count of
    scratchpad reads made for a job slot without a job is printed.
    """
    from fault_tests import CLIENT_NTT, VICTIM

    env, hook, jobs = await start_hooked(dut, 724, AxiProfile())
    _, client, make = next(job for job in jobs if job[0] == "ntt")
    assert client == CLIENT_NTT
    reads = await clean_reads(env, hook, client, make, "ntt")
    far = 1 << 30

    async def kill(watch):
        while watch.reached(reads // 3) is None:
            await FallingEdge(dut.clk_i)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_KILL)
        after = int(dut.tb_ecc_reads_o.value)
        dut.tb_ecc_read_at_i.value = after + 2

    label = "ntt killed"
    ended, watch = await hooked_job(env, hook, client, make(), far, label, both=True,
                                    during=kill)
    if watch.fired is None:
        raise AssertionError(f"{label}: agt_ntt made fewer than two reads after the kill, "
                             f"{watch.reads[-1][1] if watch.reads else 0} of {reads} in all")
    status = d.decode_status(ended[1].status)
    if (status["code"], status["cause"]) != (d.CODE_KILLED, d.CAUSE_KILL):
        env.error(f"{label}: the model's status {status}")
    # The model gave no ECC cause, since the kill replaces a fault
    await ecc_settle(env, label, ended, 0, 2)
    ended, _ = await hooked_job(env, hook, client, make(), 0, "ntt after the kill")
    await ecc_settle(env, "ntt after the kill", ended, 0, 0)
    print(f"ECC_KILL reads for a job slot without a job {int(dut.tb_idle_reads_o.value)}")
    await env.finish()


# Descriptor fetches and the slot of a job

class ReadBeats:
    """AR and R handshakes at every falling edge, each R beat with its burst's address.

    A falling edge's cycle number is that of the rising edge that follows it.
    """

    def __init__(self, env):
        self.env = env
        self.beats = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        addresses = {}
        while True:
            await FallingEdge(dut.clk_i)
            cycle = self.env.cycle
            for port in range(self.env.build.axi_ports):
                def signal(name):
                    return str(getattr(dut, f"m{port}_axi_{name}").value)

                if signal("arvalid") == "1" and signal("arready") == "1":
                    ident = int(getattr(dut, f"m{port}_axi_arid").value)
                    addresses[port, ident] = int(getattr(dut, f"m{port}_axi_araddr").value)
                if signal("rvalid") == "1" and signal("rready") == "1":
                    ident = int(getattr(dut, f"m{port}_axi_rid").value)
                    resp = int(getattr(dut, f"m{port}_axi_rresp").value)
                    self.beats.append((cycle, addresses.get((port, ident)), resp))

    def beat(self, address, after):
        """The cycle of the first R beat of a burst at address at or after a cycle."""
        return next((cycle for cycle, seen, _ in self.beats
                     if seen == address and cycle >= after), None)


async def held_fetch(env, ctx, job, resp=None, release_after=None):
    """Submits one job whose descriptor fetch the memory holds. Returns the hold."""
    from agt_env import Hold

    context = env.model.contexts[ctx]
    entry = context.entry_address(context.tail)
    hold = Hold(entry, entry + d.DESC_BYTES, resp=resp, count=1)
    if release_after is not None:
        hold.release(release_after)
    env.read_holds.append(hold)
    await env.submit(ctx, [job])
    return hold, entry


async def until_taken(env, hold, budget, label):
    for _ in range(budget):
        if hold.taken:
            return True
        await ClockCycles(env.dut.clk_i, 1)
    if label is not None:
        raise AssertionError(f"{label}: the descriptor fetch was not seen in {budget} cycles")
    return False


# Cycles the held fetch is kept back after the later fetch is answered
FETCH_HOLD = 80


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fetch_order(dut):
    """A FETCH fault is recorded only after the fetches issued before it are answered.

    The memory holds one context's descriptor fetch and answers a later fetch of
    another context with SLVERR at once, then answers the held fetch FETCH_HOLD
    cycles later with OKAY or SLVERR. Reads of the later context's STATUS placed
    up to the held fetch's R beat must not see FAULTED, and its ctx_irq_o must
    not rise before that beat. When both fetches fail, the earlier context's
    fault is recorded first and its line rises first, since one context event
    is recorded per cycle. In the full build one pair of rings sits on two ports.
    Each context then clears its fault, and its job runs.
    """
    from agt_env import RESP_OKAY, RESP_SLVERR
    from timing_tests import Ports, raw_reads

    env = await start(dut, 41, AxiProfile())
    ports = Ports(env)
    beats = ReadBeats(env)
    build = env.build
    rng = rng_for(env, 41)
    params = params_for(build, 12, 1)
    await ready_slot(env, 0, params)
    env.place_limbs(region(0), random_limbs(rng, params, 1))
    port_step = 0x400 if build.axi_ports > 1 else 0
    rings = {1: ring_base(1), 2: ring_base(2), 3: ring_base(3), 4: ring_base(4) + port_step}
    for ctx, base in rings.items():
        await env.setup_ring(ctx, base, log2=4, bind=0, irq_enable=b.IRQ_FAULT)

    rounds = [(1, 2, RESP_OKAY), (1, 2, RESP_SLVERR), (3, 4, RESP_OKAY), (3, 4, RESP_SLVERR),
              (1, 2, RESP_SLVERR)]
    serial = 0
    for number, (first, second, first_resp) in enumerate(rounds):
        label = f"round {number}, contexts {first} and {second}"
        mark = env.cycle
        first_hold, first_entry = await held_fetch(
            env, first, ntt_job(d.OP_NTT, 1, region(0), region(10 + number)),
            resp=None if first_resp == RESP_OKAY else first_resp)
        await until_taken(env, first_hold, 2000, label)
        second_hold, second_entry = await held_fetch(
            env, second, ntt_job(d.OP_NTT, 1, region(0), region(20 + number)),
            resp=RESP_SLVERR, release_after=0)

        # The later fetch is answered while the earlier one is held
        concurrent = await until_taken(env, second_hold, 400, None)
        serial += not concurrent
        if concurrent:
            await ClockCycles(dut.clk_i, 20)
        release = env.cycle + 8
        first_hold.release(release + FETCH_HOLD)
        status = b.ctx_reg(second, b.CTX_STATUS)
        samples = await raw_reads(env, status, release, release + FETCH_HOLD + 24)
        await until_taken(env, second_hold, 2000, label)
        await ClockCycles(dut.clk_i, 40)
        first_beat = beats.beat(first_entry, mark)
        second_beat = beats.beat(second_entry, mark)
        if first_beat is None or second_beat is None:
            raise AssertionError(f"{label}: R beats of the fetches {first_beat} {second_beat}")
        early = [(access, data) for access, data in samples
                 if access <= first_beat and data & 0x2]
        for access, data in early[:2]:
            env.error(f"{label}: STATUS of context {second} read 0x{data:x} at cycle {access}, "
                      f"before the earlier fetch's R beat at {first_beat}")
        second_rise = ports.irq_rise(second, mark)
        first_rise = ports.irq_rise(first, mark)
        if second_rise is None or second_rise <= first_beat:
            env.error(f"{label}: ctx_irq_o of context {second} rose at {second_rise}, the "
                      f"earlier fetch was answered at {first_beat}")
        if first_resp != RESP_OKAY and (first_rise is None or second_rise is None
                                        or first_rise >= second_rise):
            env.error(f"{label}: ctx_irq_o rose at {first_rise} for the earlier fetch and "
                      f"{second_rise} for the later one")
        seen = [access - first_beat for access, data in samples if data & 0x2]

        def offset(cycle):
            return "none" if cycle is None else f"{cycle - first_beat:+d}"

        print(f"FETCH_ORDER {label}: {'concurrent' if concurrent else 'serial'}, from the "
              f"earlier R beat the later error beat {offset(second_beat)}, its first FAULTED "
              f"read {offset(seen[0] + first_beat if seen else None)}, lines "
              f"{offset(first_rise)} and {offset(second_rise)}")

        # Both records, then each context clears its fault and runs its job
        if first_resp != RESP_OKAY:
            env.model.fetch_error(first)
        env.model.fetch_error(second)
        env.read_holds.remove(first_hold)
        env.read_holds.remove(second_hold)
        await env.check_registers(contexts=[first, second], slots=[])
        for ctx in (first, second):
            if env.model.contexts[ctx].faulted:
                await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), 0x7)
                await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        await wait_model_idle(env, label)
        await env.check_registers()
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
    if serial == len(rounds):
        env.error("no later fetch was issued while an earlier one was held, so the order of "
                  "the answers was never tested")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US * 4, timeout_unit="us")
async def failed_check_holds_slot(dut):
    """REFCOUNT counts a job that fails its checks until it ends.

    One descriptor fetch is held and released at a known cycle, and a single
    REFCOUNT or STATUS read is placed at every offset from the release, once
    for a job that fails FIELD and once for a job that passes. Both are
    dispatched the same way, so BUSY rises at the same offset. A dispatched
    job holds its slot until it ends, so REFCOUNT must read 1 at the first
    read that sees BUSY, for the failing job as for the passing one. It must
    never read 1 before the descriptor's R beat, nor once the job's status
    write has been issued, and never more than 1.
    """
    from timing_tests import Ports, raw_reads

    env = await start(dut, 42, AxiProfile())
    ports = Ports(env)
    beats = ReadBeats(env)
    build = env.build
    rng = rng_for(env, 42)
    params = params_for(build, 12, 2)
    await ready_slot(env, 0, params)
    ctx = 5
    await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=0)
    env.place_limbs(region(0), random_limbs(rng, params, 1))
    jobs = {"failing": ntt_job(d.OP_NTT, params.q_limbs + params.p_limbs + 1, region(0),
                               region(1)),
            "passing": ntt_job(d.OP_NTT, 1, region(0), region(2))}
    registers = {"REFCOUNT": b.slot_reg(0, b.SLOT_REFCOUNT), "BUSY": b.ctx_reg(ctx, b.CTX_STATUS)}

    async def trial(kind, register, offset):
        mark = env.cycle
        hold, entry = await held_fetch(env, ctx, jobs[kind])
        await until_taken(env, hold, 2000, f"{kind} at {offset}")
        release = env.cycle + 12
        hold.release(release)
        samples = await raw_reads(env, registers[register], release + offset - 1,
                                  release + offset)
        await wait_model_idle(env, f"{kind} job")
        env.read_holds.remove(hold)
        beat = beats.beat(entry, mark)
        aw = ports.status_aw(ctx, mark)
        if beat is None or aw is None or len(samples) != 1:
            raise AssertionError(f"{kind} at {offset}: R beat {beat}, status AW {aw}, "
                                 f"{len(samples)} reads")
        if env.model.contexts[ctx].faulted:
            await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        access, data = samples[0]
        value = data & 1 if register == "BUSY" else data
        return access - beat, value, aw[0] - beat

    seen = {}
    for kind in jobs:
        for register in registers:
            for offset in range(-2, 22):
                at, value, aw = await trial(kind, register, offset)
                seen.setdefault((kind, register), {})[at] = (value, aw)
            print(f"SLOT_HOLD {kind} {register} from the R beat: " + " ".join(
                f"{at:+d}:{value}" for at, (value, _) in sorted(seen[kind, register].items()))
                + f", status AW at {min(aw for _, aw in seen[kind, register].values()):+d}")
    for kind in jobs:
        busy = sorted(at for at, (value, _) in seen[kind, "BUSY"].items() if value)
        held = seen[kind, "REFCOUNT"]
        if not busy:
            raise AssertionError(f"{kind}: no read saw BUSY")
        if busy[0] not in held:
            raise AssertionError(f"{kind}: no REFCOUNT read at offset {busy[0]:+d}")
        if held[busy[0]][0] != 1:
            env.error(f"{kind} job: REFCOUNT read {held[busy[0]][0]} at {busy[0]:+d} from the "
                      f"R beat, where BUSY first reads 1")
        for at, (value, aw) in held.items():
            if value > 1 or value and (at <= 0 or at > aw):
                env.error(f"{kind} job: REFCOUNT read {value} at {at:+d} from the R beat of "
                          f"its descriptor, status AW at {aw:+d}")
    await env.check_registers()
    await env.finish()
