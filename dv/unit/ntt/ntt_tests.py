"""cocotb tests of agt_ntt, agt_twid and agt_perm on agt_spad."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import ntt_ref
import unit_bench

SMALL = os.environ.get("AGT_NTT_BUILD") == "small"
BUTTERFLIES = 32 if SMALL else 128
ROW = 2 * BUTTERFLIES
LOG_N = range(12, 15) if SMALL else range(12, 17)
LOG_N_MAX = LOG_N[-1]
BUILD = "small" if SMALL else "full"

# Watchdog cycles, about twice what each test takes on the design
WATCHDOG = {
    "small": dict(forward_inverse_each_n=32000, largest_operands=30000,
                  mixed_degrees_back_to_back=32000, backpressure_and_contention=13000,
                  reset_in_traffic=4500, pass_order=50000, sets_follow_copy=4000),
    "full": dict(forward_inverse_each_n=44000, largest_operands=40000,
                 mixed_degrees_back_to_back=25000, backpressure_and_contention=5000,
                 reset_in_traffic=3000, pass_order=50000, sets_follow_copy=3000),
}[BUILD]


class Limb:
    """One transform task and its expected result."""

    def __init__(self, rng, log_n, inverse, base, dst=None, q=None, values=None, expected=None):
        self.log_n = log_n
        self.n = 1 << log_n
        self.rows = self.n // ROW
        self.inverse = inverse
        self.base = base
        self.dst = base if dst is None else dst
        self.q = q if q is not None else ntt_ref.ntt_prime(log_n)
        self.psi = ntt_ref.psi_for(self.q, log_n)
        self.mu = ntt_ref.barrett_mu(self.q)
        if values is None:
            values = [rng.randrange(self.q) for _ in range(self.n)]
        self.data = list(values)
        self.tag = rng.randrange(256)
        self._expected = expected

    def expected(self, definition=False):
        if definition:
            return ntt_ref.forward_definition(self.data, self.q, self.psi)
        if self._expected is None:
            if self.inverse:
                self._expected = ntt_ref.inverse_galois(self.data, self.q, self.psi)
            else:
                self._expected = ntt_ref.forward_galois(self.data, self.q, self.psi)
        return self._expected


class Bench(unit_bench.UnitBench):
    """One task at a time on the sequencer named by task_seq_i, every task as job 0."""

    def __init__(self, dut):
        super().__init__(dut, ROW)

    async def start(self, watchdog_cycles):
        idle = dict(task_valid_i=0, done_ready_i=1, tb_wr_valid_i=0, tb_rd_valid_i=0, task_seq_i=1)
        await super().start(watchdog_cycles, idle)

    def completion(self):
        return (int(self.dut.done_tag_o.value), self.cycle)

    async def submit(self, limb, seq=0, at_falling_edge=False):
        dut = self.dut
        if not at_falling_edge:
            await FallingEdge(dut.clk_i)
        dut.task_valid_i.value = 1
        dut.task_seq_i.value = 1 << seq
        dut.task_inverse_i.value = int(limb.inverse)
        dut.task_log_n_i.value = limb.log_n
        dut.task_q_i.value = limb.q
        dut.task_mu_i.value = limb.mu
        dut.task_psi_i.value = limb.psi
        dut.task_psi_inv_i.value = pow(limb.psi, -1, limb.q)
        dut.task_src_i.value = limb.base
        dut.task_dst_i.value = limb.dst
        dut.task_tag_i.value = limb.tag
        cycle = await self._handshake(dut.task_ready_o)
        dut.task_valid_i.value = 0
        return cycle

    async def throttle_done(self, rng, stop):
        """Hold done_ready low on random cycles until stop is set."""
        await self.throttle(rng, stop, lambda draw: draw < 0.4)

    async def contend(self, rng, stop, base, rows):
        """Random reads and writes of spare rows on the testbench's own port."""
        await super().contend(rng, stop, base, rows, rate=0.5)


