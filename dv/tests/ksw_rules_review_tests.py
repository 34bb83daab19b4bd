"""Review cases of the KEYSWITCH overlap rules and the ModDown own-limb form, against the model."""

import cocotb
from cocotb.triggers import ClockCycles

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ksw_tests import (STREAM_LATENCY, TIMEOUT_US, KeyBuilder, Stream, Watch,
                       check_kill_requests, destination_failures, key_poly_address,
                       keyswitch_cycles, kill_write, operand_ranges, phase_cycles, phase_label,
                       run_phase, serialize_apb, spec_lengths, stop_bound, wait_victim)
from ops_tests import RING_LOG2, prepare, ring_base, settle

# B response delay of every workspace write, so that any read of a workspace
# block issued before the write's B response is reported by the memory
WORK_HOLD_CYCLES = 1500

MIN_KIND = 4
MOUT_KIND = 5
DOUT_DIGIT1 = 2 | 1 << 3

# Shapes (log N, Q, K, alpha, l) with the destination placed on the source, and
# the context that runs them. Pairs run at once on two contexts.
SINGLE_DIGIT_CASES = [
    [((12, 4, 4, 4, 3), 2, "l=3 below alpha=4, one digit, ADDR2 = ADDR0"),
     ((12, 8, 2, 2, 2), 3, "dnum 4 key, l=2, one digit, ADDR3 = ADDR0")],
    [((12, 4, 4, 4, 4), None, "dnum 1, l=Q=4"),
     ((12, 8, 4, 4, 1), 2, "l=1 of Q=8, one digit, ADDR2 = ADDR0")],
]
DIGIT_CASES = [
    [((12, 8, 2, 2, 7), 2, "dnum 4, l=7, last digit one limb, ADDR2 = ADDR0"),
     ((12, 4, 1, 1, 4), 3, "dnum 4, alpha=K=1, ADDR3 = ADDR0")],
    [((12, 8, 2, 2, 8), 3, "dnum 4, l=Q=8, ADDR3 = ADDR0"),
     ((12, 6, 3, 3, 4), None, "dnum 2, l=4, digits 3 and 1")],
]

# A digit in two input slices and special limbs in two ModDown slices at the
# small build's largest N (F = 18 input buffers)
SLICED_CASES = [[((14, 19, 19, 19, 19), 2, "alpha=K=l=19, digit and ModDown sliced, "
                  "ADDR2 = ADDR0")]]

# Shape of the fault cases, two digits and two special limbs
FAULT_SHAPE = (12, 4, 2, 2, 4)
SINGLE_FAULT_SHAPE = (12, 4, 4, 4, 3)


def case_plan(build, cases, seed):
    builder = KeyBuilder(build, seed)
    jobs = []
    for index, pair in enumerate(cases):
        binds = {}
        entries = []
        for ctx, ((log_n, q_limbs, p_limbs, alpha, limbs), in_place, name) in enumerate(pair, 1):
            params = builder.shape_params(log_n, q_limbs, p_limbs, skip=index + ctx)
            binds[ctx] = builder.slot(params)
            entries.append((ctx, params, alpha, limbs, in_place, name))
        builder.new_phase(binds)
        for ctx, params, alpha, limbs, in_place, name in entries:
            job = builder.keyswitch(ctx, params, alpha, limbs, in_place=in_place, name=name)
            jobs.append((index, params, job))
    return builder.plan, jobs


PLANS = {
    "ksw_rules_single_digit": lambda build: case_plan(build, SINGLE_DIGIT_CASES, 801)[0],
    "ksw_rules_digits": lambda build: case_plan(build, DIGIT_CASES, 802)[0],
    "ksw_rules_sliced": lambda build: case_plan(build, SLICED_CASES, 803)[0],
}


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


async def watch_phases(dut, seen):
    probe = dut.ksw_phase
    while True:
        seen.add(int(probe.value))
        await probe.value_change


