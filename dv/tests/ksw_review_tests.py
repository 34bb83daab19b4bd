"""Review cases of the KEYSWITCH streaming schedule, against the model."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ksw_tests import (STREAM_LATENCY, TIMEOUT_US, KeyBuilder, Stream, alu_wait_bound,
                       check_kill_requests, destination_failures, digit_shapes,
                       keyswitch_cycles, kill_setup, kill_write, mid_job_keyswitch, reads_in,
                       run_phase, serialize_apb, stop_bound, wait_victim)
from ops_tests import background, prepare, ring_base, settle

# Workspace limb and block of MID_JOB_SHAPE that the first ModDown reads first.
# Digit 0 writes accumulator limb 2 of component 0, an own limb of digit 1, and
# the MODSWITCH pass of limb 2 reads it back.
OWN_ACCUMULATOR_LIMB = 2
MID_PASS_BLOCK = 5

# Extra latency of the block a stalled pass waits for
STALL_CYCLES = 20000

# Cycles from that block's AR to the kill, long enough for the pass to reach it
STALL_SETTLE = 3000

# Extra latency of a block in the middle of every key and accumulator limb
LATE_CYCLES = 3000
LATE_BLOCK = 9


# Plans


def dirty_workspace(builder, params, job):
    """Fills the job's workspace with random 36-bit values, which the job must never read.

    Unwritten memory reads as zero, so a MAC in place of the first write of an
    accumulator limb would go unseen on a fresh workspace.
    """
    limbs = 2 * (job.limbs + params.p_limbs)
    values = builder.rng.integers(0, 1 << 36, (limbs, 1 << params.log_n), dtype=np.uint64)
    builder.plan.placements.append((job.addr[5], values))


def digits_alone_plan(build):
    """dnum 1 to 4 at N = 2^12, one KEYSWITCH at a time beside another context's jobs."""
    builder = KeyBuilder(build, 431)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    for index, (log_n, q_limbs, p_limbs, alpha, limbs) in enumerate(digit_shapes()):
        params = builder.shape_params(log_n, q_limbs, p_limbs, skip=index)
        builder.new_phase({1: builder.slot(params), 3: plain_slot})
        background(builder, plain, 3, 1)
        job = builder.keyswitch(1, params, alpha, limbs, top=index % 2 == 1,
                                name=f"dnum {-(-q_limbs // alpha)} alone")
        dirty_workspace(builder, params, job)
        background(builder, plain, 3, 2)
    return builder.plan


# Edge shapes, (log N, Q, K, alpha, l, destination that takes the source's address)
EDGE_SHAPES = [(12, 4, 1, 1, 4, None), (12, 4, 1, 1, 1, None), (12, 8, 2, 2, 7, 3),
               (12, 3, 4, 4, 3, 2), (12, 5, 2, 2, 5, None)]


def edge_shapes_plan(build):
    """Single-limb digits, one special limb, l = 1, a one-limb last digit and alpha above l.

    alpha = K = 1 converts every digit from one input to the one special limb,
    l = 1 leaves ModDown one output, l = 7 of Q = 8 ends in a digit of one limb
    in place of ADDR3, and alpha = 4 above l = Q = 3 runs one digit whose last
    conversion group holds special limbs, in place of ADDR2.
    """
    builder = KeyBuilder(build, 433)
    plain = builder.shape_params(12, 2, 0, skip=9)
    plain_slot = builder.slot(plain)
    for index, (log_n, q_limbs, p_limbs, alpha, limbs, in_place) in enumerate(EDGE_SHAPES):
        params = builder.shape_params(log_n, q_limbs, p_limbs, skip=index)
        builder.new_phase({1: builder.slot(params), 3: plain_slot})
        background(builder, plain, 3, 1)
        job = builder.keyswitch(1, params, alpha, limbs, in_place=in_place,
                                name=f"Q={q_limbs} K={p_limbs} alpha={alpha} l={limbs}")
        dirty_workspace(builder, params, job)
        background(builder, plain, 3, 1)
    return builder.plan


# Shape whose table takes three limbs, (log N, Q, K, alpha, l)
TABLE_SHAPE = (12, 16, 16, 4, 16)


def table_limbs_plan(build):
    """A table of three limbs: l = Q = 16, K = 16, dnum 4, 152 records at N = 2^12."""
    builder = KeyBuilder(build, 434)
    plain = builder.shape_params(12, 2, 0, skip=9)
    log_n, q_limbs, p_limbs, alpha, limbs = TABLE_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=5)
    builder.new_phase({1: builder.slot(params), 3: builder.slot(plain)})
    background(builder, plain, 3, 1)
    job = builder.keyswitch(1, params, alpha, limbs, name=f"l=Q={limbs} K={p_limbs} alpha={alpha}")
    dirty_workspace(builder, params, job)
    background(builder, plain, 3, 2)
    return builder.plan


