"""Top-level tests of AXI ordering at faults and kills, and of the BCONV factor check."""

import itertools
import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import ksw_tests
from agt_env import AxiProfile, Env, overlaps, stall_pattern
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import bconv_table, make_params
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ops_tests import PLAIN_T, Builder, background, check_bconv, descriptor, prepare, settle
from ops_tests import phase_cycles as ops_phase_cycles
from ops_tests import run_phase as ops_run_phase

TIMEOUT_US = 400000

VICTIM = 1
NTT_CTX = 2
MUL_CTX = 3

# Memory of the read error and kill cases
READ_LATENCY = (15, 33)
AR_READY_SHARE = 0.61

# Cycles from the edge that completes the CTRL.KILL write to the killed job's last
# new request (Interface specification, section Faults and kill)
KILL_REQUEST_STOP = 4

# ARREADY stall around a kill
STALL_CYCLES = 300
KILL_INTO_STALL = 50
SWEEP_POINTS = 6
APB_WRITE_CYCLES = 4

# Port 0 stall of the KEYSWITCH case, and the B delay of the other ports
STALL_PERIOD = 635
STALL_LENGTH = 229
SLOW_WRITE_CYCLES = 150
STALL_OFFSETS = (0, 159, 317, 476)


def busy_memory(env, seed):
    """Interleaved out-of-order read beats of 15 to 33 cycles, ARREADY high 61% of cycles."""
    env.set_profile(AxiProfile(latency=READ_LATENCY, interleave=True))
    for port in env.ports:
        port.rng = random.Random(seed * 16 + port.port)
        port.set_pause("ar", stall_pattern(port.rng, 1 - AR_READY_SHARE))


async def start(dut, seed):
    env = Env(dut, seed)
    await env.start(AxiProfile(latency=READ_LATENCY, interleave=True))
    busy_memory(env, seed)
    env.order.logging = True
    env.order.track_beats = True
    return env


def job_ranges(job, log_n):
    """Byte ranges of the operands a job of the element-wise or transform opcodes uses."""
    span = job.limbs * limb_bytes(log_n)
    used = (0, 2) if job.opcode in (d.OP_NTT, d.OP_INTT) else (0, 1, 2)
    return [(job.addr[index], job.addr[index] + span) for index in used]


def job_reads(env, ranges, since):
    return [read for read in env.order.ar_log
            if read["presented"] >= since and any(overlaps(read["range"], span)
                                                  for span in ranges)]


def status_aw(env, address, since):
    for write in env.order.aw_log:
        if write["presented"] >= since and write["range"][0] <= address < write["range"][1]:
            return write["presented"]
    return None


def drain_failures(env, ranges, since, status_address, until):
    """Reads of a job that were not answered in full before its status AW.

    Reads are attributed by address, so the job's operands must not be shared
    with any other job between since and until.
    """
    status = status_aw(env, status_address, since)
    if status is None:
        return [f"no status AW to 0x{status_address:x} since cycle {since}"], None
    failures = []
    for read in job_reads(env, ranges, since):
        if read["presented"] >= until:
            continue
        start = read["range"][0]
        if read["presented"] >= status:
            failures.append(f"AR 0x{start:x} at cycle {read['presented']} after the status AW "
                            f"at cycle {status}")
        elif read["last"] is None or read["last"] >= status:
            failures.append(f"read 0x{start:x} (AR at cycle {read['presented']}) had its last "
                            f"beat at cycle {read['last']}, after the status AW at cycle "
                            f"{status}")
    return failures, status


def check_drained(env, label, ranges, since, end, until=None):
    until = env.cycle if until is None else until
    failures, status = drain_failures(env, ranges, since, end[1].status_address, until)
    reads = job_reads(env, ranges, since)
    env.log.info("%s: %d reads of the job, status AW at cycle %s, %d reads still in flight",
                 label, len(reads), status, len(failures))
    for failure in failures[:4]:
        env.error(f"{label}: {failure}")
    if len(failures) > 4:
        env.error(f"{label}: {len(failures)} reads in flight at the status AW in all")


