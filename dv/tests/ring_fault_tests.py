"""Top-level tests of doorbell faults and of CTRL.CLEAR_FAULT meeting a context fault."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from agt_env import RESP_SLVERR, AxiProfile, Hold
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import random_limbs
from agt_model.memory import limb_bytes
from top_tests import ntt_job, params_for, ready_slot, region, ring_base, rng_for, start

TIMEOUT_US = 10000
STATUS_BUSY = 1 << 0
STATUS_FAULTED = 1 << 1

# Cycles we watch a faulted context for requests, and wait for a job of one limb
QUIET_CYCLES = 2000
JOB_CYCLES = 40000

# The held transfer is released this many cycles after it reaches the memory
RELEASE_LEAD = 40
OFFSETS = range(-3, 6)

# The fault's own cycle, counted from the first edge that samples ctx_irq_o high
# (Interface specification, section Concurrency)
FAULT_FROM_LINE = -2

RACE_CTX = 1


class Requests:
    """Every AR and AW the memory accepts, with its cycle."""

    def __init__(self, env):
        self.env = env
        self.seen = []
        env.request_watchers.append(self._seen)

    def _seen(self, kind, port, address, size):
        self.seen.append((self.env.cycle, kind, address))

    def after(self, cycle):
        return [request for request in self.seen if request[0] > cycle]


def shown(requests):
    return ", ".join(f"{kind} 0x{address:x} at {cycle}" for cycle, kind, address in requests[:4])


async def expect_quiet(env, requests, since, label):
    await ClockCycles(env.dut.clk_i, QUIET_CYCLES)
    stray = requests.after(since)
    if stray:
        env.error(f"{label}: {len(stray)} requests of a faulted context, {shown(stray)}")
    return not stray


async def read_field(env, ctx, offset, expected, label, mask=0xFFFFFFFF):
    seen = await env.read(b.ctx_reg(ctx, offset), check=False)
    if seen & mask != expected:
        env.error(f"{label}: register 0x{offset:02x} expected 0x{expected:x} "
                  f"seen 0x{seen & mask:x}")
    return seen


# Doorbell past the ring

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def doorbell_past_ring(dut):
    """TAIL writes past rings of 2, 4 and 8 entries, each cleared, then a full ring."""
    env = await start(dut, 31, AxiProfile())
    params = params_for(env.build, 12, 2)
    await ready_slot(env, 0, params)
    env.place_limbs(region(0), random_limbs(rng_for(env, 31), params, 1))
    requests = Requests(env)
    destination = 1

    for log2 in (1, 2, 3):
        ctx = log2
        size = 1 << log2
        await env.setup_ring(ctx, ring_base(ctx), log2=log2, bind=0,
                             irq_enable=b.IRQ_FAULT | b.IRQ_DONE)
        for tail in range(size + 1, size + 5):
            label = f"ring of {size}, TAIL {tail}"
            mark = env.cycle

            # The specification does not say whether this write is refused, so PSLVERR is
            # only logged
            pslverr = await env.write(b.ctx_reg(ctx, b.CTX_TAIL), tail, check_error=False)
            env.log.info("%s: PSLVERR %d", label, pslverr)
            await read_field(env, ctx, b.CTX_STATUS, d.CAUSE_DOORBELL << 8 | STATUS_FAULTED,
                             label)
            await read_field(env, ctx, b.CTX_TAIL, 0, f"{label}, TAIL in effect")
            await read_field(env, ctx, b.CTX_HEAD, 0, label)
            await read_field(env, ctx, b.CTX_FAULT_ADDR_LO, 0, label)
            await read_field(env, ctx, b.CTX_IRQ_STATUS, b.IRQ_FAULT, label)

            # Nothing is pending, so the clear must not start a fetch
            await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT)
            await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
            await ClockCycles(dut.clk_i, 200)
            stray = requests.after(mark)
            if stray:
                env.error(f"{label}: {len(stray)} requests after CLEAR_FAULT, {shown(stray)}")
            await read_field(env, ctx, b.CTX_STATUS, 0, f"{label}, after CLEAR_FAULT")
            await env.check_registers([ctx], [0])

        # A full ring runs normally
        jobs = []
        for _ in range(size):
            jobs.append(ntt_job(d.OP_NTT, 1, region(0), region(destination)))
            destination += 1
        await env.submit(ctx, jobs)
        await env.wait_idle(JOB_CYCLES * size)
        await env.check_registers([ctx], [0])
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def doorbell_job_pending(dut):
    """A doorbell fault while one job runs and another is pending on a ring of 4."""
    env = await start(dut, 32, AxiProfile())
    params = params_for(env.build, 12, 2)
    await ready_slot(env, 0, params)
    env.place_limbs(region(0), random_limbs(rng_for(env, 32), params, 2))
    requests = Requests(env)
    ctx = 4
    label = "doorbell with a job pending"
    await env.setup_ring(ctx, ring_base(ctx), log2=2, bind=0, irq_enable=b.IRQ_FAULT | b.IRQ_DONE)
    await env.submit(ctx, [ntt_job(d.OP_NTT, 2, region(0), region(1)),
                           ntt_job(d.OP_NTT, 2, region(0), region(2))])
    await env.wait_busy(ctx)

    # Past the ring whether HEAD reads 0 or 1 by now
    pslverr = await env.write(b.ctx_reg(ctx, b.CTX_TAIL), 6, check_error=False)
    env.log.info("%s: PSLVERR %d", label, pslverr)
    await read_field(env, ctx, b.CTX_STATUS, d.CAUSE_DOORBELL << 8 | STATUS_FAULTED, label,
                     mask=0xFFFE)
    await read_field(env, ctx, b.CTX_TAIL, 2, f"{label}, TAIL in effect")

    # The running job finishes with its own outcome and the pending one waits
    await env.wait_idle(JOB_CYCLES * 2)
    await env.check_registers([ctx], [0])
    await expect_quiet(env, requests, env.cycle, label)
    await env.check_registers([ctx], [0])

    await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    await env.wait_idle(JOB_CYCLES * 2)
    await env.check_registers([ctx], [0])

    await env.submit(ctx, [ntt_job(d.OP_INTT, 2, region(1), region(3)),
                           ntt_job(d.OP_NTT, 1, region(0), region(4))])
    await env.wait_idle(JOB_CYCLES * 2)
    await env.finish()


# CLEAR_FAULT against a context fault

async def irq_rise(env, ctx, budget):
    """The first edge that samples the context's interrupt line high, None if none does."""
    for _ in range(budget):
        await FallingEdge(env.dut.clk_i)
        if int(env.dut.ctx_irq_o.value) >> ctx & 1:
            return env.cycle
    return None