def buffer_rows(log_n):
    return max((1 << log_n) // ROW, 64)


async def run_limbs(bench, limbs, back_to_back=True, definition_upto=12):
    """Load, transform and check a list of limbs in distinct buffers."""
    for limb in limbs:
        await bench.write_rows(limb.base, limb.data)
    first = None
    if back_to_back:
        for limb in limbs:
            cycle = await bench.submit(limb)
            first = cycle if first is None else first
        dones = await bench.wait_dones(len(limbs))
    else:
        dones = []
        for limb in limbs:
            cycle = await bench.submit(limb)
            first = cycle if first is None else first
            dones += await bench.wait_dones(1)
    assert [tag for tag, _ in dones] == [limb.tag for limb in limbs], "completion order or tags"
    # Limbs with the same input share one reference computation
    references = {}
    for limb in limbs:
        got = await bench.read_rows(limb.dst, limb.rows)
        key = (limb.inverse, limb.q, tuple(limb.data))
        if key not in references:
            references[key] = limb.expected()
            if not limb.inverse and limb.log_n <= definition_upto:
                assert limb.expected(definition=True) == references[key], "references disagree"
        expected = references[key]
        bad = [i for i in range(limb.n) if got[i] != expected[i]]
        assert not bad, (
            f"N=2^{limb.log_n} {'inverse' if limb.inverse else 'forward'}: "
            f"{len(bad)} wrong, first at {bad[0]}: {got[bad[0]]} != {expected[bad[0]]}"
        )
    return first, [cycle for _, cycle in dones]


@cocotb.test()
async def forward_inverse_each_n(dut):
    """Forward then inverse in place at every N, random data."""
    rng = random.Random(1)
    bench = Bench(dut)
    await bench.start(WATCHDOG["forward_inverse_each_n"])
    for log_n in LOG_N:
        limb = Limb(rng, log_n, False, base=0)
        await run_limbs(bench, [limb], back_to_back=False)
        # The inverse must return exactly the forward's input
        back = Limb(rng, log_n, True, base=0, q=limb.q, values=limb.expected(), expected=limb.data)
        await run_limbs(bench, [back], back_to_back=False)


@cocotb.test()
async def largest_operands(dut):
    """Every coefficient q - 1 at the largest NTT-friendly prime, both directions."""
    rng = random.Random(2)
    bench = Bench(dut)
    await bench.start(WATCHDOG["largest_operands"])
    for log_n in LOG_N:
        q = ntt_ref.ntt_prime(log_n)
        fwd = Limb(rng, log_n, False, base=0, q=q, values=[q - 1] * (1 << log_n))
        inv = Limb(rng, log_n, True, base=buffer_rows(log_n), q=q, values=[q - 1] * (1 << log_n))
        await run_limbs(bench, [fwd, inv])


@cocotb.test()
async def mixed_degrees_back_to_back(dut):
    """Limbs of different N, directions and moduli back to back, one out of place."""
    rng = random.Random(3)
    bench = Bench(dut)
    await bench.start(WATCHDOG["mixed_degrees_back_to_back"])
    plan = [LOG_N_MAX, 12, 13, LOG_N_MAX, 12, 12, 13]
    limbs = []
    base = 0
    for i, log_n in enumerate(plan):
        q = ntt_ref.ntt_prime_random(log_n, rng)
        rows = buffer_rows(log_n)
        dst = base + rows if i == 2 else None
        limbs.append(Limb(rng, log_n, bool(i % 2), base=base, dst=dst, q=q))
        base += rows * (2 if dst is not None else 1)
    await run_limbs(bench, limbs)


async def count_derivations(dut, lengths):
    """Append the length in cycles of every table derivation of agt_twid."""
    length = 0
    while True:
        await RisingEdge(dut.clk_i)
        if dut.twid_deriving_o.value == 1:
            length += 1
        elif length:
            lengths.append(length)
            length = 0


async def rate(dut, inverse, log_n, count=6, floor=None):
    """Back-to-back limbs of one direction, each under its own modulus, as KEYSWITCH issues them.

    The whole figure counts every limb from the first task taken to the last
    completion. The steady figure counts the limbs that complete after the
    second completion, from it to the last, which leaves out the first limb's
    tables and is the cadence of a long run. Limbs complete in pairs when the
    passes of two limbs alternate, so the count of limbs is even. The tables
    figure is the longest derivation of a limb's tables in agt_twid.
    """
    rng = random.Random(4 + int(inverse) + 2 * log_n)
    bench = Bench(dut)
    await bench.start(40000 * count)
    moduli = set()
    while len(moduli) < count:
        moduli.add(ntt_ref.ntt_prime_random(log_n, rng))
    limbs = [
        Limb(rng, log_n, inverse, base=i * buffer_rows(log_n), q=q)
        for i, q in enumerate(sorted(moduli, key=lambda _: rng.random()))
    ]
    derivations = []
    cocotb.start_soon(count_derivations(dut, derivations))
    first, dones = await run_limbs(bench, limbs)
    last = dones[-1]
    per_limb = (1 << (log_n - 1)) * log_n
    whole = 100.0 * count * per_limb / (BUTTERFLIES * (last - first))
    steady = 100.0 * (count - 2) * per_limb / (BUTTERFLIES * (dones[-1] - dones[1]))
    direction = "inv" if inverse else "fwd"
    derive = max(derivations)
    line = (f"NTT_RATE build={BUILD} dir={direction} N={1 << log_n} limbs={count} moduli={count} "
            f"utilization={whole:.2f}% steady={steady:.2f}% tables={derive} cycles")
    dut._log.info(line)
    dut._log.info(f"first task taken at {first}, completions at {dones}")
    print(line)
    if floor is not None:
        assert whole >= floor, f"utilization {whole:.2f}% below {floor}%"


@cocotb.test()
async def rate_forward(dut):
    """Butterfly utilization on back-to-back forward limbs at the largest N."""
    await rate(dut, False, LOG_N_MAX, floor=90.0)


@cocotb.test()
async def rate_inverse(dut):
    """Butterfly utilization on back-to-back inverse limbs at the largest N."""
    await rate(dut, True, LOG_N_MAX, floor=90.0)


@cocotb.test()
async def rate_forward_smallest(dut):
    """Butterfly utilization on back-to-back forward limbs at N = 2^12, which has no target."""
    await rate(dut, False, 12, count=8)


@cocotb.test()
async def rate_inverse_smallest(dut):
    """Butterfly utilization on back-to-back inverse limbs at N = 2^12, which has no target."""
    await rate(dut, True, 12, count=8)


async def record_order(dut, order):
    """Append (limb context, pass) of every pass agt_twid hands to agt_ntt."""
    while True:
        await FallingEdge(dut.clk_i)
        if dut.order_valid.value == 1 and dut.order_ready.value == 1:
            value = int(dut.order.value)
            order.append((value >> 2, value & 3))


@cocotb.test()
async def pass_order(dut):
    """The pass order of the Transform datapath document, then limbs taken late behind one.

    Back-to-back limbs of two passes pair up: X0, Y0, X1, Y1, then Z0, W0,
    Z1, W1. Limb i runs in context i mod 4. Two limbs taken a few sets before
    the last pass of a lone limb is made have no root squares yet, and the
    older one must still go first. Three small limbs behind a large one all
    have their tables by the time the large one's long pass is made, and the
    oldest of them goes first.
    """
    rng = random.Random(8)
    bench = Bench(dut)
    await bench.start(WATCHDOG["pass_order"])
    order = []
    cocotb.start_soon(record_order(dut, order))

    limbs = [Limb(rng, 12, False, base=i * buffer_rows(12), q=ntt_ref.ntt_prime_random(12, rng))
             for i in range(8)]
    await run_limbs(bench, limbs)
    expected = []
    for pair in range(4):
        first, second = 2 * pair % 4, (2 * pair + 1) % 4
        expected += [(first, 0), (second, 0), (first, 1), (second, 1)]
    assert order == expected, f"pass order {order}, expected {expected}"

    # One limb alone, and two more taken while its last pass is made
    order.clear()
    rows = buffer_rows(LOG_N_MAX)
    alone = Limb(rng, LOG_N_MAX, False, base=0)
    late = [Limb(rng, LOG_N_MAX, bool(i), base=(i + 1) * rows) for i in range(2)]
    for limb in [alone] + late:
        await bench.write_rows(limb.base, limb.data)
    await bench.submit(alone)
    # The row pass is the last one, with an x per row
    passes = 3 if SMALL and LOG_N_MAX > 12 else 2
    x_last = (1 << (LOG_N_MAX - BUTTERFLIES.bit_length())) - 1
    while not (order and order[-1] == (0, passes - 1)
               and int(dut.u_twid.gen_x_q.value) >= x_last - 4):
        await RisingEdge(dut.clk_i)
    for limb in late:
        await bench.submit(limb)
    dones = await bench.wait_dones(3)
    assert [tag for tag, _ in dones] == [limb.tag for limb in [alone] + late]
    expected = [(0, index) for index in range(passes)] + [(1, 0)]
    assert order[:passes + 1] == expected, f"pass order {order}, expected {expected} first"
    for limb in [alone] + late:
        got = await bench.read_rows(limb.dst, limb.rows)
        assert got == limb.expected(), f"N=2^{limb.log_n} wrong after a late start"

    # A large limb, then three small ones, whose first passes go in task order
    order.clear()
    large = Limb(rng, LOG_N_MAX, False, base=0)
    small = [Limb(rng, 12, bool(i % 2), base=rows + i * buffer_rows(12)) for i in range(3)]
    await run_limbs(bench, [large] + small)
    contexts = [3, 0, 1, 2]
    firsts = [order.index((context, 0)) for context in contexts]
    assert firsts == sorted(firsts), f"first passes out of task order: {order}"


async def watch_copy(dut, seen):
    """Count the set chunks that agt_twid issues while a table is still being copied."""
    twid = dut.u_twid
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if twid.u_derive.copy_active_q.value == 1 and twid.gen_issue.value == 1:
            seen[0] += 1


@cocotb.test()
async def sets_follow_copy(dut):
    """The first sets of a lone limb start while its table is still copied, and are right.

    The set generator reads the table RAM one row a cycle behind the copy, so
    the first limb's sets must not wait for the whole table.
    """
    rng = random.Random(9)
    bench = Bench(dut)
    await bench.start(WATCHDOG["sets_follow_copy"])
    seen = [0]
    cocotb.start_soon(watch_copy(dut, seen))
    for inverse in (False, True):
        before = seen[0]
        limb = Limb(rng, 12, inverse, base=0, q=ntt_ref.ntt_prime_random(12, rng))
        await run_limbs(bench, [limb], back_to_back=False)
        assert seen[0] > before, "sets waited for the whole table copy"


@cocotb.test()
async def backpressure_and_contention(dut):
    """Scratchpad ports shared with random traffic and a slow completion consumer."""
    rng = random.Random(6)
    bench = Bench(dut)
    await bench.start(WATCHDOG["backpressure_and_contention"])
    limbs = []
    base = 0
    for i, log_n in enumerate([12, 13, 12, 13]):
        limbs.append(Limb(rng, log_n, bool(i % 2), base=base))
        base += buffer_rows(log_n)
    for limb in limbs:
        await bench.write_rows(limb.base, limb.data)
    # Spare rows are written before the random reads, which must not meet stale ECC
    await bench.write_rows(base, [0] * (64 * ROW))
    stop = [False]
    cocotb.start_soon(bench.throttle_done(rng, stop))
    cocotb.start_soon(bench.contend(rng, stop, base, 64))
    for limb in limbs:
        await bench.submit(limb)
    dones = await bench.wait_dones(len(limbs))
    stop[0] = True
    await ClockCycles(dut.clk_i, 8)
    assert [tag for tag, _ in dones] == [limb.tag for limb in limbs]
    for limb in limbs:
        got = await bench.read_rows(limb.dst, limb.rows)
        assert got == limb.expected(), f"N=2^{limb.log_n} wrong under contention"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of two transforms, then a task in the first cycle after it."""
    rng = random.Random(7)
    bench = Bench(dut)
    await bench.start(WATCHDOG["reset_in_traffic"])
    first = Limb(rng, 13, False, base=0)
    second = Limb(rng, 12, True, base=buffer_rows(13))
    again = Limb(rng, 12, False, base=buffer_rows(13) + buffer_rows(12))
    for limb in (first, second, again):
        await bench.write_rows(limb.base, limb.data)
    await bench.submit(first)
    await bench.submit(second)
    await ClockCycles(dut.clk_i, rng.randrange(200, 600))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    assert dut.task_ready_o.value == 0, "task taken in reset"
    await FallingEdge(dut.clk_i)
    bench.dones.clear()
    dut.rst_ni.value = 1
    await bench.submit(again, at_falling_edge=True)
    dones = await bench.wait_dones(1)
    assert [tag for tag, _ in dones] == [again.tag]
    await ClockCycles(dut.clk_i, 200)
    assert not bench.dones, "completion of a task from before the reset"
    got = await bench.read_rows(again.dst, again.rows)
    assert got == again.expected(), "transform after reset"
