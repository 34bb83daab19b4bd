"""Top-level tests of NTT jobs, faults, kill, reset and parameter commits."""

import json
import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import make_params, random_limbs, top_limbs
from agt_model.memory import limb_bytes

LONG = os.environ.get("AGT_NTT_RATE") == "1"
RING_BASE = 0x0000_1234_0000_0000
DATA_BASE = 0x0000_5678_0000_0000
REGION = 1 << 26

# Watchdogs in simulated time, 2.5 ns per cycle
SHORT_US = 2500
LONG_US = 25000

_params_cache = {}


def params_for(build, log_n, q_limbs, p_limbs=0, skip=0):
    key = (build.name, log_n, q_limbs, p_limbs, skip)
    if key not in _params_cache:
        _params_cache[key] = make_params(build, log_n, q_limbs, p_limbs, skip=skip)
    return _params_cache[key]


def ring_base(ctx):
    return RING_BASE + 0x1_0000 * ctx


def region(index):
    return DATA_BASE + REGION * index


def ntt_job(opcode, limbs, source, destination):
    return d.Descriptor(opcode=opcode, limbs=limbs, addr=[source, 0, destination, 0, 0, 0])


def rng_for(env, salt):
    return np.random.default_rng(env.seed * 1000 + salt)


async def start(dut, seed, profile=None):
    env = Env(dut, seed)
    await env.start(profile if profile is not None else AxiProfile.random())
    return env


async def ready_slot(env, slot, params):
    await env.program_slot(slot, params)
    await env.wait_commit(slot, 2000)


def job_cycles(env, count):
    """A generous bound for count limb transforms at the build's largest N."""
    return 40000 + count * 40000


