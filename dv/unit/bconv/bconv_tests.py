"""cocotb tests of agt_bconv on agt_spad, checked against bconv_ref."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import bconv_ref
import unit_bench

SMALL = os.environ.get("AGT_BCONV_BUILD") == "small"
BUILD = "small" if SMALL else "full"
BUTTERFLIES = 32 if SMALL else 128
ROW = 2 * BUTTERFLIES
SEQS = 2 if SMALL else 4
JOB_W = 1 if SMALL else 2
LANES = 64 if SMALL else 256
LOG_N_MAX = 14 if SMALL else 16
DEPTH = 7296
RECORD = 64
CAUSE_FIELD = 0x02
TOP = (1 << 36) - 1

FIELDS = {
    "last": 1, "job": JOB_W, "tag": 8, "count": 8, "log_n": 5, "q": 36, "mu": 38,
    "src": 13, "dst": 13, "table_row": 13, "table_idx": 16,
}


ROWS = unit_bench.RowFormat(ROW)
skew = ROWS.skew
pack = ROWS.pack
unpack = ROWS.unpack


class Output:
    def __init__(self, p, factors, record, offset=0, filler=None):
        self.p = p
        self.factors = factors
        self.record = record
        self.offset = offset
        self.filler = filler
        self.prior = None
        self.dst = None
        self.tag = None
        self.expected = None


class Group:
    """Up to four TASK_BCONV tasks over one set of input limbs."""

    def __init__(self, rng, log_n, moduli, outputs, inputs=None, job=0):
        self.log_n = log_n
        self.n = 1 << log_n
        self.rows = self.n // ROW
        self.moduli = moduli
        self.job = job
        self.inputs = inputs if inputs is not None else [
            [rng.randrange(q) for _ in range(self.n)] for q in moduli]
        self.outputs = outputs
        self.faulted = any(f >= out.p for out in outputs for f in out.factors)
        self.src = None
        self.table = None
        self.done = 0

    def footprint(self):
        return (len(self.moduli) + 1 + len(self.outputs)) * self.rows

    def table_values(self):
        values = [0] * self.n
        for out in self.outputs:
            if out.filler is not None:
                values[RECORD * out.record:RECORD * (out.record + 1)] = out.filler
            for i, f in enumerate(out.factors):
                values[RECORD * out.record + out.offset + i] = f
        return values

    def compute(self):
        """A faulted group must leave its destinations as they were."""
        for out in self.outputs:
            if self.faulted:
                out.expected = out.prior
            else:
                out.expected = bconv_ref.convert(self.inputs, out.factors, out.p)


def make_outputs(rng, primes, count, records=None, edges=True):
    outs = []
    used = set()
    for p in primes:
        factors = [rng.randrange(p) for _ in range(count)]
        if edges and count >= 3:
            factors[0], factors[1], factors[2] = p - 1, 0, 1
        record = None
        if records is None:
            while record is None or record in used:
                record = rng.randrange(1, 64)
        else:
            record = records[len(outs)]
        used.add(record)
        outs.append(Output(p, factors, record))
    return outs


def set_edges(group):
    """Coefficients 0 to 3 hold 0, 1 and q-1 in every input."""
    for y, q in zip(group.inputs, group.moduli):
        y[0], y[1], y[2], y[3] = 0, 1, q - 1, q - 1


class Bench(unit_bench.UnitBench):
    """Per-sequencer task fields, partitions from the test, and holds of the
    unit's scratchpad requests. Completions in reset are not recorded."""

    COLLECT_IN_RESET = False

    def __init__(self, dut, rng):
        super().__init__(dut, ROW)
        self.rng = rng
        self.fields = {name: [0] * SEQS for name in FIELDS}
        self.valid = [0] * SEQS
        self.next_tag = 0
        self.regions = [[0, DEPTH]] + [[0, 0]] * (SEQS - 1)
        self.next_row = [0] * SEQS

    # Completions with their error and cause

    def sample(self):
        dut = self.dut
        if dut.rst_ni.value != 1:
            return
        if dut.done_valid_o.value == 1 and dut.done_ready_i.value == 1:
            self.dones.append(self.completion())

    def completion(self):
        dut = self.dut
        return (int(dut.done_tag_o.value), int(dut.done_job_o.value), self.cycle,
                int(dut.done_err_o.value), int(dut.done_cause_o.value))

    # Setup

    async def start(self, watchdog_cycles):
        self._apply()
        self.partition(1)
        idle = dict(done_ready_i=1, unit_rd_hold_i=0, unit_wr_hold_i=0, tb_wr_valid_i=0,
                    tb_rd_valid_i=0, tb_job_i=0)
        await super().start(watchdog_cycles, idle)

    def _apply(self):
        lanes = [{name: self.fields[name][s] for name in FIELDS} for s in range(SEQS)]
        unit_bench.pack_lanes(self.dut, FIELDS, lanes, self.valid)

    def partition(self, jobs):
        """Split the scratchpad evenly among the first `jobs` job slots."""
        size = DEPTH // jobs
        self.regions = [[j * size, (j + 1) * size] if j < jobs else [0, 0] for j in range(SEQS)]
        self.dut.part_base_i.value = sum(r[0] << (13 * j) for j, r in enumerate(self.regions))
        self.dut.part_limit_i.value = sum(r[1] << (13 * j) for j, r in enumerate(self.regions))
        self.next_row = [r[0] for r in self.regions]

    def alloc(self, rows, job=0):
        base = self.next_row[job]
        self.next_row[job] += rows
        assert self.next_row[job] <= self.regions[job][1], "scratchpad layout overflows"
        return base

    # Scratchpad access through the testbench port

    async def write_limb(self, base, coefs, job=0):
        await self.write_rows(base, coefs, job=job)

    async def read_limb(self, base, rows, job=0):
        return await self.read_rows(base, rows, job=job)

    async def place(self, group):
        """Lay out and load the inputs and table of a group, and place its outputs."""
        group.src = self.alloc(len(group.moduli) * group.rows, group.job)
        group.table = self.alloc(group.rows, group.job)
        for out in group.outputs:
            out.dst = self.alloc(group.rows, group.job)
        self.tag(group)
        for i, y in enumerate(group.inputs):
            await self.write_limb(group.src + i * group.rows, y, group.job)
        await self.write_limb(group.table, group.table_values(), group.job)
        for out in group.outputs:
            if out.prior is not None:
                await self.write_limb(out.dst, out.prior, group.job)

    # Tasks

    def tag(self, group):
        for out in group.outputs:
            out.tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % 256

    async def submit(self, seq, group, gap=0.0):
        """Send the tasks of one group from one sequencer, with random idle cycles."""
        dut = self.dut
        count = len(group.moduli)
        for j, out in enumerate(group.outputs):
            while gap and self.rng.random() < gap:
                await FallingEdge(dut.clk_i)
            f = self.fields
            f["last"][seq] = int(j == len(group.outputs) - 1)
            f["job"][seq] = group.job
            f["tag"][seq] = out.tag
            f["count"][seq] = count
            f["log_n"][seq] = group.log_n
            f["q"][seq] = out.p
            f["mu"][seq] = bconv_ref.barrett_mu(out.p)
            f["src"][seq] = group.src
            f["dst"][seq] = out.dst
            f["table_row"][seq] = group.table
            f["table_idx"][seq] = RECORD * out.record + out.offset
            self.valid[seq] = 1
            self._apply()
            cycle = await self._handshake(dut.task_ready_o, seq)
            if j == 0:
                group.start_cycle = cycle
            self.valid[seq] = 0
            self._apply()

    async def sequencer(self, seq, groups, gap=0.0):
        for group in groups:
            await self.submit(seq, group, gap)

    async def wait_done(self, groups):
        """Wait for one completion per task and check the order within each group."""
        expected = {}
        for group in groups:
            for j, out in enumerate(group.outputs):
                expected[out.tag] = (group, j)
        seen = {}
        while len(seen) < len(expected):
            while not self.dones:
                await FallingEdge(self.dut.clk_i)
            tag, job, cycle, err, cause = self.dones.popleft()
            assert tag in expected and tag not in seen, f"unexpected completion tag {tag}"
            group, j = expected[tag]
            assert job == group.job, f"completion of tag {tag} names job {job}"
            want = (1, CAUSE_FIELD) if group.faulted else (0, 0)
            assert (err, cause) == want, \
                f"completion of tag {tag} has err {err} cause {cause:#x}, expected {want}"
            assert group.done == j, f"completions of a group out of order at tag {tag}"
            if j == 0:
                group.first_done = cycle
            group.done += 1
            group.end_cycle = cycle
            seen[tag] = cycle

    async def check(self, group):
        for j, out in enumerate(group.outputs):
            got = await self.read_limb(out.dst, group.rows, group.job)
            if got != out.expected:
                bad = [k for k in range(group.n) if got[k] != out.expected[k]]
                k = bad[0]
                raise AssertionError(
                    f"output {j} (p={out.p}, l={len(group.moduli)}, N=2^{group.log_n}) differs at "
                    f"{len(bad)} coefficients, first {k}: got {got[k]} expected {out.expected[k]}")

    # Traffic on other ports

    async def throttle(self, stop, done=0.4, rd=0.3, wr=0.3):
        dut = self.dut
        await super().throttle(self.rng, stop, lambda draw: draw >= done,
                               holds=[(dut.unit_rd_hold_i, rd), (dut.unit_wr_hold_i, wr)])

    async def contend(self, stop, base, rows, rate=0.5):
        """Random reads and writes of spare rows on the testbench's own port.

        A request stays up until the scratchpad takes it, as the port requires.
        """
        dut = self.dut
        dut.tb_job_i.value = 0
        outstanding = 0
        reading = writing = False
        while not stop[0] or outstanding or reading or writing:
            if not reading and not stop[0] and self.rng.random() < rate:
                reading = True
                row = self.rng.randrange(rows)
                dut.tb_rd_row_i.value = base + row
                dut.tb_rd_rot_i.value = skew(row)
            if not writing and not stop[0] and self.rng.random() < rate:
                writing = True
                row = self.rng.randrange(rows)
                dut.tb_wr_row_i.value = base + row
                dut.tb_wr_rot_i.value = skew(row)
                dut.tb_wr_data_i.value = pack([self.rng.randrange(1 << 36) for _ in range(4)])
            dut.tb_rd_valid_i.value = int(reading)
            dut.tb_wr_valid_i.value = int(writing)
            await ReadOnly()
            read_taken = reading and dut.tb_rd_ready_o.value == 1
            write_taken = writing and dut.tb_wr_ready_o.value == 1
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if read_taken:
                outstanding += 1
                reading = False
            if write_taken:
                writing = False
            if dut.tb_rd_rsp_valid_o.value == 1:
                outstanding -= 1
            await FallingEdge(dut.clk_i)
        dut.tb_rd_valid_i.value = 0
        dut.tb_wr_valid_i.value = 0

    # Whole runs

    async def run(self, plan, gap=0.0, traffic=False):
        """Place every group, send each sequencer's list, wait and check every output."""
        self.partition(max(g.job for seq_groups in plan.values() for g in seq_groups) + 1)
        groups = [g for seq_groups in plan.values() for g in seq_groups]
        for group in groups:
            await self.place(group)
            group.compute()
        stop = [False]
        helpers = []
        if traffic:
            # Written first, since a read of a row never written fails its ECC check
            spare = self.alloc(16)
            await self.write_limb(spare, [0] * (16 * ROW))
            helpers.append(cocotb.start_soon(self.throttle(stop)))
            helpers.append(cocotb.start_soon(self.contend(stop, spare, 16)))
        drivers = [cocotb.start_soon(self.sequencer(seq, g, gap)) for seq, g in plan.items()]
        await self.wait_done(groups)
        for driver in drivers:
            await driver
        stop[0] = True
        for helper in helpers:
            await helper
        for group in groups:
            await self.check(group)
        return groups


