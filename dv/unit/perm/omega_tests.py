"""cocotb test of the Omega network under affine destination tags."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

import unit_bench

SMALL = os.environ.get("AGT_PERM_BUILD") == "small"
LOG_W = 6 if SMALL else 8
W = 1 << LOG_W
FULL_DRAW = 600


def pack(values, width):
    total = 0
    for i, value in enumerate(values):
        total |= value << (width * i)
    return total


def unpack(value, width, count):
    mask = (1 << width) - 1
    return [(value >> (width * i)) & mask for i in range(count)]


@cocotb.test()
async def affine_permutations(dut):
    """Every a x + b of the small build's width, a seeded draw of the full build's."""
    rng = random.Random(17)
    maps = [(a, b) for a in range(1, W, 2) for b in range(W)]
    if not SMALL:
        maps = rng.sample(maps, FULL_DRAW)
    await unit_bench.power_up(dut, dict(valid_i=0, tag_i=0))
    await unit_bench.release_reset(dut)
    sent = deque()
    checked = 0
    pending = list(maps)
    idle = 0
    while checked < len(maps):
        await FallingEdge(dut.clk_i)
        if dut.valid_o.value == 1:
            a, b = sent.popleft()
            got = unpack(int(dut.source_o.value), LOG_W, W)
            want = [0] * W
            for x in range(W):
                want[(a * x + b) % W] = x
            assert got == want, f"a={a} b={b}: lanes differ"
            checked += 1
        # idle cycles between some maps exercise the valid pipeline
        if pending and rng.random() < 0.9:
            a, b = pending.pop(0)
            dut.tag_i.value = pack([(a * x + b) % W for x in range(W)], LOG_W)
            dut.valid_i.value = 1
            sent.append((a, b))
        else:
            dut.valid_i.value = 0
            idle += 1
        assert idle < len(maps) + 100, "network output stopped"
    dut._log.info(f"OMEGA lanes={W} maps={len(maps)} all routed without conflict")
