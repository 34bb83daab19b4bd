"""cocotb tests of the four limb contexts of agt_ntt and agt_twid."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import ntt_ref
import ntt_tests
from ntt_tests import LOG_N_MAX, Bench, Limb, buffer_rows, run_limbs

WATCHDOG = 120000
SET_DEPTH = 12 if ntt_tests.SMALL else 4


class Watch:
    """Cycle counts of the queue states the tests must reach."""

    def __init__(self, dut):
        self.dut = dut
        self.all_contexts = 0
        self.sets_full = 0
        self.push_with_pop = 0
        self.uses_max = 0
        self.stop = False
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        twid = dut.u_twid
        sets = twid.u_sets
        while not self.stop:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.rst_ni.value != 1:
                continue
            if int(dut.u_ntt.ctx_valid_q.value) == 0xF:
                self.all_contexts += 1
            if int(sets.count_q.value) == SET_DEPTH:
                self.sets_full += 1
            if sets.push.value == 1 and sets.pop.value == 1:
                self.push_with_pop += 1
            if twid.set_uses_valid.value == 1:
                self.uses_max = max(self.uses_max, int(twid.set_uses.value))


@cocotb.test()
async def large_then_four_small(dut):
    """An N = 2^max limb, then five N = 2^12 limbs of their own moduli and both directions.

    Four contexts fill, the fifth limb takes the large limb's context and
    table slot, and the small limbs' root squares run beside the large limb.
    """
    rng = random.Random(21)
    bench = Bench(dut)
    await bench.start(WATCHDOG)
    watch = Watch(dut)
    large = Limb(rng, LOG_N_MAX, False, base=0, q=ntt_ref.ntt_prime_random(LOG_N_MAX, rng))
    limbs = [large]
    base = buffer_rows(LOG_N_MAX)
    for i in range(5):
        limbs.append(Limb(rng, 12, bool(i % 2 == 0), base=base,
                          q=ntt_ref.ntt_prime_random(12, rng)))
        base += buffer_rows(12)
    await run_limbs(bench, limbs)
    watch.stop = True
    print(f"NTT_REVIEW large_then_four_small all_contexts={watch.all_contexts} "
          f"sets_full={watch.sets_full} push_with_pop={watch.push_with_pop} "
          f"uses_max={watch.uses_max}")
    assert watch.all_contexts > 0, "four limb contexts never all taken"


@cocotb.test()
async def contexts_reused_under_backpressure(dut):
    """Nine limbs of every N and direction behind a slow done consumer and port contention.

    Every context is used at least twice while the ring stalls on the
    scratchpad, so the set queue fills and sets are pushed while the ring takes one.
    """
    rng = random.Random(22)
    bench = Bench(dut)
    await bench.start(WATCHDOG)
    watch = Watch(dut)
    plan = [12, LOG_N_MAX, 12, 12, 13, 12, LOG_N_MAX, 12, 12]
    limbs = []
    base = 0
    for i, log_n in enumerate(plan):
        limbs.append(Limb(rng, log_n, bool(rng.randrange(2)), base=base,
                          q=ntt_ref.ntt_prime_random(log_n, rng)))
        base += buffer_rows(log_n)
    for limb in limbs:
        await bench.write_rows(limb.base, limb.data)
    await bench.write_rows(base, [0] * (64 * ntt_tests.ROW))
    stop = [False]
    cocotb.start_soon(bench.throttle_done(rng, stop))
    cocotb.start_soon(bench.contend(rng, stop, base, 64))
    for limb in limbs:
        await bench.submit(limb)
    dones = await bench.wait_dones(len(limbs))
    stop[0] = True
    watch.stop = True
    await ClockCycles(dut.clk_i, 8)
    print(f"NTT_REVIEW contexts_reused all_contexts={watch.all_contexts} "
          f"sets_full={watch.sets_full} push_with_pop={watch.push_with_pop} "
          f"uses_max={watch.uses_max}")
    assert [tag for tag, _ in dones] == [limb.tag for limb in limbs]
    for limb in limbs:
        got = await bench.read_rows(limb.dst, limb.rows)
        assert got == limb.expected(), f"N=2^{limb.log_n} wrong"
    assert watch.all_contexts > 0, "four limb contexts never all taken"
    assert watch.sets_full > 0, "set queue never full"
    assert watch.push_with_pop > 0, "no set pushed in the cycle one was taken"


@cocotb.test()
async def reset_with_four_limbs(dut):
    """Reset while four limbs are in the datapath, then a large and a small limb."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start(WATCHDOG)
    limbs = []
    base = 0
    for i, log_n in enumerate([LOG_N_MAX, 12, 12, 13]):
        limbs.append(Limb(rng, log_n, bool(i % 2), base=base))
        base += buffer_rows(log_n)
    after = [Limb(rng, LOG_N_MAX, True, base=base),
             Limb(rng, 12, False, base=base + buffer_rows(LOG_N_MAX))]
    for limb in limbs + after:
        await bench.write_rows(limb.base, limb.data)
    for limb in limbs:
        await bench.submit(limb)
    # Reset once sets of the large limb's row pass are queued
    while not (int(dut.u_ntt.ctx_valid_q.value) == 0xF
               and int(dut.u_twid.set_count.value) != 0
               and int(dut.u_twid.gen_pass_q.value) != 0):
        await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, rng.randrange(5, 60))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    bench.dones.clear()
    dut.rst_ni.value = 1
    for limb in after:
        await bench.submit(limb)
    dones = await bench.wait_dones(2)
    assert [tag for tag, _ in dones] == [limb.tag for limb in after]
    await ClockCycles(dut.clk_i, 300)
    assert not bench.dones, "completion of a task from before the reset"
    for limb in after:
        got = await bench.read_rows(limb.dst, limb.rows)
        assert got == limb.expected(), f"N=2^{limb.log_n} wrong after reset"


