"""Load stream rate of one sequencer and prefetch counters, measured in the unit bench."""

import os

import cocotb
from cocotb.triggers import ClockCycles

from strm_env import DEGREE_CAP
from strm_model import BLOCK
from strm_read_tests import PullDriver, check_exact, read_stream
from strm_tests import (PF_ADAPTIVE, Limb, check_done, check_rows, load_task, restart, start,
                        wait_dones, wait_quiet, wait_until)

PORT_BYTES = 64
LATENCIES = (0, 200, 400)
# Read data of the oldest burst first, or of a random burst due, as AXI allows
ORDERS = tuple(os.environ.get("AGT_STRM_RATE_ORDERS", "oldest,random").split(","))
LIMBS = 4
TARGET = 0.9


def popcount(value):
    return bin(value).count("1")


def fast_knobs(env, latency, oldest=True):
    knobs = env.knobs
    knobs.r_oldest = oldest
    knobs.read_latency = (latency, latency)
    knobs.write_latency = (latency, latency)
    knobs.r_gap = 0.0
    knobs.ar_ready = knobs.aw_ready = knobs.w_ready = 1.0
    knobs.spad_ready = knobs.done_ready = 1.0


def watch_prefetcher(env):
    """Prefetch events, misses offered to and dropped by the miss queues, and the top degree."""
    dut = env.dut
    strm = dut.u_dut
    counters = {"issued": 0, "claimed": 0, "misses": 0, "dropped": 0, "degree": 0}

    def sample(_env):
        counters["issued"] += popcount(int(strm.pf_issue_evt.value))
        counters["claimed"] += popcount(int(strm.pf_claim_evt.value))
        counters["dropped"] += popcount(int(strm.pf_drop_evt.value))
        valid = int(strm.u_pf.miss_valid_i.value)
        if valid and int(strm.u_pf.mode_i.value) != 0:
            counters["misses"] += popcount(valid)
        counters["degree"] = max(counters["degree"], int(strm.pf_hit_degree.value))

    env.checks.append(sample)
    return counters


@cocotb.test()
async def load_rate(dut):
    """Back-to-back whole-limb loads of one sequencer at 0, 200 and 400 cycles of latency."""
    env = await start(dut, 30, PF_ADAPTIVE)
    counters = watch_prefetcher(env)
    log_n = env.log_n_max
    bound = PORT_BYTES * env.ports
    base = 0x100000
    limbs = []
    for index in range(LIMBS):
        limb = Limb(env, log_n, base + index * (9 << (log_n - 1)))
        limb.place(env)
        limbs.append(limb)
    rows = len(limbs[0].rows)
    results = {}
    # Serial issue hands over each task only after the completion of the one before
    runs = [(order, latency, False) for order in ORDERS for latency in LATENCIES]
    runs.append(("oldest", 200, True))
    for order, latency, serial in runs:
        await restart(env, PF_ADAPTIVE)
        fast_knobs(env, latency, order == "oldest")
        for key in counters:
            counters[key] = 0
        env.spad.expect_rot.clear()
        for index in range(2):
            env.spad.expect(rows * index, rows)
        begin = env.cycle
        for index, limb in enumerate(limbs):
            env.task_queues[0].append(load_task(limb, rows * (index % 2), oper_end=limbs[-1].end,
                                                tag=index))
            if serial:
                await wait_dones(env, index + 1, 100000)
        await wait_dones(env, LIMBS, 100000)
        for index, done in enumerate(env.dones):
            check_done(done, index)
        check_rows(env, limbs[-2], rows * ((LIMBS - 2) % 2))
        check_rows(env, limbs[-1], rows * ((LIMBS - 1) % 2))
        limb_bytes = limbs[0].blocks * BLOCK
        period = (env.dones[-1].cycle - env.dones[0].cycle) / (LIMBS - 1)
        steady = limb_bytes / period
        overall = LIMBS * limb_bytes / (env.dones[-1].cycle - begin)
        if not serial:
            results[(order, latency)] = dict(counters, rate=steady / bound)
        dut._log.info(
            "STRM_LOAD_RATE build=%s order=%s serial=%d log_n=%d latency=%d limbs=%d "
            "cycles_per_limb=%.1f bytes_per_cycle=%.1f of_bound=%.3f overall_of_bound=%.3f "
            "prefetched=%d claimed=%d misses=%d dropped=%d top_degree=%d",
            env.build, order, serial, log_n, latency, LIMBS, period, steady, steady / bound,
            overall / bound, counters["issued"], counters["claimed"], counters["misses"],
            counters["dropped"], counters["degree"])
        env.job_end = 0
        await ClockCycles(dut.clk_i, 1)
        await wait_quiet(env)
    if os.environ.get("AGT_STRM_RATE_CHECK", "1") == "1":
        result = results[("oldest", 200)]
        assert result["rate"] >= TARGET, f"load stream at {result['rate']:.1%} of the read bound"
        assert result["degree"] == DEGREE_CAP, f"prefetch degree reached only {result['degree']}"
        efficiency = result["claimed"] / result["issued"]
        assert efficiency >= TARGET, f"prefetch efficiency {efficiency:.1%}"


@cocotb.test()
async def read_rate(dut):
    """One pass read stream with the cap of a whole pass, and a key and an accumulator stream
    pulled in step with half of it each, at 200 cycles of latency with adaptive prefetch."""
    env = await start(dut, 31, PF_ADAPTIVE)
    counters = watch_prefetcher(env)
    driver = PullDriver(env)
    lanes = len(dut.wvec_data) // 36
    groups = 4 << (env.log_n_max - 12)
    bound = PORT_BYTES * env.ports
    for label, count, cap in (("one", 1, 14), ("two", 2, 7)):
        await restart(env, PF_ADAPTIVE)
        driver.reset()
        driver.passes.clear()
        driver.finished.clear()
        fast_knobs(env, 200, True)
        for key in counters:
            counters[key] = 0
        streams = [read_stream(env, 0, sid, 0x1000000 * (sid + 1), groups, cap)
                   for sid in range(count)]
        for stream in streams:
            driver.open(stream)
        work = driver.run_pass(streams)
        await wait_until(env, lambda: work in driver.finished, 400000, "read pass")
        check_exact(work)
        vectors = len(work.cycles)
        span = work.cycles[-1] - work.cycles[0] + 1
        coefs = vectors * lanes / span
        share = count * coefs * 36 / 8 / bound
        dut._log.info(
            "STRM_READ_RATE build=%s streams=%s log_n=%d latency=200 cap=%d vectors=%d "
            "cycles=%d coefs_per_cycle=%.2f of_pull_rate=%.3f of_port_bound=%.3f "
            "prefetched=%d claimed=%d top_degree=%d",
            env.build, label, env.log_n_max, cap, vectors, span, coefs, coefs / lanes, share,
            counters["issued"], counters["claimed"], counters["degree"])
        env.job_end = 0
        await ClockCycles(dut.clk_i, 1)
        await wait_quiet(env)