async def fail_fetch_at(env, ctx, cycle):
    await ClockCycles(env.dut.clk_i, cycle - env.cycle)
    env.model.fetch_error(ctx)


async def clear_trial(env, kind, params, requests, trial, setup_at):
    """One fault met by ENABLE | CLEAR_FAULT at the setup cycle that setup_at(release) gives.

    Returns the cycles of the release, the write's setup and completing edges and the
    fault's cycle, or None if the trial could not get that far.
    """
    ctx = RACE_CTX
    base = ring_base(ctx)
    await env.reset()
    await ready_slot(env, 0, params)
    await env.setup_ring(ctx, base, log2=3, bind=0, irq_enable=b.IRQ_FAULT)
    destination = region(1 + trial)
    good = ntt_job(d.OP_NTT, 1, region(0), destination)
    if kind == "status":
        bad = ntt_job(d.OP_NTT, 1, region(0), destination)
        bad.flags = 1
        hold = Hold(base + d.STATUS_OFFSET, base + d.DESC_BYTES)
        env.write_holds[:] = [hold]
        env.read_holds.clear()
        jobs = [bad, good]
        fault = d.CAUSE_FIELD << 8 | STATUS_FAULTED
    else:
        hold = Hold(base, base + d.DESC_BYTES, resp=RESP_SLVERR, count=1)
        env.read_holds[:] = [hold]
        env.write_holds.clear()
        jobs = [good]
        fault = d.CAUSE_FETCH << 8 | STATUS_FAULTED

    rise = cocotb.start_soon(irq_rise(env, ctx, JOB_CYCLES))
    await env.submit(ctx, jobs)
    for _ in range(JOB_CYCLES):
        if hold.taken:
            break
        await ClockCycles(env.dut.clk_i, 1)
    else:
        rise.cancel()
        env.error(f"{kind} trial {trial}: the held transfer never came")
        return None
    release = env.cycle + RELEASE_LEAD
    hold.release(release)
    failing = None
    if kind == "fetch":
        failing = cocotb.start_soon(fail_fetch_at(env, ctx, release))

    setup = setup_at(release)
    complete, pslverr = await env.write_at(b.ctx_reg(ctx, b.CTX_CTRL),
                                           b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT, setup)
    line = await rise
    if failing is not None:
        await failing
    label = f"{kind} trial {trial}"
    if pslverr:
        env.error(f"{label}: CTRL write answered with PSLVERR")
    if line is None:
        env.error(f"{label}: IRQ_STATUS.FAULT never rose")
        return None
    fault_cycle = line + FAULT_FROM_LINE
    offset = complete - fault_cycle
    label = f"{label}, clear {offset:+d} cycles from the fault's cycle"

    # A clear completing at or before the fault's cycle leaves the fault recorded
    cleared = offset > 0
    env.model.apb_write(b.ctx_reg(ctx, b.CTX_CTRL),
                        b.CTRL_ENABLE | (b.CTRL_CLEAR_FAULT if cleared else 0))
    await ClockCycles(env.dut.clk_i, 16)
    status = await env.read(b.ctx_reg(ctx, b.CTX_STATUS), check=False)
    if status & 0xFF00 and not status & STATUS_FAULTED:
        env.error(f"{label}: STATUS 0x{status:04x} has a fault cause with FAULTED clear")
    expected = 0 if cleared else fault
    if status & ~STATUS_BUSY != expected:
        env.error(f"{label}: STATUS expected 0x{expected:04x} seen 0x{status:04x}")
    env.log.info("%s: STATUS 0x%04x", label, status)
    result = {"release": release, "setup": setup, "complete": complete, "fault": fault_cycle}
    if not cleared:
        if not await expect_quiet(env, requests, line + 1, label):
            # The next job ran behind the model's back, so we leave what it wrote out of
            # the memory check and let the next trial's reset bring the two together
            env.model.ignore += [(destination, destination + limb_bytes(12)),
                                 (base, base + 2 * d.DESC_BYTES)]
            return result
        await env.check_registers([ctx], [0])
        await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    await env.wait_idle(JOB_CYCLES)
    await env.check_registers([ctx], [0])
    return result