def last_end(env, ctx, count):
    mine = [end for end in env.ends[count:] if end[0] == ctx]
    return mine[-1] if mine else None


def expect_status(env, label, end, code, cause):
    if end is None:
        env.error(f"{label}: no status word")
        return
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (code, cause):
        env.error(f"{label}: status {status}, intended code {code} cause {cause}")


async def wait_until(env, condition, budget, label):
    start = env.cycle
    errors = len(env.errors)
    while not condition():
        if len(env.errors) > errors:
            raise AssertionError(f"{label}: {env.errors[errors]}")
        if env.cycle - start > budget:
            raise AssertionError(f"{label}: not reached within {budget} cycles")
        await ClockCycles(env.dut.clk_i, 1)


def other_jobs(builder, params):
    """An NTT context and a MUL context beside the victim, on operands of their own."""
    builder.add(NTT_CTX, descriptor(d.OP_NTT, 2, builder.place(builder.residues(params, 2)), 0,
                                    builder.reserve(params.log_n, 2)))
    background(builder, params, MUL_CTX, 1)
    builder.add(MUL_CTX, descriptor(d.OP_MUL, 2, builder.place(builder.residues(params, 2)),
                                    builder.place(builder.residues(params, 2)),
                                    builder.reserve(params.log_n, 2)))



async def load_kill_phase(env, builder, params, slot, first):
    """The victim's first job beside the other contexts' jobs, all bound to one slot.

    The plan's phase is cleared once loaded, so the test submits the rest itself.
    """
    builder.new_phase({VICTIM: slot, NTT_CTX: slot, MUL_CTX: slot})
    builder.add(VICTIM, first)
    other_jobs(builder, params)
    await prepare(env, builder.plan)
    for ctx in (VICTIM, NTT_CTX, MUL_CTX):
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), slot)
    await env.write(b.REG_PF_MODE, 2)
    builder.plan.phases.clear()


# Read error on an ADD source


