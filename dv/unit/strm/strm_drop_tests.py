"""Misses dropped by the prefetcher's full miss queues, counted on the prefetch workloads."""

import os

import cocotb

from strm_tests import (PF_ADAPTIVE, PF_DEGREE_ONE, PF_OFF, Limb, restart, run_load_sequence,
                        short_stream_plan, start)

MODES = {PF_DEGREE_ONE: "degree_one", PF_ADAPTIVE: "adaptive"}


def popcount(value):
    return bin(value).count("1")


@cocotb.test()
async def prefetch_drops(dut):
    """Misses offered to the prefetcher and misses its queues dropped, per mode and workload."""
    env = await start(dut, 10, PF_OFF)
    strm = dut.u_dut
    counters = {"misses": 0, "drops": 0}

    # Misses offered to the queues, and the drop events of full queues
    def count(_env):
        if int(strm.u_pf.mode_i.value) == PF_OFF:
            return
        counters["misses"] += popcount(int(strm.u_pf.miss_valid_i.value))
        counters["drops"] += popcount(int(strm.pf_drop_evt.value))

    env.checks.append(count)
    build = os.environ.get("AGT_STRM_BUILD", "full")
    for mode, name in MODES.items():
        await restart(env, mode)
        for workload in ("short", "long"):
            counters.update(misses=0, drops=0)
            env.mem.reads.clear()
            issued_before = env.pf_issued
            claimed_before = env.pf_claimed
            if workload == "short":
                plan = short_stream_plan(env, 77)
                bursts = await run_load_sequence(env, plan, env.seqs)
            else:
                limbs = [Limb(env, 12, 0x600000 + i * 18 * 1024, coefs=[0] * 4096)
                         for i in range(8)]
                bursts = await run_load_sequence(env, [[(limb, limbs[-1].end)
                                                        for limb in limbs]], 1)
            issued = env.pf_issued - issued_before
            claimed = env.pf_claimed - claimed_before
            print(f"PREFETCH_DROPS build={build} mode={name} workload={workload} "
                  f"misses={counters['misses']} dropped={counters['drops']} bursts={bursts} "
                  f"prefetched={issued} claimed={claimed}")
