"""Review cases of the KEYSWITCH phase steps, against the model."""

import cocotb
from cocotb.triggers import RisingEdge

from agt_env import AxiProfile, Env
from agt_model import desc as d
from agt_model.memory import limb_bytes
from ksw_tests import (STREAM_LATENCY, TIMEOUT_US, KeyBuilder, kill_and_rerun, kill_setup,
                       phase_cycles, run_phase, stop_bound)
from ops_tests import prepare, settle

# Phase kinds of the testbench's phase probe
MIN_KIND, MOUT_KIND = 4, 5

# B response delay of every write of one accumulator limb
WRITE_HOLD_CYCLES = 20000

# Shapes whose output phases are one conversion group of two or three limbs,
# (log N, Q, K, alpha, l), with the accumulator limb of component 0 whose writes
# answer late. The limb is an own limb of the next digit, which ModDown reads
# back. At l = 2 digit 0 writes limb 1 with its first output, and at l = 3
# digit 1 writes limb 2 with its second.
LATE_WRITE_CASES = [((12, 2, 1, 1, 2), 1), ((12, 3, 1, 1, 3), 2), ((12, 4, 1, 1, 3), 2)]


def late_write_plan(build):
    builder = KeyBuilder(build, 441)
    for index, ((log_n, q_limbs, p_limbs, alpha, limbs), limb) in enumerate(LATE_WRITE_CASES):
        params = builder.shape_params(log_n, q_limbs, p_limbs, skip=index)
        builder.new_phase({1: builder.slot(params)})
        builder.keyswitch(1, params, alpha, limbs,
                          name=f"Q={q_limbs} K={p_limbs} alpha={alpha} l={limbs} late limb {limb}")
    return builder.plan


# Accumulator limbs written by the last group of one output phase and read by the
# next output phase, which starts beside that group: the special limb p0 of
# component 0 (workspace limb l), which digit 0 writes last and the last digit reads
# first, and ciphertext limbs that the last digit writes last and MOUT reads.
LATE_OLDER_CASES = [((12, 4, 2, 2, 4), 4), ((12, 4, 2, 2, 4), 1), ((12, 2, 1, 1, 2), 0)]


def late_older_plan(build):
    builder = KeyBuilder(build, 443)
    for index, ((log_n, q_limbs, p_limbs, alpha, limbs), limb) in enumerate(LATE_OLDER_CASES):
        params = builder.shape_params(log_n, q_limbs, p_limbs, skip=index)
        builder.new_phase({1: builder.slot(params)})
        builder.keyswitch(1, params, alpha, limbs,
                          name=f"Q={q_limbs} K={p_limbs} alpha={alpha} l={limbs} late limb {limb}")
    return builder.plan


PLANS = {"ksw_step_late_write": late_write_plan, "ksw_step_late_older": late_older_plan}


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


async def late_writes(dut, seed, plan_of, cases, label):
    """Each phase with the B responses of its case's accumulator limb held back."""
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    plan = plan_of(env.build)
    await prepare(env, plan)
    for number, (phase, (_, limb)) in enumerate(zip(plan.phases, cases)):
        job = [job for job in phase.jobs if job.descriptor.opcode == d.OP_KEYSWITCH][0]
        params = plan.slots[phase.binds[1]]
        step = limb_bytes(params.log_n)
        start = job.descriptor.addr[5] + limb * step
        env.delay_ranges[:] = [(start, start + step, WRITE_HOLD_CYCLES)]
        budget = phase_cycles(env.build, plan, phase) + 4 * WRITE_HOLD_CYCLES
        await run_phase(env, plan, phase, f"{job.name}, phase {number}", budget=budget)
        print(f"{label} build={env.build.name} case={job.name} cycles={env.cycle}")
    env.delay_ranges.clear()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_step_late_write(dut):
    """The phases behind a late write of a DOUT pass.

    The B responses of one accumulator limb come WRITE_HOLD_CYCLES late. The
    next phase starts while the DOUT before it may still have passes open, and
    the limb is read back by a later phase, which must wait for every pass of
    that DOUT to end. The memory responder reports any read issued over a write
    that waits for B, and the job must match the model.
    """
    await late_writes(dut, 641, late_write_plan, LATE_WRITE_CASES, "KSW_STEP_LATE_WRITE")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_step_late_older(dut):
    """An output phase whose passes read a limb that the older threads before it write late.

    DOUT of a later digit or slice and MOUT start once their inputs are loaded,
    beside the last group of the output phase before. That group's write of one
    accumulator limb answers WRITE_HOLD_CYCLES late, and the new phase reads the
    limb, so its passes must wait for the older threads and their write streams.
    The memory responder reports any read issued over a write that waits for B,
    and the job must match the model.
    """
    await late_writes(dut, 643, late_older_plan, LATE_OLDER_CASES, "KSW_STEP_LATE_OLDER")


async def older_kill(dut, seed, points):
    """Kills in the first cycle of MIN or of MOUT, each followed by the same job exactly.

    MIN starts behind the last conversion of the last digit's DOUT, whose last
    group then holds back its transforms, and MOUT starts once MIN has ended,
    beside DOUT threads that may still run. A kill there stops two phases at
    once and must still end within the stop bound of the Interface
    specification, with nothing of the job requested after it. Context 2 keeps
    its ring filled with NTT and ADD jobs.
    """
    env, watch, stream, case = await kill_setup(dut, seed, (d.OP_NTT, d.OP_ADD))
    build = env.build

    slots = len(dut.ksw_phase_job.value) // 8

    def kinds():
        value = int(dut.ksw_phase_job.value)
        return [(value >> (8 * slot)) & 7 for slot in range(slots)]

    def at_kind(kind):
        # A job slot keeps the phase code of its last job, so we follow the slot
        # that enters a digit phase, which only the new job does
        async def wait():
            fresh = []
            for _ in range(case["budget"]):
                await RisingEdge(dut.clk_i)
                if not fresh:
                    fresh = [slot for slot, seen in enumerate(kinds()) if seen < MIN_KIND]
                    if len(fresh) > 1:
                        raise AssertionError(f"two job slots in a digit phase: {kinds()}")
                elif kinds()[fresh[0]] == kind:
                    return
            raise AssertionError(f"no phase of kind {kind} within {case['budget']} cycles")
        return wait

    stream.start()
    for label, kind in points:
        killed, stop = await kill_and_rerun(env, watch, case, label, lambda *_: True, 0,
                                            beside=at_kind(kind))
        print(f"KSW_STEP_OLDER_KILL build={build.name} point={label!r} stop={stop} "
              f"stop_bound={stop_bound(build, STREAM_LATENCY)}")
    stream.stop()
    await settle(env, 400000, "the stream's last jobs")
    await env.check_registers()
    await env.finish()


KILL_AT_MIN = ("kill at the start of MIN", MIN_KIND)
KILL_AT_MOUT = ("kill at the start of MOUT", MOUT_KIND)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_step_min_kill(dut):
    """A kill while MIN runs beside the held transforms of the last digit's DOUT."""
    await older_kill(dut, 645, [KILL_AT_MIN])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_step_mout_kill(dut):
    """A kill while MOUT starts beside the older threads of the phase before."""
    await older_kill(dut, 646, [KILL_AT_MOUT])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_step_kill_twice(dut):
    """A kill at the start of MIN, the exact job after it, then a kill at the start of MOUT."""
    await older_kill(dut, 645, [KILL_AT_MIN, KILL_AT_MOUT])
