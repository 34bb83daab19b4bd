"""cocotb tests of the SECDED codec, agt_fifo and agt_rr_arb."""

import random
from collections import deque
from itertools import combinations

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

import secded_model

FIFO_DEPTHS = [2, 4, 5]
ARB_N = 5


async def watchdog(clk, cycles):
    await ClockCycles(clk, cycles)
    raise AssertionError(f"watchdog expired after {cycles} cycles")


async def start(dut, cycles):
    # The first test writes clock and reset before the first evaluation, so no
    # assertion sees their random state. Later tests start in a read-only phase.
    if get_sim_time() == 0:
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
    else:
        await Timer(1, unit="ns")
        dut.rst_ni.value = 0
    dut.fifo_flush_i.value = 0
    dut.fifo_in_valid_i.value = 0
    dut.fifo_in_i.value = 0
    dut.fifo_out_ready_i.value = 0
    dut.arb_req_i.value = 0
    dut.arb_advance_i.value = 0
    dut.enc_data_i.value = 0
    dut.dec_code_i.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 2.5, unit="ns").start()
    cocotb.start_soon(watchdog(dut.clk_i, cycles))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def words(rng, count):
    edges = [0, (1 << secded_model.DATA_W) - 1, 1, 1 << (secded_model.DATA_W - 1)]
    return edges + [rng.getrandbits(secded_model.DATA_W) for _ in range(count)]


async def decode(dut, code):
    dut.dec_code_i.value = code
    await Timer(1, unit="ns")
    return (
        dut.dec_data_o.value.to_unsigned(),
        bool(dut.dec_corrected_o.value),
        bool(dut.dec_uncorrected_o.value),
    )


@cocotb.test()
async def secded_encoder(dut):
    await start(dut, 10_000)
    rng = random.Random(101)
    for data in words(rng, 500):
        dut.enc_data_i.value = data
        await Timer(1, unit="ns")
        assert dut.enc_code_o.value.to_unsigned() == secded_model.encode(data), hex(data)


@cocotb.test()
async def secded_single_errors(dut):
    await start(dut, 10_000)
    rng = random.Random(102)
    for data in words(rng, 4):
        code = secded_model.encode(data)
        assert await decode(dut, code) == (data, False, False)
        for position in range(secded_model.CODE_W):
            result = await decode(dut, code ^ (1 << position))
            assert result == (data, True, False), f"word {data:#x} bit {position}"


@cocotb.test()
async def secded_double_errors(dut):
    await start(dut, 50_000)
    rng = random.Random(103)
    for data in words(rng, 0)[:1] + words(rng, 2)[4:]:
        code = secded_model.encode(data)
        for first, second in combinations(range(secded_model.CODE_W), 2):
            _, corrected, uncorrected = await decode(dut, code ^ (1 << first) ^ (1 << second))
            assert (corrected, uncorrected) == (False, True), f"word {data:#x} bits {first} {second}"


