"""Review cases of agt_ksw_pass at the phase steps of a KEYSWITCH."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from ksw_pass_tests import MUL, Bench, start


async def grant_with_step(dut, lead):
    """Thread 2 asks for a pass lead cycles before a phase step, or in its cycle at lead 0.

    agt_ksw_pass grants a free pass in the cycle of the ask. The thread belongs to
    the phase that steps, so it runs on as an older thread, and its pass must
    count as earlier until it retires (Key switching, Phase steps). The DIN to
    DOWN step of the next digit waits on earlier_idle_o before DOWN reads back
    the accumulator limbs that this pass may still be writing.
    """
    await start(dut)
    bench = Bench(dut, 51, stall=0.0)
    await FallingEdge(dut.clk_i)
    bench.set_pc(2, 2)
    bench.set_want(2, 2, MUL)
    for _ in range(lead):
        await FallingEdge(dut.clk_i)
    dut.phase_step_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.phase_step_i.value = 0
    await ReadOnly()
    if int(dut.idle_o.value):
        raise AssertionError("no pass was granted to thread 2")
    if int(dut.earlier_idle_o.value):
        raise AssertionError(f"a pass granted {lead} cycles before the phase step does not "
                             "count as earlier")
    pass_index = await bench.wait_ready(2)
    bench.clear_want(2)
    await bench.issue(2)
    await bench.done(2)
    for role in (0, 2):
        await bench.end(3 * pass_index + role)
    await bench.wait_idle()
    if not int(dut.earlier_idle_o.value):
        raise AssertionError("earlier passes left after the retire")


@cocotb.test()
async def grant_before_step(dut):
    """A pass granted the cycle before a phase step counts as earlier."""
    await grant_with_step(dut, 1)


@cocotb.test()
async def grant_in_step_cycle(dut):
    """A pass granted in the cycle of a phase step counts as earlier."""
    await grant_with_step(dut, 0)