def batches(groups, capacity=DEPTH - 32):
    """Split a list of groups into runs that fit the scratchpad."""
    out, current, used = [], [], 0
    for group in groups:
        if current and used + group.footprint() > capacity:
            out.append(current)
            current, used = [], 0
        current.append(group)
        used += group.footprint()
    if current:
        out.append(current)
    return out


def width_primes(rng, widths):
    return [bconv_ref.primes_of_width(w, 1, rng=rng)[0] for w in widths]


@cocotb.test()
async def widths_and_edges(dut):
    """Every modulus width 18 to 36 on both sides, edge values, l of 1, 2, 47, 48."""
    rng = random.Random(1)
    bench = Bench(dut, rng)
    await bench.start(400000)
    out_widths = list(range(18, 37))
    counts = [1, 2, 47, 48, 19]
    groups = []
    for g, count in enumerate(counts):
        widths = out_widths[4 * g:4 * g + 4]
        in_widths = [18 + (g * 7 + i) % 19 for i in range(count)]
        moduli = width_primes(rng, in_widths)
        group = Group(rng, 12, moduli, make_outputs(rng, width_primes(rng, widths), count))
        set_edges(group)
        groups.append(group)
    # Largest sums: every input q-1 and every factor p-1 at the largest moduli
    big_in = bconv_ref.primes_of_width(36, 48, largest=True)
    big_out = bconv_ref.primes_of_width(36, 4, step=1 << 17, largest=True)
    outs = [Output(p, [p - 1] * 48, 1 + j) for j, p in enumerate(big_out)]
    inputs = [[q - 1] * 4096 for q in big_in]
    groups.append(Group(rng, 12, big_in, outs, inputs=inputs))
    for run in batches(groups):
        await bench.run({0: run})