@cocotb.test(timeout_time=SHORT_US, timeout_unit="us")
async def single_ntt(dut):
    """One NTT job from doorbell to status write-back, HEAD, COMPLETIONS and IRQ."""
    env = await start(dut, 1, AxiProfile())
    params = params_for(env.build, 12, 2)
    await ready_slot(env, 0, params)
    await env.write(b.REG_GLOBAL_IRQ_ENABLE, 1)
    source = random_limbs(rng_for(env, 1), params, 2)
    env.place_limbs(region(0), source)
    await env.setup_ring(0, ring_base(0), bind=0, irq_enable=b.IRQ_DONE)
    await env.submit(0, [ntt_job(d.OP_NTT, 2, region(0), region(1))])
    await env.wait_idle(job_cycles(env, 2))
    await env.check_registers()

    # W1C clears the line
    await env.write(b.ctx_reg(0, b.CTX_IRQ_STATUS), b.IRQ_DONE)
    await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_COMMIT)
    await ClockCycles(dut.clk_i, 4)
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def every_ring_degree(dut):
    """NTT then INTT at every N with one limb, and with the largest limb count at N=2^12."""
    env = await start(dut, 2)
    build = env.build
    rng = rng_for(env, 2)
    big = params_for(build, 12, build.q_limbs, build.p_limbs)
    await ready_slot(env, 0, big)
    await env.setup_ring(1, ring_base(1), log2=6, bind=0)
    jobs = []
    for log_n in range(build.log_n_min, build.log_n_max + 1):
        slot = log_n - build.log_n_min + 1
        params = params_for(build, log_n, 1)
        await ready_slot(env, slot, params)
    for log_n in range(build.log_n_min, build.log_n_max + 1):
        slot = log_n - build.log_n_min + 1
        params = params_for(build, log_n, 1)
        index = 3 * slot
        env.place_limbs(region(index), random_limbs(rng, params, 1))
        await env.write(b.ctx_reg(1, b.CTX_BIND), slot)
        await env.submit(1, [ntt_job(d.OP_NTT, 1, region(index), region(index + 1)),
                             ntt_job(d.OP_INTT, 1, region(index + 1), region(index + 2))])
        await env.wait_idle(job_cycles(env, 2))
        jobs.append(log_n)

    # Largest limb count on the N=2^12 slot
    total = build.q_limbs + build.p_limbs
    env.place_limbs(region(40), random_limbs(rng, big, total))
    await env.write(b.ctx_reg(1, b.CTX_BIND), 0)
    await env.submit(1, [ntt_job(d.OP_NTT, total, region(40), region(41)),
                         ntt_job(d.OP_INTT, total, region(41), region(42))])
    await env.wait_idle(job_cycles(env, total))
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def top_operands(dut):
    """Every coefficient q-1 at the largest NTT-friendly moduli, at the smallest and largest N."""
    env = await start(dut, 3)
    build = env.build
    await env.setup_ring(2, ring_base(2), bind=0)
    for slot, log_n in enumerate((build.log_n_min, build.log_n_max)):
        params = params_for(build, log_n, 2)
        await ready_slot(env, slot, params)
        base = 8 * slot
        env.place_limbs(region(base), top_limbs(params, 2))
        await env.write(b.ctx_reg(2, b.CTX_BIND), slot)
        await env.submit(2, [ntt_job(d.OP_NTT, 2, region(base), region(base + 1)),
                             ntt_job(d.OP_INTT, 2, region(base), region(base + 2)),
                             ntt_job(d.OP_INTT, 2, region(base + 1), region(base + 3))])
        await env.wait_idle(job_cycles(env, 6))
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def many_contexts(dut):
    """Contexts on different slots and ring degrees stream jobs at once."""
    env = await start(dut, 4)
    build = env.build
    rng = rng_for(env, 4)
    shapes = [(1, 12, 3), (5, 13, 2), (9, build.log_n_max, 1), (13, 12, 4)]
    for index, (ctx, log_n, limbs) in enumerate(shapes):
        params = params_for(build, log_n, limbs, skip=index)
        await ready_slot(env, index + 2, params)
        await env.setup_ring(ctx, ring_base(ctx), bind=index + 2)
    for index, (ctx, log_n, limbs) in enumerate(shapes):
        params = params_for(build, log_n, limbs, skip=index)
        base = 8 * index
        env.place_limbs(region(base), random_limbs(rng, params, limbs))
        env.place_limbs(region(base + 3), random_limbs(rng, params, limbs))
        tail = env.queue_jobs(ctx, [ntt_job(d.OP_NTT, limbs, region(base), region(base + 1)),
                                    ntt_job(d.OP_INTT, limbs, region(base + 1), region(base + 2)),
                                    ntt_job(d.OP_INTT, limbs, region(base + 3), region(base + 3))])
        await env.write(b.ctx_reg(ctx, b.CTX_TAIL), tail)
    await env.wait_idle(job_cycles(env, 12))
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def ring_degree_switch(dut):
    """One context goes from the largest N to N=2^12 between back-to-back jobs."""
    env = await start(dut, 5)
    build = env.build
    rng = rng_for(env, 5)
    large = params_for(build, build.log_n_max, 2)
    small = params_for(build, 12, 2, skip=3)
    await ready_slot(env, 6, large)
    await ready_slot(env, 7, small)
    env.place_limbs(region(0), random_limbs(rng, large, 2))
    env.place_limbs(region(2), random_limbs(rng, small, 2))
    await env.setup_ring(2, ring_base(2), bind=6)

    # Rebind while the first job runs
    await env.submit(2, [ntt_job(d.OP_NTT, 2, region(0), region(1)),
                         ntt_job(d.OP_NTT, 2, region(2), region(3))])
    await env.wait_busy(2)
    await env.write(b.ctx_reg(2, b.CTX_BIND), 7)
    await env.wait_idle(job_cycles(env, 4))

    # Commit a N=2^12 set into the running job's slot
    await env.write(b.ctx_reg(2, b.CTX_BIND), 6)
    await env.submit(2, [ntt_job(d.OP_INTT, 2, region(1), region(4)),
                         ntt_job(d.OP_INTT, 2, region(3), region(5))])
    await env.wait_busy(2)
    await env.program_slot(6, small)
    await env.wait_idle(job_cycles(env, 4))
    await env.finish()


