"""Review cases of the KEYSWITCH overlap rules and the ModDown own-limb form in agt_cmd."""

import cocotb

from cmd_env import CAUSE, CODE_DONE, CODE_KILLED
from ksw_env import keyswitch_word
from ksw_rules import LOAD
from ksw_unit_tests import (TIMEOUT, addresses, check_rules, commit, run_shapes, setup,
                            watchdog_cycles)

# (log N, Q, K, alpha, l, destination at the source). At N = 2^14 the small
# build keeps 18 input buffers, so alpha = 19 or l = 20 converts a digit in two
# slices and K = 24 the special limbs in two.
SLICED_SHAPES = [(14, 24, 24, 19, 24, 2), (14, 24, 24, 24, 20, 3)]

# One digit (MULC finishing), dnum 4 with one-limb digits and a short last digit
FORM_SHAPES = [(12, 4, 4, 4, 3, 2), (12, 8, 2, 2, 2, 3), (12, 8, 2, 2, 7, 2),
               (12, 4, 1, 1, 4, 3), (12, 8, 4, 4, 1, 2), (12, 6, 3, 3, 4, None)]


@cocotb.test(**TIMEOUT)
async def ksw_review_sliced_digits(dut):
    """A digit and the special limbs in slices at dnum 2 and at one digit, B up to 3,000 late."""
    env = await setup(dut, 91)
    env.ready_prob = 0.7
    env.stream_late = (0, 2000)
    env.b_latency = (10, 3000)
    await run_shapes(env, SLICED_SHAPES, [1], "sliced digits")
    env.check()


@cocotb.test(**TIMEOUT)
async def ksw_review_two_forms(dut):
    """The new ModDown forms on two contexts at once, with late streams and B responses."""
    env = await setup(dut, 92)
    env.ready_prob = 0.6
    env.stream_late = (0, 3000)
    env.b_latency = (10, 3000)
    await run_shapes(env, FORM_SHAPES, [1, 2], "two forms at once")
    env.check()


@cocotb.test(**TIMEOUT)
async def ksw_review_late_kills(dut):
    """Kills in ModDown of one-digit and dnum 4 jobs, then the same job exactly.

    Kill k lands up to 1,500 cycles after the job's (k + 1)-th load of a
    workspace limb, which only MIN issues, so every kill falls in ModDown
    while its loads, transforms and own-limb passes run.
    """
    env = await setup(dut, 93)
    env.ready_prob = 0.7
    env.b_latency = (10, 1500)
    ctx = 1
    for number, shape in enumerate([FORM_SHAPES[0], FORM_SHAPES[2]]):
        log_n, q_limbs, p_limbs, alpha, limbs, in_place = shape
        work = addresses(number, in_place)[5]
        work_end = work + 2 * (limbs + p_limbs) * 9 * (1 << log_n) // 2

        def min_loads():
            return sum(1 for rules in env.rules.values() for task in rules.tasks
                       if task.op == LOAD and work <= task.mem_addr < work_end)

        await commit(env, number, log_n, q_limbs, p_limbs)
        word = keyswitch_word(limbs, alpha, addresses(number, in_place))
        for kill in range(3):
            env.set_ring(ctx, 0x4_0000, 4, number)
            count = len(env.statuses(ctx))
            env.put(ctx, word)
            await env.wait_for(lambda k=kill: min_loads() > k, watchdog_cycles(shape),
                               f"shape {shape} kill {kill}: MIN load")
            await env.cycles(env.rng.randint(0, 1500))
            if len(env.statuses(ctx)) > count:
                env.fail(f"shape {shape} kill {kill}: the job ended before the kill")
            events = len(env.ctx_events(ctx))
            env.kill(ctx)
            await env.wait_for(lambda: len(env.statuses(ctx)) > count
                               and len(env.ctx_events(ctx)) > events
                               and not env.state(ctx)["killing"], watchdog_cycles(shape),
                               f"shape {shape} kill {kill}")
            status = env.statuses(ctx)[-1]
            if (status["code"], status["cause"]) != (CODE_KILLED, CAUSE["KILL"]):
                env.fail(f"shape {shape} kill {kill}: status {status}")
            await env.wait_for(env.idle, 20000, f"idle after shape {shape} kill {kill}")
        env.set_ring(ctx, 0x4_0000, 4, number)
        count = len(env.statuses(ctx))
        env.put(ctx, word)
        await env.wait_for(lambda: len(env.statuses(ctx)) > count, watchdog_cycles(shape),
                           f"the job after the kills of {shape}")
        status = env.statuses(ctx)[-1]
        if (status["code"], status["cause"]) != (CODE_DONE, 0):
            env.fail(f"the job after the kills of {shape}: status {status}")
    check_rules(env, "late kills")
    env.check()