@cocotb.test()
async def group_sizes(dut):
    """Groups of one to four outputs, l of 1, 2, 47, 48, and the largest ring degree."""
    rng = random.Random(2)
    bench = Bench(dut, rng)
    await bench.start(600000)
    groups = []
    for outs, count in [(1, 48), (2, 47), (3, 2), (4, 1), (1, 1), (4, 2), (2, 48), (3, 47)]:
        moduli = width_primes(rng, [rng.randrange(18, 37) for _ in range(count)])
        primes = width_primes(rng, [rng.randrange(18, 37) for _ in range(outs)])
        groups.append(Group(rng, 12, moduli, make_outputs(rng, primes, count)))
    for log_n, count, outs in [(13, 3, 4), (LOG_N_MAX, 2, 3)]:
        moduli = width_primes(rng, [rng.randrange(30, 37) for _ in range(count)])
        primes = width_primes(rng, [rng.randrange(30, 37) for _ in range(outs)])
        groups.append(Group(rng, log_n, moduli, make_outputs(rng, primes, count)))
    for run in batches(groups):
        await bench.run({0: run})


@cocotb.test()
async def sequencers_back_to_back(dut):
    """Every sequencer sends groups at once, with idle cycles inside its groups."""
    rng = random.Random(3)
    bench = Bench(dut, rng)
    await bench.start(400000)
    plan = {}
    for seq in range(SEQS):
        plan[seq] = []
        for _ in range(3):
            count = rng.choice([1, 2, 5, 9, 12])
            outs = rng.randrange(1, 5)
            moduli = width_primes(rng, [rng.randrange(18, 37) for _ in range(count)])
            primes = width_primes(rng, [rng.randrange(18, 37) for _ in range(outs)])
            plan[seq].append(Group(rng, 12, moduli, make_outputs(rng, primes, count),
                                   job=seq % (1 << JOB_W)))
    await bench.run(plan, gap=0.3)


