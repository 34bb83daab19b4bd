"""Rate of ADD and MUL jobs against the read bandwidth of the AXI ports, full build.

The cocotb test in this file serves both builds. It runs only when AGT_ALU_RATE=1,
because jobs of many limbs at the largest N take minutes to simulate.
"""

import json
import os
from pathlib import Path

import cocotb
import numpy as np
import pytest

import top_runner

BUILD = "full"
RATE = os.environ.get("AGT_ALU_RATE") == "1"
LIMBS = int(os.environ.get("AGT_ALU_RATE_LIMBS", "8"))
LATENCIES = (0, 200)
DATA_BASE = 0x0000_4321_0000_0000
RING_BASE = 0x0000_1357_0000_0000
REGION = 1 << 26
CYCLE_US = 0.0025


def job_rate(env, limbs, cycles, log_n):
    """Cycles per limb and the fraction of the read bound that they reach."""
    limb_bytes = 9 << (log_n - 1)
    bound = 2 * limbs * limb_bytes / (64 * env.build.axi_ports)
    return cycles / limbs, bound / cycles


@cocotb.test(timeout_time=2_000_000, timeout_unit="us")
async def alu_rate(dut):
    """ADD and MUL jobs of many limbs at the largest N, timed from doorbell to status write."""
    from agt_env import AxiProfile, Env
    from agt_model import desc as d
    from agt_model.host import make_params, random_limbs

    latency = int(os.environ.get("AGT_ALU_RATE_LATENCY", "0"))
    output = Path(os.environ.get("AGT_RESULTS_DIR", ".")) / f"alu_rate_{latency}.json"
    output.unlink(missing_ok=True)
    env = Env(dut, 41)
    await env.start(AxiProfile.fixed(latency))
    build = env.build
    log_n = build.log_n_max
    params = make_params(build, log_n, LIMBS)
    await env.program_slot(0, params)
    await env.wait_commit(0, 2000)
    await env.setup_ring(0, RING_BASE, bind=0)
    rng = np.random.default_rng(41)
    env.place_limbs(DATA_BASE, random_limbs(rng, params, LIMBS))
    env.place_limbs(DATA_BASE + REGION, random_limbs(rng, params, LIMBS))
    figures = {}
    for name, opcode in (("ADD", d.OP_ADD), ("MUL", d.OP_MUL)):
        for limbs in (LIMBS, LIMBS - 2):
            job = d.Descriptor(opcode=opcode, limbs=limbs,
                               addr=[DATA_BASE, DATA_BASE + REGION, DATA_BASE + 2 * REGION, 0, 0, 0])
            await env.submit(0, [job])
            doorbell = env.cycle
            await env.wait_idle(40000 + limbs * 20000, settle=4)
            figures[(name, limbs)] = env.ends[-1][3] - doorbell
        cycles = figures[(name, LIMBS)]
        per_limb, fraction = job_rate(env, LIMBS, cycles, log_n)
        steady = figures[(name, LIMBS)] - figures[(name, LIMBS - 2)]
        steady_limb, steady_fraction = job_rate(env, 2, steady, log_n)
        print(f"ALU_RATE build={build.name} op={name} N={1 << log_n} limbs={LIMBS} latency={latency} "
              f"cycles={cycles} per_limb={per_limb:.0f} of_read_bound={100 * fraction:.1f}% "
              f"steady_per_limb={steady_limb:.0f} steady_of_read_bound={100 * steady_fraction:.1f}%")
    await env.finish()
    output.write_text(json.dumps({f"{name}_{limbs}": cycles for (name, limbs), cycles in figures.items()}))


# A skipped test counts as failed, so without AGT_ALU_RATE=1 the file holds no test
if RATE:

    built = top_runner.built_fixture(BUILD)

    @pytest.mark.parametrize("latency", LATENCIES)
    def test_alu_rate(built, latency):
        top_runner.run(BUILD, "alu_rate", extra_env={"AGT_ALU_RATE_LATENCY": str(latency)},
                       module="test_top_full_alu_rate")
