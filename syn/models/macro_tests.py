"""cocotb test of the ASAP7 macro view of agt_ram_1r1w against a Python array."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CYCLES = 6000


@cocotb.test()
async def random_traffic(dut):
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    rng = random.Random(width * 7919 + depth)
    mask = (1 << width) - 1

    dut.clk_i.value = 0
    dut.rd_en_i.value = 0
    dut.wr_en_i.value = 0
    dut.rd_addr_i.value = 0
    dut.wr_addr_i.value = 0
    dut.wr_data_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())

    # Fill every word once, so later reads never see an unwritten word
    model = [rng.getrandbits(width) for _ in range(depth)]
    for address, word in enumerate(model):
        await FallingEdge(dut.clk_i)
        dut.wr_en_i.value = 1
        dut.wr_addr_i.value = address
        dut.wr_data_i.value = word

    # Reads and writes with random enables, never on one address in one cycle.
    # The output is checked at each falling edge, so holding between reads is
    # checked as well.
    expected = None
    checked = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.clk_i)
        if expected is not None:
            got = int(dut.rd_data_o.value)
            assert got == expected, f"read data {got:#x}, expected {expected:#x}"
            checked += 1
        rd_en = rng.random() < 0.6
        wr_en = rng.random() < 0.5
        rd_addr = rng.randrange(depth)
        wr_addr = rng.randrange(depth)
        if wr_en and rd_en and wr_addr == rd_addr:
            wr_en = False
        word = rng.getrandbits(width)
        dut.rd_en_i.value = int(rd_en)
        dut.rd_addr_i.value = rd_addr
        dut.wr_en_i.value = int(wr_en)
        dut.wr_addr_i.value = wr_addr
        dut.wr_data_i.value = word
        if rd_en:
            expected = model[rd_addr]
        if wr_en:
            model[wr_addr] = word & mask
    assert checked > CYCLES // 2, "too few reads were checked"
    dut._log.info("checked %d cycles of %dx%d", checked, depth, width)