@cocotb.test()
async def backpressure_and_contention(dut):
    """Held completions, held scratchpad ports, and testbench reads and writes on every cycle."""
    rng = random.Random(4)
    bench = Bench(dut, rng)
    await bench.start(600000)
    plan = {}
    for seq in range(SEQS):
        plan[seq] = []
        for _ in range(2):
            count = rng.choice([1, 3, 8, 16])
            outs = rng.randrange(1, 5)
            moduli = width_primes(rng, [rng.randrange(18, 37) for _ in range(count)])
            primes = width_primes(rng, [rng.randrange(18, 37) for _ in range(outs)])
            plan[seq].append(Group(rng, 12, moduli, make_outputs(rng, primes, count),
                                   job=seq % (1 << JOB_W)))
    await bench.run(plan, gap=0.2, traffic=True)


@cocotb.test()
async def crt_definition(dut):
    """z_j equals x + u*Q' mod p_j for the CRT value x and some u in [0, l)."""
    rng = random.Random(5)
    bench = Bench(dut, rng)
    await bench.start(200000)
    groups = []
    checks = []
    for count, widths in [(3, [36, 30, 18]), (8, [rng.randrange(18, 37) for _ in range(8)])]:
        primes = []
        for w in widths + [36, 33, 27, 19]:
            p = bconv_ref.primes_of_width(w, 1, rng=rng)[0]
            while p in primes:
                p = bconv_ref.primes_of_width(w, 1, rng=rng)[0]
            primes.append(p)
        moduli, outs = primes[:count], primes[count:]
        big, inverse, factors = bconv_ref.crt_tables(moduli, outs)
        xs = [rng.randrange(big) for _ in range(4096)]
        xs[0], xs[1], xs[2] = 0, 1, big - 1
        inputs = [[x % q * inv % q for x in xs] for q, inv in zip(moduli, inverse)]
        outputs = [Output(p, f, 1 + j) for j, (p, f) in enumerate(zip(outs, factors))]
        group = Group(rng, 12, moduli, outputs, inputs=inputs)
        groups.append(group)
        checks.append((group, xs, big))
    await bench.run({0: groups})
    for group, xs, big in checks:
        count = len(group.moduli)
        for j, out in enumerate(group.outputs):
            got = await bench.read_limb(out.dst, group.rows)
            for k in range(group.n):
                u = bconv_ref.crt_offset(got[k], xs[k], big, out.p, count)
                assert u is not None, f"output {j} coefficient {k} is not x + u*Q' for u < {count}"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of a group, then a task presented as reset ends."""
    rng = random.Random(6)
    bench = Bench(dut, rng)
    await bench.start(200000)
    count = 12
    moduli = width_primes(rng, [rng.randrange(18, 37) for _ in range(count)])
    primes = width_primes(rng, [rng.randrange(18, 37) for _ in range(4)])
    first = Group(rng, 12, moduli, make_outputs(rng, primes, count))
    after = Group(rng, 12, moduli[:5], make_outputs(rng, primes[:3], 5))
    bench.partition(1)
    for group in (first, after):
        await bench.place(group)
        group.compute()
    driver = cocotb.start_soon(bench.sequencer(0, [first]))
    await ClockCycles(dut.clk_i, 300)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    driver.cancel()
    bench.valid = [0] * SEQS
    bench._apply()
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    bench.dones.clear()
    driver = cocotb.start_soon(bench.sequencer(0, [after]))
    dut.rst_ni.value = 1
    await bench.wait_done([after])
    await driver
    assert not bench.dones, "completion of a task from before the reset"
    await bench.check(after)


@cocotb.test()
async def record_offsets(dut):
    """Factors from value o of a record, o + l up to 64, the rest of the record random."""
    rng = random.Random(8)
    bench = Bench(dut, rng)
    await bench.start(400000)
    groups = []
    # Slices of a key switch (16 and 12 inputs), single inputs at the record's end
    for count, offsets in [(16, [16, 32, 48, 0]), (12, [12, 24, 36, 52]), (1, [63, 1, 62]),
                           (47, [17, 5]), (3, [61, 40, 7, 33])]:
        moduli = width_primes(rng, [rng.randrange(18, 37) for _ in range(count)])
        primes = width_primes(rng, [rng.randrange(18, 37) for _ in range(len(offsets))])
        records = rng.sample(range(1, 64), len(offsets))
        outs = []
        for p, record, offset in zip(primes, records, offsets):
            factors = [rng.randrange(p) for _ in range(count)]
            filler = [rng.randrange(1, p) for _ in range(RECORD)]
            outs.append(Output(p, factors, record, offset, filler))
        groups.append(Group(rng, 12, moduli, outs))
    for run in batches(groups):
        await bench.run({0: run}, gap=0.2, traffic=True)


@cocotb.test()
async def rate(dut):
    """Sustained MACs per cycle over back-to-back groups of four outputs."""
    rng = random.Random(7)
    bench = Bench(dut, rng)
    await bench.start(200000)
    count = 48 if SMALL else 16
    log_n = 12 if SMALL else 13
    groups = []
    moduli = width_primes(rng, [rng.randrange(30, 37) for _ in range(count)])
    inputs = None
    for _ in range(2 if SMALL else 4):
        primes = width_primes(rng, [rng.randrange(30, 37) for _ in range(4)])
        group = Group(rng, log_n, moduli, make_outputs(rng, primes, count), inputs=inputs)
        inputs = group.inputs
        groups.append(group)
    # The groups share their input limbs
    bench.partition(1)
    src = None
    for group in groups:
        if src is None:
            await bench.place(group)
            src = group.src
        else:
            group.src = src
            group.table = bench.alloc(group.rows)
            for out in group.outputs:
                out.dst = bench.alloc(group.rows)
            bench.tag(group)
            await bench.write_limb(group.table, group.table_values())
        group.compute()
    driver = cocotb.start_soon(bench.sequencer(0, groups))
    await bench.wait_done(groups)
    await driver
    cycles = groups[-1].end_cycle - groups[0].start_cycle
    first = groups[0]
    overhead = first.first_done - first.start_cycle - 4 * first.rows * count
    macs = sum(g.n * len(g.moduli) * len(g.outputs) for g in groups)
    per_cycle = macs / cycles
    for group in groups:
        await bench.check(group)
    dut._log.info(f"BCONV_RATE build={BUILD} macs={macs} cycles={cycles} "
                  f"macs_per_cycle={per_cycle:.1f} lanes={LANES}")
    print(f"BCONV_RATE build={BUILD} macs_per_cycle={per_cycle:.1f} lanes={LANES} cycles={cycles}")
    print(f"BCONV_LATENCY build={BUILD} first_completion_after_macs={overhead}")
    assert per_cycle >= 0.95 * LANES, f"{per_cycle:.1f} MACs per cycle against {LANES} lanes"


@cocotb.test()
async def factor_faults(dut):
    """A factor of one output at p_j or 2^36 - 1 faults every task of its group,
    and the group writes nothing. Groups before and after it, and those of
    another job, run as usual."""
    rng = random.Random(10)
    bench = Bench(dut, rng)
    await bench.start(800000)
    shapes = [(2, 1), (3, 2), (4, 3), (5, 1), (6, 2), (17, 3), (17, 1)]
    for n, (count, outs) in enumerate(shapes):
        for high in ("top", "modulus"):
            # Narrow outputs, so that 2^36 - 1 would take the sums past the reduction's bound
            moduli = width_primes(rng, [rng.randrange(30, 37) for _ in range(count)])
            primes = width_primes(rng, [rng.randrange(18, 31) for _ in range(outs)])
            outputs = make_outputs(rng, primes, count)
            bad = rng.choice(outputs)
            value = bad.p if high == "modulus" else TOP
            # Every factor of the output, or one of them
            if n % 2 == 0:
                bad.factors = [value] * count
            else:
                bad.factors[rng.choice([0, count - 1, rng.randrange(count)])] = value
            for out in outputs:
                out.prior = [rng.randrange(1 << 36) for _ in range(1 << 12)]
            faulted = Group(rng, 12, moduli, outputs)
            set_edges(faulted)
            assert faulted.faulted

            # Neighbours, one with high values past its count that must not count
            plan = {0: [], 1: []}
            for seq in (0, 0, 1):
                sources = width_primes(rng, [rng.randrange(18, 37) for _ in range(2)])
                primes = width_primes(rng, [rng.randrange(18, 37)
                                            for _ in range(rng.randrange(1, 5))])
                neighbour = make_outputs(rng, primes, 2)
                neighbour[0].filler = [TOP] * RECORD
                plan[seq].append(Group(rng, 12, sources, neighbour, job=seq))
            plan[0].insert(1, faulted)
            await bench.run(plan, gap=0.2, traffic=n % 2 == 1)