# Shape with more outputs per phase than the ring has buffers, (log N, Q, K, alpha, l)
RING_SHAPE = (12, 12, 4, 4, 10)


def ring_release_plan(build):
    """One KEYSWITCH whose output phases wrap the conversion ring."""
    builder = KeyBuilder(build, 432)
    log_n, q_limbs, p_limbs, alpha, limbs = RING_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=4)
    builder.new_phase({1: builder.slot(params)})
    job = builder.keyswitch(1, params, alpha, limbs, name=f"l={limbs} of Q={q_limbs} alpha={alpha}")
    dirty_workspace(builder, params, job)
    return builder.plan


PLANS = {"ksw_review_digits_alone": digits_alone_plan,
         "ksw_review_edge_shapes": edge_shapes_plan,
         "ksw_review_table_limbs": table_limbs_plan,
         "ksw_review_ring_release": ring_release_plan}


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


# Cases


async def plan_phases(dut, name, seed):
    """A plan of one KEYSWITCH per phase beside another context, random memory timing.

    Each KEYSWITCH starts on a workspace of random values. It must match the
    model and pass the decryption check, and the other context's jobs must
    match the model.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    plan = PLANS[name](env.build)
    await prepare(env, plan)
    for number, phase in enumerate(plan.phases):
        names = [job.name for job in phase.jobs if job.descriptor.opcode == d.OP_KEYSWITCH]
        await run_phase(env, plan, phase, f"{names[0]}, phase {number}")
    await env.finish()


async def ring_release(dut, seed):
    """Ring buffers under stalled passes: one block of every key and accumulator limb is late.

    Each output phase of RING_SHAPE has 10 to 12 threads, so ring buffers are
    reused within the phase. Block 9 of every key limb of component 1 and of
    every workspace limb answers 3,000 cycles late, so the last pass of an
    output thread, which reads the thread's ring buffer, stalls at the head of
    agt_alu while agt_bconv could convert into a buffer. A buffer released
    before that pass completes would be overwritten under it (rule 3). The job
    must match the model and pass the decryption check.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    plan = ring_release_plan(env.build)
    job = plan.phases[0].jobs[0].descriptor
    params = plan.slots[plan.phases[0].binds[1]]
    await prepare(env, plan)
    step = limb_bytes(params.log_n)
    digits = -(-params.q_limbs // job.alpha)
    key_limbs = params.q_limbs + params.p_limbs
    late = [job.addr[4] + ((2 * digit + 1) * key_limbs + limb) * step
            for digit in range(digits) for limb in range(key_limbs)]
    late += [job.addr[5] + limb * step for limb in range(2 * (job.limbs + params.p_limbs))]
    for limb_start in late:
        start = limb_start + LATE_BLOCK * BLOCK_BYTES
        env.read_delay_ranges.append((start, start + BLOCK_BYTES, LATE_CYCLES))
    start = env.cycle
    await run_phase(env, plan, plan.phases[0], "KEYSWITCH with late key and accumulator blocks")
    if not env.delayed_reads:
        env.error("no read was delayed, so the case was not reached")
    print(f"KSW_REVIEW_RING_RELEASE build={env.build.name} cycles={env.cycle - start} "
          f"delayed_reads={env.delayed_reads} delay={LATE_CYCLES}")
    await env.finish()


async def add_alone(env, stream):
    """The longest of two ADD jobs of the stream's context on an otherwise idle block."""
    lengths = []
    for _ in range(2):
        ends = len(env.ends)
        await env.submit(stream.ctx, [stream.next_job()])
        doorbell = env.cycle
        end = await wait_victim(env, stream.ctx, ends, 100000, "ADD on an idle block")
        lengths.append(end[3] - doorbell)
        await settle(env, 100000, "ADD on an idle block")
    return max(lengths)


async def rerun_exact(env, case, label):
    """The same KEYSWITCH again, which must end done and match the model."""
    victim, job = case["victim"], case["job"]
    ends = len(env.ends)
    await env.submit(victim, [job])
    end = await wait_victim(env, victim, ends, case["budget"], label)
    if d.decode_status(end[1].status)["code"] != d.CODE_DONE:
        env.error(f"{label}: status {d.decode_status(end[1].status)}")
    message = case["check"](env.memory)
    if message:
        env.error(f"{label}: {message}")
    for failure in destination_failures(env, job, case["params"], label):
        env.error(failure)


def own_accumulator_block(case):
    step = limb_bytes(case["params"].log_n)
    return case["job"].addr[5] + OWN_ACCUMULATOR_LIMB * step + MID_PASS_BLOCK * BLOCK_BYTES


async def accumulator_error(dut, seed):
    """SLVERR on the accumulator read stream of a ModDown pass, with another context's ADD
    queued.

    The block is in the accumulator limb that the first ModDown reads back first.
    An ADD of context 2 is submitted at that block's AR. The job must end with
    READ and the block's address in FAULT_ADDR (Key switching, Streams), the
    ADD must wait at most four agt_alu tasks at the largest N beyond its time
    alone, and the same KEYSWITCH must then run exactly.
    """
    env, watch, stream, case = await kill_setup(dut, seed, (d.OP_ADD,))
    build = env.build
    victim, job = case["victim"], case["job"]
    label = "SLVERR on an accumulator block in mid-pass"
    alone = await add_alone(env, stream)
    block = own_accumulator_block(case)
    env.error_ranges.append((block, block + BLOCK_BYTES, "read"))
    ends = len(env.ends)
    await env.submit(victim, [job])
    await watch.wait(reads_in(block, block + BLOCK_BYTES), case["budget"], label)
    model_job = env.model.contexts[victim].job
    if model_job is None:
        raise AssertionError(f"{label}: the KEYSWITCH ended before the error")
    # The model does not foresee workspace read errors, so the test sets the cause
    model_job.cause, model_job.fault_addr = d.CAUSE_READ, block
    env.model.ignore += env.model.destination_ranges(model_job)
    add_ends = len(env.ends)
    await env.submit(stream.ctx, [stream.next_job()])
    add_doorbell = env.cycle
    end = await wait_victim(env, victim, ends, case["budget"], label)
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (d.CODE_FAULT, d.CAUSE_READ):
        env.error(f"{label}: status {status}, intended fault with cause READ")
    add_end = await wait_victim(env, stream.ctx, add_ends, 100000, "ADD queued at the error")
    wait = add_end[3] - add_doorbell - alone
    if wait > alu_wait_bound(build):
        env.error(f"{label}: the ADD waited {wait} cycles beyond its {alone} alone, above "
                  f"{alu_wait_bound(build)}")
    env.error_ranges.clear()
    low = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_LO))
    high = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_HI))
    if low | high << 32 != block:
        env.error(f"{label}: FAULT_ADDR 0x{low | high << 32:x}, intended 0x{block:x}")
    await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
    await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")
    await rerun_exact(env, case, f"the job after the {label}")
    await settle(env, 100000, "the last jobs")
    print(f"KSW_REVIEW_ACCUMULATOR_ERROR build={build.name} add_alone={alone} wait={wait} "
          f"wait_bound={alu_wait_bound(build)}")
    await env.check_registers()
    await env.finish()