BAD_CASES = [
    ("keyswitch_alpha_zero", {"opcode": d.OP_KEYSWITCH}),
    ("opcode_zero", {"opcode": 0x00}),
    ("opcode_unknown", {"opcode": 0xC3}),
    ("slot", {"bind": 9}),
    ("field_limbs_zero", {"limbs": 0}),
    ("field_limbs_over", {"limbs": 3}),
    ("field_flags", {"flags": 1}),
    ("field_alpha", {"alpha": 2}),
    ("field_galois", {"galois": 5}),
    ("align_source", {"source": 0x200}),
    ("align_destination", {"destination": 0x40}),
    ("align_high", {"destination_high": True}),
    ("opcode_over_slot", {"opcode": 0xC3, "bind": 9}),
    ("slot_over_field", {"bind": 9, "limbs": 0}),
    ("field_over_align", {"flags": 1, "source": 0x200}),
]


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def bad_descriptors(dut):
    """Each fault cause and precedence, the fault record, CLEAR_FAULT and an exact next job."""
    env = await start(dut, 7)
    build = env.build
    rng = rng_for(env, 7)
    params = params_for(build, 12, 2)
    await ready_slot(env, 1, params)
    ctx = 3
    await env.setup_ring(ctx, ring_base(ctx), log2=3, bind=1)
    for index, (name, case) in enumerate(BAD_CASES):
        source = region(4 * index)
        destination = region(4 * index + 1)
        env.place_limbs(source, random_limbs(rng, params, 2))
        bad = ntt_job(case.get("opcode", d.OP_NTT), case.get("limbs", 2),
                      source + case.get("source", 0), destination + case.get("destination", 0))
        bad.flags = case.get("flags", 0)
        bad.alpha = case.get("alpha", 0)
        bad.galois = case.get("galois", 0)
        if case.get("destination_high"):
            bad.addr[2] = destination | 1 << 48
        good = ntt_job(d.OP_NTT, 2, source, region(4 * index + 2))
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), case.get("bind", 1))
        await env.submit(ctx, [bad, good])
        await env.wait_idle(job_cycles(env, 2))
        env.log.info("bad descriptor case %s", name)
        await env.check_registers()
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), 1)
        await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
        await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        await env.wait_idle(job_cycles(env, 2))
        await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset with jobs in flight, an APB access held through reset, then an exact job."""
    env = await start(dut, 8)
    build = env.build
    rng = rng_for(env, 8)
    params = params_for(build, build.log_n_max, 2)
    await ready_slot(env, 0, params)
    await env.setup_ring(0, ring_base(0), bind=0)
    await env.setup_ring(4, ring_base(4), bind=0)
    env.place_limbs(region(0), random_limbs(rng, params, 2))
    await env.submit(0, [ntt_job(d.OP_NTT, 2, region(0), region(1))] * 3)
    await env.submit(4, [ntt_job(d.OP_INTT, 2, region(0), region(2))] * 2)
    await ClockCycles(dut.clk_i, 3000)

    # The read starts while rst_ni is low and must complete after release
    reset = cocotb.start_soon(env.reset(cycles=12))
    await ClockCycles(dut.clk_i, 3)
    value = await env.read(b.REG_ID)
    await reset
    if value != b.ID_VALUE:
        env.error(f"ID read through reset returned 0x{value:x}")
    await env.check_registers()

    small = params_for(build, 12, 2, skip=1)
    await ready_slot(env, 0, small)
    await env.setup_ring(0, ring_base(0) + 0x2000, bind=0)
    env.place_limbs(region(4), random_limbs(rng, small, 2))
    await env.submit(0, [ntt_job(d.OP_NTT, 2, region(4), region(5))])
    await env.wait_idle(job_cycles(env, 2))
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def mixed_set_refused(dut):
    """Shadow writes are refused while a commit waits for a long job to release the slot."""
    env = await start(dut, 9)
    build = env.build
    rng = rng_for(env, 9)
    old = params_for(build, build.log_n_max, 4)
    first = params_for(build, 13, 3, skip=4)
    second = params_for(build, 12, 5, skip=8)
    await ready_slot(env, 3, old)
    ctx = 4
    await env.setup_ring(ctx, ring_base(ctx), bind=3)
    env.place_limbs(region(0), random_limbs(rng, old, 4))
    env.place_limbs(region(2), random_limbs(rng, first, 3))
    await env.submit(ctx, [ntt_job(d.OP_NTT, 4, region(0), region(1)),
                           ntt_job(d.OP_NTT, 3, region(2), region(3))])
    await env.wait_busy(ctx)

    await env.program_slot(3, first)
    await env.read(b.slot_reg(3, b.SLOT_COMMIT))
    await env.read(b.slot_reg(3, b.SLOT_REFCOUNT))
    await env.program_slot(3, second, commit=False)
    await env.write(b.slot_reg(3, b.SLOT_COMMIT), 1)
    await env.read(b.slot_reg(3, b.SLOT_LOG_N))
    await env.read(b.slot_reg(3, b.SLOT_LIMBS))

    # The commit must complete within N/32 + 200 cycles of the holding job's end
    while not any(end[0] == ctx and end[1].entry == 0 for end in env.ends):
        await RisingEdge(dut.clk_i)
    released = [end[4] for end in env.ends if end[0] == ctx and end[1].entry == 0][0]
    await env.wait_commit(3, 4000)
    bound = (1 << build.log_n_max) // 32 + 200
    env.log.info("commit completed %d cycles after the status B", env.cycle - released)
    if env.cycle - released > bound + 50:
        env.error(f"commit took {env.cycle - released} cycles after the holding job, "
                  f"bound {bound}")
    await env.wait_idle(job_cycles(env, 8))
    await env.read(b.slot_reg(3, b.SLOT_LOG_N))
    await env.read(b.slot_reg(3, b.SLOT_LIMBS))
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def short_job_behind_commit(dut):
    """A slot commits at the holding job's end, before that job's status write completes.

    The holding job's status B is held back for 3000 cycles. The commit must be
    visible within N/32 + 200 cycles of the job's last data B and before that
    status B, the registers must show it, the slot can be rewritten and
    committed again at once, and very short jobs queued behind each commit run
    under its epoch.
    """
    env = await start(dut, 14, AxiProfile.fixed(200))
    rng = rng_for(env, 14)
    build = env.build
    old = params_for(build, 13, 2)
    new = params_for(build, 12, 1, skip=5)
    newer = params_for(build, 12, 1, skip=9)
    await ready_slot(env, 3, old)
    await env.write(b.REG_GLOBAL_IRQ_ENABLE, b.GLOBAL_IRQ_COMMIT)
    holder, waiter = 4, 5
    await env.setup_ring(holder, ring_base(holder), bind=3)
    await env.setup_ring(waiter, ring_base(waiter), bind=3)
    env.place_limbs(region(0), random_limbs(rng, old, 2))
    env.place_limbs(region(2), random_limbs(rng, new, 1))
    env.place_limbs(region(3), random_limbs(rng, newer, 1))
    hold = ntt_job(d.OP_NTT, 2, region(0), region(1))
    status = ring_base(holder) + 64 * env.model.contexts[holder].tail + d.STATUS_OFFSET
    env.delay_ranges.append((status, status + 8, 3000))
    destination = (region(1), region(1) + 2 * limb_bytes(13))
    last_data_b = []
    env.b_watch = lambda start, end: last_data_b.append(env.cycle) \
        if start < destination[1] and destination[0] < end else None
    await env.submit(holder, [hold])
    await env.wait_busy(holder)

    # First commit, with a one-limb job of another context queued behind it
    await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_COMMIT)
    await env.program_slot(3, new)
    short = d.Descriptor(opcode=d.OP_ADD, limbs=1, addr=[region(2), region(2), region(4), 0, 0, 0])
    await env.submit(waiter, [short])
    while int(dut.global_irq_o.value) == 0:
        await RisingEdge(dut.clk_i)
    committed = env.cycle
    holder_done = any(end[0] == holder for end in env.ends)
    bound = (1 << 12) // 32 + 200
    env.log.info("commit visible %d cycles after the holding job's last data B",
                 committed - last_data_b[-1] if last_data_b else -1)
    if holder_done:
        env.error("the commit waited for the holding job's status write")
    if not last_data_b or committed - last_data_b[-1] > bound:
        env.error(f"commit not within {bound} cycles of the holding job's last data B")

    # The status B of the holding job is still outstanding
    await ClockCycles(dut.clk_i, 100)
    await env.read(b.slot_reg(3, b.SLOT_COMMIT))
    await env.read(b.slot_reg(3, b.SLOT_EPOCH))
    await env.read(b.slot_reg(3, b.SLOT_ACTIVE_LOG_N))
    await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_COMMIT)
    await env.program_slot(3, newer)
    second = d.Descriptor(opcode=d.OP_ADD, limbs=1, addr=[region(3), region(3), region(5), 0, 0,
                                                           0])
    await env.submit(waiter, [second])
    if any(end[0] == holder for end in env.ends):
        env.error("the holding job's status B came before the second commit was written")
    await env.wait_idle(job_cycles(env, 4))
    await env.read(b.slot_reg(3, b.SLOT_EPOCH))
    env.b_watch = None
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def kill_contexts(dut):
    """Kill of an idle context and of one with a running job, then an exact next job."""
    env = await start(dut, 10)
    build = env.build
    rng = rng_for(env, 10)
    params = params_for(build, build.log_n_max, 3)
    await ready_slot(env, 2, params)

    # Idle context
    await env.setup_ring(6, ring_base(6), bind=2)
    await env.write(b.ctx_reg(6, b.CTX_CTRL), b.CTRL_KILL)
    await ClockCycles(dut.clk_i, 20)
    await env.check_registers()

    # Running job, with a second one queued behind it
    ctx = 7
    await env.setup_ring(ctx, ring_base(ctx), bind=2)
    env.place_limbs(region(0), random_limbs(rng, params, 3))
    await env.submit(ctx, [ntt_job(d.OP_NTT, 3, region(0), region(1)),
                           ntt_job(d.OP_NTT, 3, region(0), region(2))])
    await env.wait_busy(ctx)
    await ClockCycles(dut.clk_i, 500)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_KILL)
    if env.model.contexts[ctx].killing:
        await env.write(b.ctx_reg(ctx, b.CTX_TAIL), 3)
    else:
        env.log.warning("kill ended before the TAIL write could test the refusal")
    await env.wait_idle(job_cycles(env, 3))
    await env.check_registers()

    # Both contexts run again from entry 0
    for killed in (6, ctx):
        await env.write(b.ctx_reg(killed, b.CTX_IRQ_STATUS), b.IRQ_KILLED)
        await env.write(b.ctx_reg(killed, b.CTX_CTRL), b.CTRL_ENABLE)
    await env.submit(6, [ntt_job(d.OP_NTT, 1, region(0), region(3))])
    await env.submit(ctx, [ntt_job(d.OP_INTT, 3, region(0), region(4))])
    await env.wait_idle(job_cycles(env, 4))
    await env.finish()


@cocotb.test(timeout_time=LONG_US * 4, timeout_unit="us")
async def ntt_rate(dut):
    """Back-to-back limb transforms at the largest N, timed from doorbell to status write."""
    output = Path(os.environ.get("AGT_RESULTS_DIR", ".")) / "ntt_rate.json"
    output.unlink(missing_ok=True)
    env = await start(dut, 11, AxiProfile.fixed(200))
    build = env.build
    rng = rng_for(env, 11)
    log_n = build.log_n_max if LONG else build.log_n_min
    limbs = int(os.environ.get("AGT_NTT_RATE_LIMBS", "8")) if LONG else 2
    params = params_for(build, log_n, limbs)
    await ready_slot(env, 0, params)
    await env.setup_ring(0, ring_base(0), bind=0)
    env.place_limbs(region(0), random_limbs(rng, params, limbs))
    figures = {}
    for direction, opcode, source, destination in (("fwd", d.OP_NTT, 0, 1),
                                                   ("inv", d.OP_INTT, 1, 2)):
        await env.submit(0, [ntt_job(opcode, limbs, region(source), region(destination))])
        doorbell = env.cycle
        await env.wait_idle(job_cycles(env, limbs), settle=4)
        # A job that faulted or was refused measures nothing
        status = env.ends[-1][2]
        assert status is not None and status & 0xFF == d.CODE_DONE, \
            f"{direction} job of {limbs} limbs did not complete: {status}"
        cycles = env.ends[-1][3] - doorbell
        size = 1 << log_n
        utilization = limbs * size // 2 * log_n / (build.butterflies * cycles)
        figures[direction] = {"N": size, "limbs": limbs, "cycles": cycles,
                              "utilization": utilization}
        print(f"NTT_RATE_TOP build={build.name} dir={direction} N={size} limbs={limbs} "
              f"utilization={100 * utilization:.2f}%")

    # Per-limb rate without the job's fill and drain, from a job of two limbs less
    if LONG:
        await env.submit(0, [ntt_job(d.OP_NTT, limbs - 2, region(0), region(3))])
        doorbell = env.cycle
        await env.wait_idle(job_cycles(env, limbs), settle=4)
        extra = figures["fwd"]["cycles"] - (env.ends[-1][3] - doorbell)
        steady = 2 * size // 2 * log_n / (build.butterflies * extra)
        print(f"NTT_RATE_TOP build={build.name} dir=fwd-per-limb N={size} limbs=2 "
              f"utilization={100 * steady:.2f}%")
    await env.finish()
    output.write_text(json.dumps(figures))


@cocotb.test(timeout_time=SHORT_US, timeout_unit="us")
async def register_map(dut):
    """Reset values, read-write fields, refusals and unmapped addresses."""
    env = await start(dut, 12, AxiProfile())
    build = env.build
    last = build.contexts - 1
    env.contexts_used.update({0, last})
    env.slots_used.update({0, 15})
    for address in range(0, 0x2C, 4):
        await env.read(address)
    for ctx in (0, last):
        for offset in range(0, 0x40, 4):
            await env.read(b.ctx_reg(ctx, offset))
    for slot in (0, 15):
        for offset in range(0, 0x40, 4):
            await env.read(b.slot_reg(slot, offset))
    for address in (0x0FC, 0x0100, 0x1000 + 0x40 * build.contexts, 0x2000, 0x3FFC, 0x4400,
                    0x8000, 0xFFFC):
        await env.read(address)
        await env.write(address, 0x1)

    # Global fields
    for value in (1, 0, 3, 2):
        await env.write(b.REG_PF_MODE, value)
        await env.read(b.REG_PF_MODE)
    await env.write(b.REG_PF_MODE, 1, strb=0x1)
    await env.write(b.REG_GLOBAL_IRQ_ENABLE, 0x7)
    await env.read(b.REG_GLOBAL_IRQ_ENABLE)
    for address in (b.REG_ID, b.REG_VERSION, b.REG_BUILD0, b.REG_BUILD1):
        await env.write(address, 0)
        await env.read(address)
    await env.write(b.REG_ECC_CORRECTED, 5)
    await env.read(b.REG_ECC_CORRECTED)

    # Context fields
    ctx = last
    await env.write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), 0xFFFFFFFF)
    await env.write(b.ctx_reg(ctx, b.CTX_RING_BASE_HI), 0xFFFF)
    for value in (0, 13, 15, 12, 1):
        await env.write(b.ctx_reg(ctx, b.CTX_RING_LOG2), value)
    await env.write(b.ctx_reg(ctx, b.CTX_BIND), 0xF)
    await env.write(b.ctx_reg(ctx, b.CTX_IRQ_ENABLE), 0x7)
    for offset in (b.CTX_HEAD, b.CTX_STATUS, b.CTX_FAULT_ADDR_LO, b.CTX_FAULT_ADDR_HI,
                   b.CTX_COMPLETIONS):
        await env.write(b.ctx_reg(ctx, offset), 1)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
    await env.write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), 0x1000)
    await env.write(b.ctx_reg(ctx, b.CTX_RING_LOG2), 3)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), 0)
    for offset in range(0, 0x34, 4):
        await env.read(b.ctx_reg(ctx, offset))

    # Slot fields and the constant window
    slot = 15
    for value in (11, build.log_n_max + 1, 31, build.log_n_max):
        await env.write(b.slot_reg(slot, b.SLOT_LOG_N), value)
    for value in (0x0000, 0x0100, build.q_limbs + 1, (build.p_limbs + 1) << 8 | 1,
                  build.p_limbs << 8 | build.q_limbs):
        await env.write(b.slot_reg(slot, b.SLOT_LIMBS), value)
    await env.write(b.slot_reg(slot, b.SLOT_PLAIN_T_LO), 0x89ABCDEF)
    await env.write(b.slot_reg(slot, b.SLOT_PLAIN_T_HI), 0x01234567)
    for index in (build.limbs_max, 5 << 8, 7 << 8, build.limbs_max - 1 | 4 << 8):
        await env.write(b.slot_reg(slot, b.SLOT_WIN_INDEX), index)
    await env.write(b.slot_reg(slot, b.SLOT_WIN_DATA_LO), 0x76543210)
    await env.write(b.slot_reg(slot, b.SLOT_WIN_DATA_HI), 0xA)
    await env.write(b.slot_reg(slot, b.SLOT_WIN_INDEX), 1 << 8)
    await env.write(b.slot_reg(slot, b.SLOT_WIN_DATA_LO), 0xFFFFFFFF)
    await env.write(b.slot_reg(slot, b.SLOT_WIN_DATA_HI), 0x3F)
    for index in (1 << 8, build.limbs_max - 1 | 4 << 8, 0):
        await env.write(b.slot_reg(slot, b.SLOT_WIN_INDEX), index)
        for offset in range(0, 0x30, 4):
            await env.read(b.slot_reg(slot, offset))
    for offset in (b.SLOT_EPOCH, b.SLOT_REFCOUNT, b.SLOT_ACTIVE_LOG_N, b.SLOT_ACTIVE_LIMBS):
        await env.write(b.slot_reg(slot, offset), 1)
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def status_write_error(dut):
    """SLVERR on the status write-back of a done job and of a killed job."""
    env = await start(dut, 13)
    build = env.build
    rng = rng_for(env, 13)
    params = params_for(build, build.log_n_max, 2)
    await ready_slot(env, 0, params)
    env.place_limbs(region(0), random_limbs(rng, params, 2))

    # Done job: the context faults with cause STATUS and the descriptor is consumed
    ctx = 8
    await env.setup_ring(ctx, ring_base(ctx), bind=0)
    status = ring_base(ctx) + d.STATUS_OFFSET
    env.error_ranges.append((status, status + 8, "write"))
    await env.submit(ctx, [ntt_job(d.OP_NTT, 1, region(0), region(1)),
                           ntt_job(d.OP_NTT, 1, region(0), region(2))])
    await env.wait_idle(job_cycles(env, 2))
    env.contexts_used.discard(ctx)
    await env.read(b.ctx_reg(ctx, b.CTX_STATUS))
    await env.read(b.ctx_reg(ctx, b.CTX_HEAD))
    env.error_ranges.clear()
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    await env.wait_idle(job_cycles(env, 2))
    await env.read(b.ctx_reg(ctx, b.CTX_STATUS))
    await env.read(b.ctx_reg(ctx, b.CTX_HEAD))

    # Killed job: the B response ends the kill whatever its code
    ctx = 9
    await env.setup_ring(ctx, ring_base(ctx), bind=0)
    status = ring_base(ctx) + d.STATUS_OFFSET
    env.error_ranges.append((status, status + 8, "write"))
    await env.submit(ctx, [ntt_job(d.OP_NTT, 2, region(0), region(3))])
    await env.wait_busy(ctx)
    await ClockCycles(dut.clk_i, 300)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_KILL)
    await env.wait_idle(job_cycles(env, 2))
    env.error_ranges.clear()
    await env.check_registers()
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
    await env.submit(ctx, [ntt_job(d.OP_INTT, 2, region(0), region(4))])
    await env.wait_idle(job_cycles(env, 2))
    await env.finish()


@cocotb.test(timeout_time=LONG_US, timeout_unit="us")
async def stale_prefetch(dut):
    """A job writes the buffer right after an earlier job's source, and a third job reads it."""
    env = await start(dut, 14)
    build = env.build
    rng = rng_for(env, 14)
    params = params_for(build, 12, 2)
    await ready_slot(env, 0, params)
    await env.setup_ring(10, ring_base(10), log2=2, bind=0)
    span = 2 * limb_bytes(12)
    for mode in (2, 1, 0):
        await env.write(b.REG_PF_MODE, mode)
        base = region(4 * mode)
        following = base + span
        env.place_limbs(base, random_limbs(rng, params, 2))
        env.place_limbs(following, random_limbs(rng, params, 2))
        env.place_limbs(region(20), random_limbs(rng, params, 2))
        await env.submit(10, [ntt_job(d.OP_NTT, 2, base, region(4 * mode + 1)),
                              ntt_job(d.OP_NTT, 2, region(20), following),
                              ntt_job(d.OP_INTT, 2, following, region(4 * mode + 2))])
        await env.wait_idle(job_cycles(env, 6))
    await env.finish()
