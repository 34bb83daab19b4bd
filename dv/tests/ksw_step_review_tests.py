"""Review cases of the KEYSWITCH phase steps, against the model."""

import cocotb

from agt_env import AxiProfile, Env
from agt_model import desc as d
from agt_model.memory import limb_bytes
from ksw_tests import STREAM_LATENCY, TIMEOUT_US, KeyBuilder, phase_cycles, run_phase
from ops_tests import prepare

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


PLANS = {"ksw_step_late_write": late_write_plan}


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


async def late_write(dut, seed):
    """The phases after a DOUT pass whose write waits for B.

    The B responses of one accumulator limb come WRITE_HOLD_CYCLES late. The
    next phase starts while the DOUT before it may still have passes open, and
    the limb is read back by a later phase, which must wait for every pass of
    that DOUT to end. The memory responder reports any read issued over a write
    that waits for B, and the job must match the model.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(STREAM_LATENCY))
    plan = late_write_plan(env.build)
    await prepare(env, plan)
    for number, (phase, (_, limb)) in enumerate(zip(plan.phases, LATE_WRITE_CASES)):
        job = [job for job in phase.jobs if job.descriptor.opcode == d.OP_KEYSWITCH][0]
        params = plan.slots[phase.binds[1]]
        step = limb_bytes(params.log_n)
        start = job.descriptor.addr[5] + limb * step
        env.delay_ranges[:] = [(start, start + step, WRITE_HOLD_CYCLES)]
        budget = phase_cycles(env.build, plan, phase) + 4 * WRITE_HOLD_CYCLES
        await run_phase(env, plan, phase, f"{job.name}, phase {number}", budget=budget)
        print(f"KSW_STEP_LATE_WRITE build={env.build.name} case={job.name} cycles={env.cycle}")
    env.delay_ranges.clear()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ksw_step_late_write(dut):
    """The phases behind a late write of a DOUT pass."""
    await late_write(dut, 641)