# (limbs, memory seed) of each round
ERROR_ROUNDS = [(1 + number % 3, 31 + number) for number in range(12)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_error_drain(dut):
    """An ADD with SLVERR on ADDR1's first block writes its status only after its reads end."""
    env = await start(dut, 801)
    builder = Builder(env.build, 801)
    params = make_params(env.build, 12, 3, 1, plain_t=PLAIN_T)
    slot = builder.slot(params)
    for limbs, _ in ERROR_ROUNDS:
        first = builder.place(builder.residues(params, limbs))
        second = builder.place(builder.residues(params, limbs))
        builder.new_phase({VICTIM: slot, NTT_CTX: slot, MUL_CTX: slot},
                          [(second, second + BLOCK_BYTES, "read")])
        builder.add(VICTIM, descriptor(d.OP_ADD, limbs, first, second,
                                       builder.reserve(12, limbs)), d.CAUSE_READ, second)
        other_jobs(builder, params)
    await prepare(env, builder.plan)
    await env.write(b.REG_PF_MODE, 2)
    failed = 0
    for (limbs, seed), phase in zip(ERROR_ROUNDS, builder.plan.phases):
        label = f"ADD of {limbs} limbs, memory seed {seed}"
        busy_memory(env, seed)
        job = phase.jobs[0].descriptor
        since, count = env.cycle, len(env.ends)
        await ops_run_phase(env, phase, ops_phase_cycles(env.build, builder.plan, phase), label)
        end = last_end(env, VICTIM, count)
        expect_status(env, label, end, d.CODE_FAULT, d.CAUSE_READ)
        errors = len(env.errors)
        if end is not None:
            check_drained(env, label, job_ranges(job, 12), since, end)
        failed += len(env.errors) > errors
    print(f"READ_ERROR_DRAIN build={env.build.name} rounds={len(ERROR_ROUNDS)} "
          f"with_reads_after_status={failed}")
    await env.finish()


# Kills with reads of the job in flight, and between its load streams


def place_now(env, builder, values):
    address = builder.place(values)
    env.place_limbs(address, values)
    return address


async def kill_round(env, builder, params, job, trigger, label, budget):
    """Runs a job beside the NTT and MUL contexts, kills it at the trigger, then runs it again.

    Returns the cycle at which the CTRL.KILL write completed.
    """
    ranges = job_ranges(job, params.log_n)
    count = len(env.ends)
    since = env.cycle
    placed = len(builder.plan.placements)
    builder.new_phase()
    other_jobs(builder, params)
    for address, limbs in builder.plan.placements[placed:]:
        env.place_limbs(address, limbs)
    for ctx in (NTT_CTX, MUL_CTX):
        await env.submit(ctx, [entry.descriptor for entry in builder.phase.jobs
                               if entry.ctx == ctx])
    await env.submit(VICTIM, [job])
    status_address = env.model.contexts[VICTIM].job.address + d.STATUS_OFFSET
    await wait_until(env, lambda: trigger(ranges, since) or status_aw(
        env, status_address, since) is not None, budget, f"{label}: kill point")
    if status_aw(env, status_address, since) is not None:
        env.log.warning("%s: the job ended before the kill point, no kill", label)
        await settle(env, budget, label)
        return None
    outstanding = [read for read in job_reads(env, ranges, since) if read["last"] is None]
    await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_KILL)
    killed = env.cycle
    env.log.info("%s: kill write done at cycle %d with %d reads of the job outstanding", label,
                 killed, len(outstanding))
    await settle(env, budget, label)
    end = last_end(env, VICTIM, count)
    expect_status(env, label, end, d.CODE_KILLED, d.CAUSE_KILL)
    if end is not None:
        check_drained(env, label, ranges, since, end)

    # No new request of the job after the bound; a read counts from its first cycle of
    # ARVALID, so one already valid at the kill may still wait for its ready
    late = [read for read in job_reads(env, ranges, since)
            if read["presented"] > killed + KILL_REQUEST_STOP]
    for read in late[:4]:
        env.error(f"{label}: AR 0x{read['range'][0]:x} of the killed job issued at cycle "
                  f"{read['presented']}, the kill write completed at cycle {killed}")
    await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
    await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE)

    # The same job again, exact, with a fresh destination or accumulator
    again = d.Descriptor(**{**job.__dict__, "addr": list(job.addr)})
    if job.opcode == d.OP_MAC:
        again.addr[2] = place_now(env, builder, builder.residues(params, job.limbs))
    else:
        again.addr[2] = builder.reserve(params.log_n, job.limbs)
    await env.submit(VICTIM, [again])
    await settle(env, budget, f"{label}: the job after the kill")
    expect_status(env, f"{label}: the job after the kill", last_end(env, VICTIM, count),
                  d.CODE_DONE, d.CAUSE_NONE)
    return killed


def kill_jobs(builder, params):
    """Fresh operands for each kill, so reads are attributed by address."""
    def add(limbs):
        return descriptor(d.OP_ADD, limbs, builder.place(builder.residues(params, limbs)),
                          builder.place(builder.residues(params, limbs)),
                          builder.reserve(12, limbs))

    def ntt(limbs):
        return descriptor(d.OP_NTT, limbs, builder.place(builder.residues(params, limbs)), 0,
                          builder.reserve(12, limbs))

    return add, ntt


async def kill_setup(dut, seed):
    env = await start(dut, seed)
    builder = Builder(env.build, seed)
    params = make_params(env.build, 12, 4, 1, plain_t=PLAIN_T)
    slot = builder.slot(params)
    add, ntt = kill_jobs(builder, params)
    jobs = [add(3), ntt(4), add(2), ntt(4)]
    await load_kill_phase(env, builder, params, slot, jobs[0])
    return env, builder, params, jobs


def reads_in_flight(env, least):
    """Trigger: at least this many reads of the job accepted and not yet answered in full."""
    def trigger(ranges, since):
        reads = job_reads(env, ranges, since)
        return sum(read["accepted"] is not None and read["last"] is None
                   for read in reads) >= least
    return trigger