async def fifo_traffic(dut, seed, cycles, flush_rate):
    rng = random.Random(seed)
    models = [deque() for _ in FIFO_DEPTHS]
    valid = [0] * len(FIFO_DEPTHS)
    data = [0] * len(FIFO_DEPTHS)
    pushed = [0] * len(FIFO_DEPTHS)
    popped = [0] * len(FIFO_DEPTHS)
    in_rate = [rng.uniform(0.3, 0.9) for _ in FIFO_DEPTHS]
    out_rate = [rng.uniform(0.3, 0.9) for _ in FIFO_DEPTHS]
    accepted = [True] * len(FIFO_DEPTHS)
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        flush = [rng.random() < flush_rate for _ in FIFO_DEPTHS]
        ready = [rng.random() < out_rate[f] for f in range(len(FIFO_DEPTHS))]
        for f in range(len(FIFO_DEPTHS)):
            # Hold the offered word until it is taken
            if accepted[f]:
                valid[f] = rng.random() < in_rate[f]
                data[f] = rng.getrandbits(16)
        dut.fifo_flush_i.value = sum(int(x) << f for f, x in enumerate(flush))
        dut.fifo_in_valid_i.value = sum(int(x) << f for f, x in enumerate(valid))
        dut.fifo_in_i.value = sum(x << (16 * f) for f, x in enumerate(data))
        dut.fifo_out_ready_i.value = sum(int(x) << f for f, x in enumerate(ready))
        await ReadOnly()
        in_ready = dut.fifo_in_ready_o.value.to_unsigned()
        out_valid = dut.fifo_out_valid_o.value.to_unsigned()
        out = dut.fifo_out_o.value.to_unsigned()
        count = dut.fifo_count_o.value.to_unsigned()
        for f, depth in enumerate(FIFO_DEPTHS):
            model = models[f]
            assert (count >> (3 * f)) & 7 == len(model), f"fifo {f} count"
            assert (in_ready >> f) & 1 == int(len(model) < depth), f"fifo {f} ready"
            assert (out_valid >> f) & 1 == int(len(model) > 0), f"fifo {f} valid"
            push = valid[f] and (in_ready >> f) & 1
            pop = ready[f] and (out_valid >> f) & 1
            accepted[f] = bool(push) or not valid[f] or flush[f]
            if model:
                assert (out >> (16 * f)) & 0xFFFF == model[0], f"fifo {f} order"
            if flush[f]:
                model.clear()
                continue
            if pop:
                model.popleft()
                popped[f] += 1
            if push:
                model.append(data[f])
                pushed[f] += 1
    for f in range(len(FIFO_DEPTHS)):
        assert pushed[f] > cycles // 10 and popped[f] > cycles // 10, f"fifo {f} starved"


@cocotb.test()
async def fifo_random_traffic(dut):
    await start(dut, 6_000)
    await fifo_traffic(dut, 201, 5_000, 0.0)


@cocotb.test()
async def fifo_random_flush(dut):
    await start(dut, 6_000)
    await fifo_traffic(dut, 202, 5_000, 0.02)


async def arb_traffic(dut, seed, cycles, hold):
    rng = random.Random(seed)
    pointer = 0
    requests = [False] * ARB_N
    waited = [0] * ARB_N
    worst = 0
    grants = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        for index in range(ARB_N):
            if hold and requests[index]:
                continue
            requests[index] = rng.random() < 0.5
        advance = rng.random() < 0.7
        dut.arb_req_i.value = sum(int(x) << i for i, x in enumerate(requests))
        dut.arb_advance_i.value = int(advance)
        await ReadOnly()

        # First request at or after the pointer
        expected = next(
            ((pointer + offset) % ARB_N for offset in range(ARB_N) if requests[(pointer + offset) % ARB_N]),
            None,
        )
        gnt = dut.arb_gnt_o.value.to_unsigned()
        assert bool(dut.arb_valid_o.value) == (expected is not None)
        if expected is None:
            assert gnt == 0
            continue
        assert gnt == 1 << expected, f"grant {gnt:#x} expected {expected}"
        assert dut.arb_gnt_idx_o.value.to_unsigned() == expected
        if advance:
            pointer = (expected + 1) % ARB_N
            grants += 1
            for index in range(ARB_N):
                if requests[index] and index != expected:
                    waited[index] += 1
                    worst = max(worst, waited[index])
            waited[expected] = 0
            requests[expected] = False
    assert grants > cycles // 4
    if hold:
        assert worst <= ARB_N - 1, f"a requester waited {worst} grants"


@cocotb.test()
async def arb_fairness(dut):
    await start(dut, 6_000)
    await arb_traffic(dut, 301, 5_000, hold=True)


@cocotb.test()
async def arb_random_requests(dut):
    await start(dut, 6_000)
    await arb_traffic(dut, 302, 5_000, hold=False)