async def stalled_kill(dut, seed):
    """A kill while a MAC pass stalls at the head of agt_alu on a late accumulator block.

    The block answers 20,000 cycles late, and the kill comes 3,000 cycles after
    its AR, with an ADD of context 2 submitted in the same cycle. Once the kill
    closes the pass's streams, the pass ends within one ALU pass (Key switching,
    Streams), so the ADD must wait at most four agt_alu tasks at the largest N
    beyond its time alone. The kill must end within the stop bound with the
    late block counted in the memory term, the job may request nothing of its
    operands more than KILL_REQUEST_STOP cycles after the kill edge, and the
    same job must then run exactly.
    """
    env, watch, stream, case = await kill_setup(dut, seed, (d.OP_ADD,))
    build = env.build
    victim, job = case["victim"], case["job"]
    label = "kill of a pass stalled on a late accumulator block"
    alone = await add_alone(env, stream)
    block = own_accumulator_block(case)
    env.read_delay_ranges.append((block, block + BLOCK_BYTES, STALL_CYCLES))
    ends = len(env.ends)
    await env.submit(victim, [job])
    await watch.wait(reads_in(block, block + BLOCK_BYTES), case["budget"], label)
    await ClockCycles(dut.clk_i, STALL_SETTLE)
    if env.model.contexts[victim].job is None:
        raise AssertionError(f"{label}: the KEYSWITCH ended before the kill")
    add_ends = len(env.ends)
    await env.submit(stream.ctx, [stream.next_job()])
    add_doorbell = env.cycle
    killed = await kill_write(env, victim)
    end = await wait_victim(env, victim, ends, case["budget"] + STALL_CYCLES, label)
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (d.CODE_KILLED, d.CAUSE_KILL):
        env.error(f"{label}: status {status}, intended killed with cause KILL")
    stop = end[3] - killed
    bound = stop_bound(build, STREAM_LATENCY + STALL_CYCLES)
    if stop > bound:
        env.error(f"{label}: status write {stop} cycles after the kill, above {bound}")
    check_kill_requests(env, label, case["operands"], killed)
    add_end = await wait_victim(env, stream.ctx, add_ends, 100000 + STALL_CYCLES,
                                "ADD queued at the kill")
    wait = add_end[3] - add_doorbell - alone
    if wait > alu_wait_bound(build):
        env.error(f"{label}: the ADD waited {wait} cycles beyond its {alone} alone, above "
                  f"{alu_wait_bound(build)}")
    env.read_delay_ranges.clear()
    await ClockCycles(dut.clk_i, 64)
    await env.read(b.ctx_reg(victim, b.CTX_STATUS))
    await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
    await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE)
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")
    await rerun_exact(env, case, f"the job after the {label}")
    await settle(env, 100000, "the last jobs")
    print(f"KSW_REVIEW_STALLED_KILL build={build.name} add_alone={alone} wait={wait} "
          f"wait_bound={alu_wait_bound(build)} stop={stop} stop_bound={bound}")
    await env.check_registers()
    await env.finish()