def reads_done(env, blocks):
    """Trigger: every block of the job's sources has arrived, so no load stream can run."""
    def trigger(ranges, since):
        done = {read["range"][0] for read in job_reads(env, ranges, since)
                if read["last"] is not None}
        return len(done & blocks) == len(blocks)
    return trigger


def source_blocks(job, log_n):
    used = (0,) if job.opcode in (d.OP_NTT, d.OP_INTT) else (0, 1)
    size = job.limbs * limb_bytes(log_n)
    return {job.addr[index] + offset for index in used
            for offset in range(0, size, BLOCK_BYTES)}


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def kill_reads_in_flight(dut):
    """Kills of ADD and NTT jobs while reads of the job are in flight."""
    env, builder, params, jobs = await kill_setup(dut, 811)
    budget = 200000
    for number, job in enumerate(jobs):
        busy_memory(env, 40 + number)
        name = d.OPCODE_NAMES[job.opcode]
        await kill_round(env, builder, params, job, reads_in_flight(env, 3 + 2 * number),
                         f"kill of {name} of {job.limbs} limbs in its reads", budget)
    await env.finish()


def fresh_job(env, builder, params, opcode, limbs):
    """A job on operands placed now, which no other job reads."""
    first = place_now(env, builder, builder.residues(params, limbs))
    second = 0 if opcode == d.OP_NTT else place_now(env, builder,
                                                     builder.residues(params, limbs))
    return descriptor(opcode, limbs, first, second, builder.reserve(params.log_n, limbs))


