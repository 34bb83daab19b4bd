"""Review cases of agt_ksw_pass against the overlap rules of the streaming schedule."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from ksw_pass_tests import JOB, JOB_SLOTS, MAC, MUL, Bench, check_opens, start


@cocotb.test()
async def caps_at_the_opening(dut):
    """A pass takes its caps from the other job slots' loads when its streams open (rule 4).

    agt_strm takes no opening while two passes are granted with no other load
    stream busy. Another job slot's load stream then gets a task, and only
    after that does agt_strm take openings again. Every stream of the second
    pass is opened after the load stream got its task, so its read stream
    must carry the cap for one other job slot streaming.
    """
    await start(dut)
    bench = Bench(dut, 41, stall=1.0)
    other = next(j for j in range(JOB_SLOTS) if j != JOB)
    dut.load_busy_i.value = 0
    for thread in (0, 1):
        bench.set_pc(thread, 2)
        bench.set_want(thread, 2, MUL)
    await ClockCycles(dut.clk_i, 10)
    await FallingEdge(dut.clk_i)
    dut.load_busy_i.value = 1 << other
    await ClockCycles(dut.clk_i, 2)
    bench.stall = 0.0
    passes = {}
    for thread in (0, 1):
        passes[thread] = await bench.wait_ready(thread)
        bench.clear_want(thread)
    second = [entry for entry in bench.opens if entry[0] // 3 == passes[1]]
    check_opens(second, 1, MUL, 13, passes[1], others=1)


@cocotb.test()
async def passes_open_in_thread_order(dut):
    """The streams of an older thread's pass open before those of a younger one.

    Thread 0's pass is open and issued, and thread 1's MAC pass has its first
    opening waiting in agt_strm. Thread 0's pass then retires, thread 2 gets
    the freed pass, and agt_strm takes openings again. Passes open in the order
    of the threads (Key switching, differences from the streaming schedule), so
    thread 1's three streams must open before any of thread 2's.
    """
    await start(dut)
    bench = Bench(dut, 43, stall=0.0)
    bench.set_pc(0, 2)
    bench.set_want(0, 2, MUL)
    first = await bench.wait_ready(0)
    bench.clear_want(0)
    await bench.issue(0)
    bench.stall = 1.0
    bench.set_pc(1, 2)
    bench.set_want(1, 2, MAC)
    await ClockCycles(dut.clk_i, 10)
    await bench.done(0)
    for role in (0, 2):
        await bench.end(3 * first + role)
    bench.set_pc(2, 2)
    bench.set_want(2, 2, MUL)
    await ClockCycles(dut.clk_i, 10)
    bench.opens.clear()
    bench.stall = 0.0
    second = await bench.wait_ready(1)
    third = await bench.wait_ready(2)
    order = [sid // 3 for sid, *_ in bench.opens]
    expected = [second] * 3 + [third] * 2
    if order != expected:
        raise AssertionError(f"passes opened in the order {order}, expected {expected} "
                             f"(thread 1 has pass {second}, thread 2 pass {third})")