async def beside_loads(dut, seed):
    """Landing-slot caps while every other job slot streams two-operand loads.

    The other contexts keep their rings filled with ADD and MUL jobs, whose
    loads get their first task again and again while the KEYSWITCH's passes
    are open, under random memory timing. agt_strm's assertions on the slot
    limits stay on. Every job must match the model, and the KEYSWITCH must
    pass the decryption check.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    params, slot, plain, plain_slot, job = mid_job_keyswitch(builder)
    others = list(range(2, 1 + build.job_slots))
    streams = [Stream(env, builder, plain, ctx, opcodes=(d.OP_ADD, d.OP_MUL)) for ctx in others]
    plan = builder.plan
    await prepare(env, plan)
    for ctx in others:
        await env.setup_ring(ctx, ring_base(ctx), log2=4, bind=plain_slot)
    victim = 1
    await env.write(b.ctx_reg(victim, b.CTX_BIND), slot)
    budget = keyswitch_cycles(build, params, plan.phases[0].jobs[0])
    for other in streams:
        other.start()
    await ClockCycles(dut.clk_i, 2000)
    label = "KEYSWITCH beside ADD and MUL jobs"
    for run in range(2):
        ends = len(env.ends)
        await env.submit(victim, [job])
        doorbell = env.cycle
        end = await wait_victim(env, victim, ends, budget, f"{label}, run {run}")
        status = d.decode_status(end[1].status)
        if status["code"] != d.CODE_DONE:
            env.error(f"{label}, run {run}: status {status}")
        message = plan.phases[0].jobs[0].check(env.memory)
        if message:
            env.error(f"{label}, run {run}: {message}")
        print(f"KSW_REVIEW_BESIDE_LOADS build={build.name} run={run} "
              f"keyswitch_cycles={end[3] - doorbell} "
              f"other_jobs={sum(other.count for other in streams)}")
    for other in streams:
        other.stop()
    await settle(env, 400000, "the other contexts' last jobs")
    for failure in destination_failures(env, job, params, label):
        env.error(failure)
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_review_digits_alone(dut):
    """dnum 1 to 4, one KEYSWITCH at a time."""
    await plan_phases(dut, "ksw_review_digits_alone", 631)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_review_edge_shapes(dut):
    """Single-limb digits, one special limb, l = 1 and alpha above l."""
    await plan_phases(dut, "ksw_review_edge_shapes", 636)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_review_table_limbs(dut):
    """A table of three limbs at dnum 4."""
    await plan_phases(dut, "ksw_review_table_limbs", 637)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_review_ring_release(dut):
    """Ring buffers reused under passes stalled on late blocks."""
    await ring_release(dut, 632)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_review_accumulator_error(dut):
    """SLVERR on a MAC pass's second read stream, with an ADD queued behind."""
    await accumulator_error(dut, 633)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_review_stalled_kill(dut):
    """A kill of a pass stalled on a late block, with an ADD queued behind."""
    await stalled_kill(dut, 634)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_review_beside_loads(dut):
    """Landing-slot caps beside other job slots' two-operand loads."""
    await beside_loads(dut, 635)