def after_first_read(env, cycles):
    """Trigger: a number of cycles after the job's first AR.

    The model dispatches a job at its doorbell while the block may wait for a job
    slot, and a kill before dispatch writes no status word, so we kill only a job
    that has begun reading.
    """
    def trigger(ranges, since):
        reads = job_reads(env, ranges, since)
        return bool(reads) and env.cycle >= reads[0]["presented"] + cycles
    return trigger


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def kill_between_streams(dut):
    """Kills swept over the reads of NTT and ADD jobs, and once every source block has arrived.

    A clean run gives the span of the job's reads, and the kills land at even
    steps of it, so some arrive while a load stream of the job runs and some
    between two of them.
    """
    env, builder, params, _ = await kill_setup(dut, 812)
    budget = 200000
    for number, (opcode, limbs) in enumerate(((d.OP_NTT, 4), (d.OP_ADD, 3))):
        name = f"{d.OPCODE_NAMES[opcode]} of {limbs} limbs"
        busy_memory(env, 50 + number)
        clean = fresh_job(env, builder, params, opcode, limbs)
        since = env.cycle
        await env.submit(VICTIM, [clean])
        await settle(env, budget, f"clean {name}")
        reads = job_reads(env, job_ranges(clean, 12), since)
        first = min(read["presented"] for read in reads)
        span = max(read["last"] for read in reads if read["last"] is not None) - first
        env.log.info("clean %s: reads over %d cycles", name, span)

        points = [span * step // (SWEEP_POINTS + 1) for step in range(1, SWEEP_POINTS + 1)]
        for point in points:
            busy_memory(env, 50 + number + point)
            job = fresh_job(env, builder, params, opcode, limbs)
            await kill_round(env, builder, params, job, after_first_read(env, point),
                             f"kill of {name} {point} cycles after its first read", budget)
        job = fresh_job(env, builder, params, opcode, limbs)
        await kill_round(env, builder, params, job, reads_done(env, source_blocks(job, 12)),
                         f"kill of {name} after its last source block", budget)
    await env.finish()


# ARREADY held low across a kill


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def kill_in_ar_stall(dut):
    """NTT and MAC of 4 limbs killed 50 cycles into a 300-cycle ARREADY stall."""
    env = await start(dut, 821)
    builder = Builder(env.build, 821)
    params = make_params(env.build, 12, 4, 1, plain_t=PLAIN_T)
    slot = builder.slot(params)
    jobs = []
    for opcode in (d.OP_NTT, d.OP_MAC, d.OP_NTT, d.OP_MAC):
        first = builder.place(builder.residues(params, 4))
        second = builder.place(builder.residues(params, 4)) if opcode == d.OP_MAC else 0
        third = builder.place(builder.residues(params, 4)) if opcode == d.OP_MAC else \
            builder.reserve(12, 4)
        jobs.append(descriptor(opcode, 4, first, second, third))
    await load_kill_phase(env, builder, params, slot, jobs[0])
    budget = 200000

    for number, job in enumerate(jobs):
        busy_memory(env, 60 + number)
        label = f"kill of {d.OPCODE_NAMES[job.opcode]} of 4 limbs in an ARREADY stall"
        stall = {}

        def stall_trigger(ranges, since, least=4 + 2 * number, stall=stall):
            # The stall starts once the job is reading, and the kill lands 50 cycles into it
            if not stall and sum(read["accepted"] is not None
                                 for read in job_reads(env, ranges, since)) >= least:
                for port in env.ports:
                    port.set_pause("ar", itertools.repeat(True))
                stall["start"] = env.cycle
            return stall and env.cycle >= stall["start"] + KILL_INTO_STALL - APB_WRITE_CYCLES

        async def release(stall=stall):
            await wait_until(env, lambda: bool(stall), budget, "ARREADY stall")
            await ClockCycles(dut.clk_i, stall["start"] + STALL_CYCLES - env.cycle)
            for port in env.ports:
                port.set_pause("ar", stall_pattern(port.rng, 1 - AR_READY_SHARE))

        releaser = cocotb.start_soon(release())
        try:
            killed = await kill_round(env, builder, params, job, stall_trigger, label, budget)
        finally:
            releaser.cancel()
        if killed is None:
            env.error(f"{label}: the job ended before the kill")
            continue
        env.log.info("%s: ARREADY low from cycle %d, kill write done %d cycles into it",
                     label, stall["start"], killed - stall["start"])
        if not stall["start"] < killed < stall["start"] + STALL_CYCLES:
            env.error(f"{label}: the kill at cycle {killed} missed the stall from cycle "
                      f"{stall['start']}")
    await env.finish()


# A KEYSWITCH whose port 0 stalls while its writes wait for B


def port_stall(offset):
    """True for STALL_LENGTH cycles of every STALL_PERIOD."""
    for cycle in itertools.count(offset):
        yield cycle % STALL_PERIOD < STALL_LENGTH


@cocotb.test(timeout_time=ksw_tests.TIMEOUT_US, timeout_unit="us")
async def keyswitch_port_stall(dut):
    """KEYSWITCH with l = Q = 6, alpha = 2 and K = 2 while port 0 stalls 229 of every 635 cycles."""
    env = Env(dut, 831)
    await env.start(AxiProfile(latency=READ_LATENCY, interleave=True))
    builder = ksw_tests.KeyBuilder(env.build, 831)
    params = builder.shape_params(12, 6, 2, skip=1)
    slot = builder.slot(params)
    for _ in STALL_OFFSETS:
        builder.new_phase({VICTIM: slot})
        builder.keyswitch(VICTIM, params, 2, 6)
    await prepare(env, builder.plan)
    await env.write(b.REG_PF_MODE, 2)
    for number, (offset, phase) in enumerate(zip(STALL_OFFSETS, builder.plan.phases)):
        label = f"KEYSWITCH with port 0 stalled from phase {offset}"
        # AW stays open, so a write can be accepted while reads and its data wait. B is
        # never paused, because the model ends a job when its status B is queued
        for channel in ("ar", "w"):
            env.ports[0].set_pause(channel, port_stall(offset))
        for port in env.ports[1:]:
            port.write_delay = SLOW_WRITE_CYCLES
        before = env.order.violations
        await ksw_tests.run_phase(env, builder.plan, phase, label)
        print(f"KEYSWITCH_PORT_STALL build={env.build.name} offset={offset} "
              f"reads_passing_writes={env.order.violations - before}")
    await env.finish()


# BCONV factors at or above their modulus


# (source limbs, output limbs, output with bad factors, factor, source, s, d)
FACTOR_CASES = [(2, 1, 0, "top", "high", 0, 20), (3, 2, 1, "modulus", "high", 0, 20),
                (4, 3, 2, "top", "random", 0, 20), (5, 1, 0, "modulus", "random", 3, 0),
                (6, 3, 1, "top", "high", 6, 1), (17, 2, 1, "modulus", "high", 3, 0),
                (17, 3, 0, "top", "high", 0, 20), (2, 3, 2, "modulus", "random", 18, 4),
                (3, 1, 0, "top", "random", 10, 5), (6, 2, 0, "top", "high", 14, 20)]


FACTOR_MODULI_BELOW = 1 << 30
LATE_READ = 400


def high_source(params, first, limbs):
    """Source limbs whose every y_i is q_i - 1, which makes each product as large as it gets."""
    moduli = [params.consts[first + limb]["q"] for limb in range(limbs)]
    product = 1
    for q in moduli:
        product *= q
    size = 1 << params.log_n
    return np.stack([np.full(size, (-(product // q)) % q, dtype=np.uint64) for q in moduli])


def factor_plan(build):
    """Every factor of one output limb at 2^36 - 1 or at p_j, each followed by the exact job."""
    builder = Builder(build, 841)
    # Moduli well below 2^36, so that a factor of 2^36 - 1 is far above its modulus
    params = make_params(build, 12, 20, 4, plain_t=PLAIN_T, below=FACTOR_MODULI_BELOW)
    slot = builder.slot(params)
    for limbs, outputs, bad_output, kind, source_kind, first_source, first_destination in \
            FACTOR_CASES:
        if source_kind == "high":
            values = high_source(params, first_source, limbs)
        else:
            values = builder.residues(params, limbs, first_source)
        source = builder.place(values)
        table = np.array(bconv_table(params, first_source, limbs, first_destination, outputs),
                         dtype=np.uint64)
        modulus = params.consts[first_destination + bad_output]["q"]
        bad = table.copy()
        size = bad.shape[1]
        for limb in range(limbs):
            index = b.TABLE_RECORD * (1 + bad_output) + limb
            bad[index // size, index % size] = (1 << 36) - 1 if kind == "top" else modulus
        bad_table = builder.place(bad)
        good_table = builder.place(table)
        galois = d.bconv_galois(first_source, first_destination)
        name = f"bconv l={limbs} m={outputs} factor {kind} on output {bad_output}, " \
            f"{source_kind} source"
        builder.new_phase({VICTIM: slot, NTT_CTX: slot})
        builder.add(VICTIM, descriptor(d.OP_BCONV, limbs, source, bad_table,
                                       builder.reserve(12, outputs), galois=galois,
                                       alpha=outputs), d.CAUSE_FIELD, 0, name=name)
        destination = builder.reserve(12, outputs)
        builder.add(VICTIM, descriptor(d.OP_BCONV, limbs, source, good_table, destination,
                                       galois=galois, alpha=outputs),
                    check=check_bconv(params, values, destination, first_source,
                                      first_destination, outputs), name=name + " then exact")
        background(builder, params, NTT_CTX, 2)
    return builder.plan


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def bconv_factor_field(dut):
    """BCONV factors at or above p_j end the job with FIELD and no design assertion fires."""
    env = Env(dut, 841)
    await env.start(AxiProfile.random())
    plan = factor_plan(env.build)
    await prepare(env, plan)
    for number, phase in enumerate(plan.phases):
        # Every third phase holds back the table, every third the source, to move the
        # factor reads against the products
        job = phase.jobs[0].descriptor
        late = [None, job.addr[1], job.addr[0]][number % 3]
        env.read_delay_ranges[:] = [] if late is None else [(late, late + (1 << 20), LATE_READ)]
        label = f"phase {number}: {phase.jobs[0].name}"
        await ops_run_phase(env, phase, ops_phase_cycles(env.build, plan, phase), label)
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
    await env.finish()