async def clear_sweep(dut, kind, seed):
    env = await start(dut, seed, AxiProfile())
    params = params_for(env.build, 12, 2)
    env.place_limbs(region(0), random_limbs(rng_for(env, seed), params, 1))
    requests = Requests(env)

    # A first run, cleared long after the fault, gives the fault's cycle and the write's
    # latency, and we aim every later write from them
    result = await clear_trial(env, kind, params, requests, 0, lambda release: release + 200)
    assert result is not None, env.errors[:4]
    timing = result
    env.log.info("%s: fault %d cycles after the release, write takes %d cycles", kind,
                 timing["fault"] - timing["release"], timing["complete"] - timing["setup"])

    reached = set()
    trial = 1
    for offset in OFFSETS:
        for _attempt in range(3):
            delay = timing["fault"] - timing["release"]
            latency = timing["complete"] - timing["setup"]
            result = await clear_trial(
                env, kind, params, requests, trial,
                lambda release, aim=offset: release + delay + aim - latency)
            trial += 1
            if result is None:
                break
            timing = result
            reached.add(result["complete"] - result["fault"])
            if result["complete"] - result["fault"] == offset:
                break
    missed = sorted(set(OFFSETS) - reached)
    if missed:
        env.error(f"{kind}: clear offsets {missed} were never reached")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def clear_fault_status_b(dut):
    """A FIELD fault whose status B is held, met by CLEAR_FAULT from 3 before to 5 after."""
    await clear_sweep(dut, "status", 33)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def clear_fault_fetch_error(dut):
    """A descriptor fetch answered with SLVERR, met by CLEAR_FAULT from 3 before to 5 after."""
    await clear_sweep(dut, "fetch", 34)