async def held_workspace(dut, seed, cases, plan_seed, label, want_slices=False):
    """Every job of the cases against the model, with the B of every workspace write held.

    The pairs of a case list run at once on contexts 1 and 2. Each workspace
    write answers WORK_HOLD_CYCLES late, so a pass or load that reads an
    accumulator limb before the write before it has ended is reported by the
    memory, whichever digit, slice or component wrote it.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    plan, jobs = case_plan(env.build, cases, plan_seed)
    await prepare(env, plan)
    seen = set()
    watcher = cocotb.start_soon(watch_phases(dut, seen))
    for number, phase in enumerate(plan.phases):
        env.delay_ranges[:] = []
        for index, params, job in jobs:
            if index == number:
                work = job.addr[5]
                length = spec_lengths(params.log_n, params.q_limbs, params.p_limbs, job.alpha,
                                      job.limbs)[5]
                env.delay_ranges.append((work, work + length, WORK_HOLD_CYCLES))
        budget = phase_cycles(env.build, plan, phase) + 400 * WORK_HOLD_CYCLES
        start = env.cycle
        await run_phase(env, plan, phase, f"{label}, phase {number}", budget=budget)
        names = ", ".join(job.name for job in phase.jobs)
        print(f"KSW_RULES_REVIEW build={env.build.name} test={label} jobs={names!r} "
              f"cycles={env.cycle - start}")
    watcher.cancel()
    env.delay_ranges.clear()
    if want_slices and not any(value >> 5 for value in seen if value & 7 in (1, 2, 4, 5)):
        env.error(f"{label}: no later slice seen, phases {sorted(phase_label(v) for v in seen)}")
    if env.errors:
        raise AssertionError(env.errors[0])
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_single_digit(dut):
    """ceil(l/alpha) = 1 at dnum 1 and 4, in place, two jobs at once, workspace B held."""
    await held_workspace(dut, 811, SINGLE_DIGIT_CASES, 801, "ksw_rules_single_digit")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_digits(dut):
    """dnum 2 and 4, l below Q, in place, two jobs at once, workspace B held."""
    await held_workspace(dut, 812, DIGIT_CASES, 802, "ksw_rules_digits")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_sliced(dut):
    """A digit and the special limbs in two slices each, in place, workspace B held."""
    await held_workspace(dut, 813, SLICED_CASES, 803, "ksw_rules_sliced", want_slices=True)


# Faults in ModDown


def fault_builder(build, seed, shape, in_place=None):
    builder = KeyBuilder(build, seed)
    log_n, q_limbs, p_limbs, alpha, limbs = shape
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=1)
    slot = builder.slot(params)
    builder.new_phase({1: slot})
    job = builder.keyswitch(1, params, alpha, limbs, in_place=in_place)
    return builder, params, slot, job


def own_key_block(params, job, limb, component):
    """A block in the middle of the key limb of a ciphertext limb's own digit."""
    digit = limb // job.alpha
    step = limb_bytes(params.log_n)
    return key_poly_address(params, job, digit, component) + limb * step + 5 * BLOCK_BYTES


def second_component(job):
    """The component whose ModDown runs second."""
    return 0 if job.addr[2] == job.addr[0] else 1


async def recover(env, ctx, label):
    low = await env.read(b.ctx_reg(ctx, b.CTX_FAULT_ADDR_LO))
    high = await env.read(b.ctx_reg(ctx, b.CTX_FAULT_ADDR_HI))
    await env.read(b.ctx_reg(ctx, b.CTX_STATUS))
    await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    return low | high << 32


def check_killed(env, end, killed, label):
    """Status KILLED with cause KILL, written within the stop bound. Returns the stop time."""
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (d.CODE_KILLED, d.CAUSE_KILL):
        env.error(f"{label}: status {status}, intended killed with cause KILL")
    stop = end[3] - killed
    if stop > stop_bound(env.build, STREAM_LATENCY):
        env.error(f"{label}: status write {stop} cycles after the kill, above the stop "
                  f"bound {stop_bound(env.build, STREAM_LATENCY)}")
    return stop