# The Interface specification's NTT row of the stop bound before the memory
# term, at the largest N of each build, less its 64 cycles of sequencer time
STOP_BOUND_NTT = {"small": 22720 - 64, "full": 33856 - 64}
JOB_SLOTS = 2 if ntt_tests.SMALL else 4


@cocotb.test()
async def stop_bound_limbs_ahead(dut):
    """Limbs ahead of a kill at the largest N: four in the contexts and one per job slot.

    The moment the fourth limb is taken stands for a kill of the job whose
    task waits in the last job slot's register. Every limb taken or waiting
    then runs to its end before the killed job's status can be written, and
    that time must be within the stop bound, which counts C_U = 2 limbs for
    agt_ntt. The results are not checked here.
    """
    rng = random.Random(24)
    bench = Bench(dut)
    await bench.start(WATCHDOG * 4)
    rows = buffer_rows(LOG_N_MAX)
    count = 4 + JOB_SLOTS
    limbs = [Limb(rng, LOG_N_MAX, bool(i % 2), base=i * rows,
                  q=ntt_ref.ntt_prime_random(LOG_N_MAX, rng)) for i in range(count)]
    for limb in limbs:
        await bench.write_rows(limb.base, limb.data)
    taken = []
    for limb in limbs:
        taken.append(await bench.submit(limb))
    dones = await bench.wait_dones(count)
    kill = taken[3]
    stop = dones[-1][1] - kill
    bound = STOP_BOUND_NTT[ntt_tests.BUILD]
    line = (f"NTT_STOP build={ntt_tests.BUILD} N=2^{LOG_N_MAX} limbs={count} "
            f"taken={taken} last_done={dones[-1][1]} stop_cycles={stop} bound={bound}")
    dut._log.info(line)
    print(line)
    assert stop <= bound, f"{count} limbs took {stop} cycles after the kill, above {bound}"