async def enable_after_kill(env):
    await ClockCycles(env.dut.clk_i, 64)
    await env.read(b.ctx_reg(1, b.CTX_STATUS))
    await env.write(b.ctx_reg(1, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
    await env.write(b.ctx_reg(1, b.CTX_CTRL), b.CTRL_ENABLE)


async def rerun_exact(env, plan, budget, label, submit, settled=False):
    """The struck job once more on context 1, which must end done with the model's results."""
    what = f"the job after the {label}"
    ends = len(env.ends)
    await submit()
    end = await wait_victim(env, 1, ends, budget, what)
    if settled:
        await settle(env, budget, what)
    if d.decode_status(end[1].status)["code"] != d.CODE_DONE:
        env.error(f"{what}: status {d.decode_status(end[1].status)}")
    message = plan.phases[0].jobs[0].check(env.memory)
    if message:
        env.error(f"{what}: {message}")


async def moddown_fault(dut, seed, kind):
    """An SLVERR in ModDown's own-limb reads or its destination write, then the same job.

    source: a source block of the last limb, armed on the first cycle of the
    second component's MOUT, so that only the own-limb pass reads it. key: a
    block of the own digit's key limb of the last ciphertext limb in the second
    component, which no digit phase reads. write: a destination block of the
    first component in a single-digit job, which that limb's MULC finishing
    pass writes. Cause and FAULT_ADDR come from the model, and the same job
    must then run exactly.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    shape = SINGLE_FAULT_SHAPE if kind == "write" else FAULT_SHAPE
    builder, params, slot, job = fault_builder(env.build, seed, shape)
    plan = builder.plan
    await prepare(env, plan)
    await env.write(b.ctx_reg(1, b.CTX_BIND), slot)
    budget = keyswitch_cycles(env.build, params, plan.phases[0].jobs[0])
    step = limb_bytes(params.log_n)
    last = job.limbs - 1
    component = second_component(job)
    if kind == "source":
        block = job.addr[0] + last * step + 5 * BLOCK_BYTES
        error = "read"
    elif kind == "key":
        block = own_key_block(params, job, last, component)
        error = "read"
    else:
        block = job.addr[2] + last * step + 3 * BLOCK_BYTES
        error = "write"
    label = f"SLVERR on the ModDown {kind} block 0x{block:x}"
    ends = len(env.ends)
    if kind != "source":
        env.error_ranges.append((block, block + BLOCK_BYTES, error))
    await env.submit(1, [job])
    if kind == "source":
        mout = MOUT_KIND | (component << 3)
        start = env.cycle
        while int(dut.ksw_phase.value) != mout:
            if env.cycle - start > budget:
                raise AssertionError(f"{label}: ksw_phase never showed {phase_label(mout)}")
            await dut.ksw_phase.value_change
        if env.model.contexts[1].job is None:
            raise AssertionError(f"{label}: the job ended before the second MOUT")
        env.error_ranges.append((block, block + BLOCK_BYTES, error))
    end = await wait_victim(env, 1, ends, budget, label)
    await settle(env, budget, label)
    status = d.decode_status(end[1].status)
    cause = d.CAUSE_READ if error == "read" else d.CAUSE_WRITE
    if (status["code"], status["cause"]) != (d.CODE_FAULT, cause):
        env.error(f"{label}: status {status}, intended cause {cause}")
    fault_addr = await recover(env, 1, label)
    if fault_addr != block:
        env.error(f"{label}: FAULT_ADDR 0x{fault_addr:x}, intended 0x{block:x}")
    env.error_ranges.clear()
    await env.check_registers()

    await rerun_exact(env, plan, budget, label, lambda: env.submit(1, [job]), settled=True)
    for failure in destination_failures(env, job, params, f"the job after the {label}"):
        env.error(failure)
    if env.errors:
        raise AssertionError(env.errors[0])
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_source_error(dut):
    """SLVERR on a source read of the second component's own-limb pass."""
    await moddown_fault(dut, 821, "source")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_own_key_error(dut):
    """SLVERR on an own-digit key limb, which only ModDown reads."""
    await moddown_fault(dut, 822, "key")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_finish_write_error(dut):
    """SLVERR on a destination write of a MULC finishing pass (one digit)."""
    await moddown_fault(dut, 823, "write")


# Kills in ModDown's source and key reads


async def moddown_kill(dut, seed, in_place):
    """Kills at ModDown's first source read and at its first own-digit key read.

    Without a destination in place a third kill lands on the first cycle of
    DOUT of digit 1, which starts behind digit 0's older output threads. The
    first two land in the cycle of the first AR of the source, or of an own
    digit's key limb, after the probe has shown a MOUT. Context 2 streams NTT
    and ADD jobs throughout. The job must end killed within the stop bound,
    request nothing of its operands more than KILL_REQUEST_STOP cycles after
    the kill edge, and then run exactly.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    serialize_apb(env)
    builder, params, slot, job = fault_builder(env.build, seed, FAULT_SHAPE, in_place)
    stream = Stream(env, builder, builder.shape_params(12, 2, 0, skip=9), 2,
                    opcodes=(d.OP_NTT, d.OP_ADD))
    plain_slot = builder.slot(builder.shape_params(12, 2, 0, skip=9))
    plan = builder.plan
    await prepare(env, plan)
    await env.setup_ring(2, ring_base(2), log2=RING_LOG2, bind=plain_slot)
    await env.write(b.ctx_reg(1, b.CTX_BIND), slot)
    watch = Watch(env)
    budget = keyswitch_cycles(env.build, params, plan.phases[0].jobs[0])
    lengths = spec_lengths(params.log_n, params.q_limbs, params.p_limbs, job.alpha, job.limbs)
    operands = operand_ranges(params, job)
    step = limb_bytes(params.log_n)
    own_keys = []
    for component in (0, 1):
        for limb in range(job.limbs):
            start = key_poly_address(params, job, limb // job.alpha, component) + limb * step
            own_keys.append((start, start + step))

    def in_mout():
        return int(dut.ksw_phase.value) & 7 == MOUT_KIND

    def source_read(kind, address):
        return kind == "ar" and in_mout() and job.addr[0] <= address < job.addr[0] + lengths[0]

    def own_key_read(kind, address):
        return kind == "ar" and in_mout() and any(low <= address < high for low, high in own_keys)

    # An in-place job overwrites its source, so every run starts from the placed one
    source = next(limbs for address, limbs in plan.placements if address == job.addr[0])

    async def submit():
        env.place_limbs(job.addr[0], source)
        await env.submit(1, [job])

    async def at_phase(value, label):
        start = env.cycle
        while int(dut.ksw_phase.value) != value:
            if env.cycle - start > budget:
                raise AssertionError(f"{label}: ksw_phase never showed {phase_label(value)}")
            await dut.ksw_phase.value_change

    points = [("kill at ModDown's first source read", source_read),
              ("kill at ModDown's first own key read", own_key_read)]
    if in_place is None:
        # DOUT of digit 1 starts behind digit 0's older threads and holds its passes
        points.append(("kill at the start of DOUT of digit 1", DOUT_DIGIT1))
    stream.start()
    await ClockCycles(dut.clk_i, 2000)
    for label, trigger in points:
        ends = len(env.ends)
        await submit()
        if trigger == DOUT_DIGIT1:
            await at_phase(DOUT_DIGIT1, label)
        else:
            await watch.wait(trigger, budget, label)
        if env.model.contexts[1].job is None:
            raise AssertionError(f"{label}: the KEYSWITCH ended before the kill")
        phase = int(dut.ksw_phase.value)
        killed = await kill_write(env, 1)
        end = await wait_victim(env, 1, ends, budget, label)
        stop = check_killed(env, end, killed, label)
        check_kill_requests(env, label, operands, killed)
        await enable_after_kill(env)
        await rerun_exact(env, plan, budget, label, submit)
        for failure in destination_failures(env, job, params, f"the job after the {label}"):
            env.error(failure)
        print(f"KSW_RULES_KILL build={env.build.name} point={label!r} "
              f"phase={phase_label(phase)!r} stop={stop} "
              f"stop_bound={stop_bound(env.build, STREAM_LATENCY)}")
        if env.errors:
            raise AssertionError(env.errors[0])
    stream.stop()
    await settle(env, 400000, "the stream's last jobs")
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_kill_moddown(dut):
    """Kills at ModDown's first source and own key reads beside another context's stream."""
    await moddown_kill(dut, 831, None)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_kill_in_place(dut):
    """The same kills with ADDR3 = ADDR0, so the rerun must still see the whole source."""
    await moddown_kill(dut, 832, 3)


# A workspace write error whose B comes while the next digit's DOUT holds its passes

LATE_ERROR_SHAPE = (12, 6, 3, 2, 6)
LATE_ERROR_CYCLES = 6000


async def late_write_error(dut, seed):
    """SLVERR on digit 0's last accumulator write, answered while digit 1 runs.

    Digit 0's last output thread writes special limb K - 1 of accumulator 1
    with its MUL. That write's B carries SLVERR and comes LATE_ERROR_CYCLES
    late, by when DIN of digit 1 has ended and DOUT of digit 1 holds its
    passes behind the older threads. The job must end with cause WRITE and the
    block in FAULT_ADDR, and then run exactly. The model does not predict a
    workspace WRITE fault, so the test sets the cause on it.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    builder, params, slot, job = fault_builder(env.build, seed, LATE_ERROR_SHAPE)
    plan = builder.plan
    await prepare(env, plan)
    await env.write(b.ctx_reg(1, b.CTX_BIND), slot)
    budget = keyswitch_cycles(env.build, params, plan.phases[0].jobs[0])
    step = limb_bytes(params.log_n)
    extended = job.limbs + params.p_limbs
    block = job.addr[5] + (2 * extended - 1) * step + 2 * BLOCK_BYTES
    label = f"late SLVERR on the accumulator write of 0x{block:x}"
    env.error_ranges.append((block, block + BLOCK_BYTES, "write"))
    env.delay_ranges.append((block, block + BLOCK_BYTES, LATE_ERROR_CYCLES))
    answered = []

    def b_seen(start, end):
        if start <= block < end:
            answered.append((env.cycle, int(dut.ksw_phase.value)))

    env.b_watch = b_seen
    ends = len(env.ends)
    await env.submit(1, [job])
    while env.model.contexts[1].job is None:
        await ClockCycles(dut.clk_i, 1)
    model_job = env.model.contexts[1].job
    model_job.cause, model_job.fault_addr = d.CAUSE_WRITE, block
    env.model.ignore += env.model.destination_ranges(model_job)
    end = await wait_victim(env, 1, ends, budget + 4 * LATE_ERROR_CYCLES, label)
    await settle(env, budget, label)
    env.b_watch = None
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (d.CODE_FAULT, d.CAUSE_WRITE):
        env.error(f"{label}: status {status}, intended cause WRITE")
    fault_addr = await recover(env, 1, label)
    if fault_addr != block:
        env.error(f"{label}: FAULT_ADDR 0x{fault_addr:x}, intended 0x{block:x}")
    phases = [phase_label(value) for _, value in answered]
    print(f"KSW_RULES_LATE_ERROR build={env.build.name} b_answered_in={phases}")
    if not any(value & 7 == 2 and (value >> 3) & 3 == 1 for _, value in answered):
        env.error(f"{label}: the B response came in {phases}, not in DOUT of digit 1")
    env.error_ranges.clear()
    env.delay_ranges.clear()
    await env.check_registers()

    await rerun_exact(env, plan, budget, label, lambda: env.submit(1, [job]), settled=True)
    for failure in destination_failures(env, job, params, f"the job after the {label}"):
        env.error(failure)
    if env.errors:
        raise AssertionError(env.errors[0])
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_late_write_error(dut):
    """A failed accumulator write of digit 0 answered while digit 1's DOUT waits for it."""
    await late_write_error(dut, 841)


# A kill inside a conversion group

# Twelve outputs per digit, so the third group's threads start one by one as
# the first group's threads end
GROUP_SHAPE = (12, 12, 4, 4, 12)
GROUP_KILL_DELAYS = (100, 400)


async def group_kill(dut, seed):
    """Kills while the third conversion group of digit 0's DOUT is partly issued.

    With eight output threads in flight, thread 8 starts when thread 0 ends
    and thread 9 when thread 1 ends, so the group of threads 8 to 11 gathers
    its BCONV tasks over about two passes. The first AR of the key limb of
    thread 1's second pass comes after thread 0 has ended, and each kill lands
    a delay after it. The job must end killed within the stop bound, request
    nothing of its operands more than KILL_REQUEST_STOP cycles after the kill
    edge, and then run exactly, with context 2 streaming NTT and ADD jobs.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    serialize_apb(env)
    builder, params, slot, job = fault_builder(env.build, seed, GROUP_SHAPE)
    plain = builder.shape_params(12, 2, 0, skip=9)
    stream = Stream(env, builder, plain, 2, opcodes=(d.OP_NTT, d.OP_ADD))
    plain_slot = builder.slot(plain)
    plan = builder.plan
    await prepare(env, plan)
    await env.setup_ring(2, ring_base(2), log2=RING_LOG2, bind=plain_slot)
    await env.write(b.ctx_reg(1, b.CTX_BIND), slot)
    watch = Watch(env)
    budget = keyswitch_cycles(env.build, params, plan.phases[0].jobs[0])
    step = limb_bytes(params.log_n)
    key = key_poly_address(params, job, 0, 1) + (job.alpha + 1) * step

    def trigger(kind, address):
        return kind == "ar" and key <= address < key + step

    stream.start()
    await ClockCycles(dut.clk_i, 2000)
    for delay in GROUP_KILL_DELAYS:
        label = f"kill {delay} cycles after thread 1's second key read"
        ends = len(env.ends)
        await env.submit(1, [job])
        doorbell = env.cycle
        await watch.wait(trigger, budget, label)
        await ClockCycles(dut.clk_i, delay)
        if env.model.contexts[1].job is None:
            raise AssertionError(f"{label}: the KEYSWITCH ended before the kill")
        phase = int(dut.ksw_phase.value)
        killed = await kill_write(env, 1)
        # Four stop bounds, so that a kill that never ends fails early
        end = await wait_victim(env, 1, ends, 4 * stop_bound(env.build, STREAM_LATENCY),
                                f"{label}, {killed - doorbell} cycles after the doorbell")
        stop = check_killed(env, end, killed, label)
        check_kill_requests(env, label, operand_ranges(params, job), killed)
        await enable_after_kill(env)
        await rerun_exact(env, plan, budget, label, lambda: env.submit(1, [job]))
        print(f"KSW_RULES_GROUP_KILL build={env.build.name} point={label!r} "
              f"phase={phase_label(phase)!r} stop={stop} "
              f"stop_bound={stop_bound(env.build, STREAM_LATENCY)}")
        if env.errors:
            raise AssertionError(env.errors[0])
    stream.stop()
    await settle(env, 400000, "the stream's last jobs")
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_rules_group_kill(dut):
    """Kills while a conversion group of DOUT is partly issued, beside another context."""
    await group_kill(dut, 851)
