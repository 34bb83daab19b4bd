"""cocotb tests of agt_alu on agt_spad."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Lock, ReadOnly

import alu_ref
import unit_bench
from alu_ref import ADD, MAC, MODSWITCH, MUL, RED

SMALL = os.environ.get("AGT_ALU_BUILD") == "small"
BUILD = "small" if SMALL else "full"
ROW = 64 if SMALL else 256
LANES = 8 if SMALL else 32
SEQS = 2 if SMALL else 4
LOG_N = range(12, 15) if SMALL else range(12, 17)
DEPTH = 7296
SHARE = DEPTH // SEQS
RECORD = 64
ROWS = unit_bench.RowFormat(ROW)
skew = ROWS.skew
pack = ROWS.pack
unpack = ROWS.unpack


class Layout:
    """Hands out rows of one job's partition from the bottom up."""

    def __init__(self, job, offset=0):
        self.next = job * SHARE + offset
        self.limit = (job + 1) * SHARE

    def take(self, rows):
        base = self.next
        self.next += rows
        assert self.next <= self.limit, "test layout exceeds the partition"
        return base

    def room(self):
        return self.limit - self.next


def layouts(spare=0):
    """One layout per sequencer, whose tasks run as the job of the same index."""
    return [Layout(s, spare if s == 0 else 0) for s in range(SEQS)]


def job_of(row):
    return min(row // SHARE, SEQS - 1)


class Task:
    """One TASK_ALU with its operands, table values and expected result."""

    def __init__(self, rng, op, log_n, q, layout_set, seq=0, dst_as=None, table_idx=None,
                 a=None, b=None, c=None, consts=None, share=None):
        layout = layout_set[seq]
        self.op = op
        self.log_n = log_n
        self.n = 1 << log_n
        self.rows = self.n // ROW
        self.q = q
        self.mu = alu_ref.barrett_mu(q)
        self.seq = seq
        self.tag = rng.randrange(256)
        opers = alu_ref.OPERANDS[op]
        full_width = op == RED
        self.a = a if a is not None else alu_ref.operand(rng, q, self.n, full_width=full_width)
        self.b = b if b is not None else (
            alu_ref.operand(rng, q, self.n) if "b" in opers else [0] * self.n)
        self.c = c if c is not None else (
            alu_ref.operand(rng, q, self.n) if "c" in opers else [0] * self.n)
        if consts is None:
            consts = [rng.choice([0, 1, q - 1, rng.randrange(q)]) for _ in range(3)]
        self.consts = [consts[k] if k in alu_ref.CONSTS.get(op, ()) else 0 for k in range(3)]
        # Operand buffers, shared ones are written once by the caller
        self.share = share
        self.src = [0, 0, 0]
        self.loads = []
        for k, name in enumerate("abc"):
            if name in opers:
                if share is not None and name in share:
                    self.src[k] = share[name]
                else:
                    self.src[k] = layout.take(self.rows)
                    self.loads.append((self.src[k], [self.a, self.b, self.c][k]))
        if dst_as is None:
            self.dst = layout.take(self.rows)
        else:
            self.dst = self.src["abc".index(dst_as)]
        # Table values v, v + 64 and v + 128 in the buffers from table_row
        self.table_rows = {}
        self.table_row = 0
        self.table_idx = 0
        needed = alu_ref.CONSTS.get(op, ())
        if needed:
            if table_idx is None:
                table_idx = rng.randrange(0, self.n)
            self.table_idx = table_idx
            last = (table_idx + 2 * RECORD) // ROW
            self.table_row = layout.take(last + 1)
            for k in range(3):
                value = table_idx + k * RECORD
                row = value // ROW
                if row not in self.table_rows:
                    self.table_rows[row] = [rng.randrange(q) for _ in range(ROW)]
                if k in needed:
                    self.table_rows[row][value % ROW] = self.consts[k]
        self.expected = alu_ref.result(op, q, self.a, self.b, self.c, self.consts)

    def describe(self):
        return (f"{alu_ref.NAMES[self.op]} N=2^{self.log_n} q={self.q} ({self.q.bit_length()} bits) "
                f"seq={self.seq} tag={self.tag}")


class Bench(unit_bench.UnitBench):
    """Sequencer queues with random gaps, stalls of the unit's scratchpad
    handshakes, and the testbench port shared under a lock."""

    FIELDS = dict(tag=8, subop=8, log_n=5, q=36, mu=38, src=16, src1=16, src2=16, dst=16,
                  table_row=16, table_idx=16)

    def __init__(self, dut):
        super().__init__(dut, ROW, port_lock=Lock())
        self.queues = [deque() for _ in range(SEQS)]
        self.task_gap = 0.0
        self.aborted = False
        self.accepts = {}
        self.faults_allowed = False
        self.faults = 0
        self.rd_fires = 0
        self.wr_fires = 0

    async def start(self, watchdog_cycles):
        idle = dict(task_valid_i=0, done_ready_i=1, rd_stall_i=0, wr_stall_i=0, tb_wr_valid_i=0,
                    tb_rd_valid_i=0, tb_job_i=0)
        await super().start(watchdog_cycles, idle, helpers=[self._drive_tasks()])

    def spad_fault(self):
        assert self.faults_allowed, "scratchpad fault"
        self.faults += 1

    def sample(self):
        dut = self.dut
        if dut.rst_ni.value == 1:
            self.rd_fires += int(dut.alu_rd_fire_o.value)
            self.wr_fires += int(dut.alu_wr_fire_o.value)
        super().sample()

    def completion(self):
        dut = self.dut
        return (int(dut.done_job_o.value), int(dut.done_tag_o.value), self.cycle)

    async def _drive_tasks(self):
        """Presents the head task of every sequencer queue, with random gaps."""
        dut = self.dut
        rng = random.Random(99)
        presenting = [None] * SEQS
        while True:
            await FallingEdge(dut.clk_i)
            if self.aborted:
                presenting = [None] * SEQS
                self.aborted = False
            for s in range(SEQS):
                if presenting[s] is None and self.queues[s] and rng.random() >= self.task_gap:
                    presenting[s] = self.queues[s].popleft()
            lanes = [None if task is None else dict(
                tag=task.tag, subop=task.op, log_n=task.log_n, q=task.q, mu=task.mu,
                src=task.src[0], src1=task.src[1], src2=task.src[2], dst=task.dst,
                table_row=task.table_row, table_idx=task.table_idx) for task in presenting]
            unit_bench.pack_lanes(dut, self.FIELDS, lanes, [int(t is not None) for t in presenting])
            await ReadOnly()
            ready = int(dut.task_ready_o.value)
            for s in range(SEQS):
                if presenting[s] is not None and (ready >> s) & 1:
                    self.accepts[(s, presenting[s].tag)] = self.cycle + 1
                    presenting[s] = None

    def submit(self, task):
        self.queues[task.seq].append(task)

    def abort(self):
        """Drops every task not yet taken, as the sequencers do in a reset."""
        for queue in self.queues:
            queue.clear()
        self.aborted = True

    async def write_rows(self, base, coefs, rows_per_buffer):
        await super().write_rows(base, coefs, job=job_of(base), rows_per_buffer=rows_per_buffer)

    async def write_row(self, row, coefs, rot):
        dut = self.dut
        async with self.port_lock:
            await FallingEdge(dut.clk_i)
            dut.tb_job_i.value = job_of(row)
            dut.tb_wr_valid_i.value = 1
            dut.tb_wr_row_i.value = row
            dut.tb_wr_rot_i.value = rot
            dut.tb_wr_data_i.value = pack(coefs)
            await self._handshake(dut.tb_wr_ready_o)
            dut.tb_wr_valid_i.value = 0

    async def read_rows(self, base, rows):
        return await super().read_rows(base, rows, job=job_of(base))

    async def load(self, task):
        for base, coefs in task.loads:
            await self.write_rows(base, coefs, task.rows)
        for row, coefs in task.table_rows.items():
            await self.write_row(task.table_row + row, coefs, skew(row % task.rows))

    async def check(self, task):
        got = await self.read_rows(task.dst, task.rows)
        bad = [i for i in range(task.n) if got[i] != task.expected[i]]
        if bad:
            i = bad[0]
            raise AssertionError(
                f"{task.describe()}: {len(bad)} wrong, first at {i}: got {got[i]}, expected "
                f"{task.expected[i]} (a={task.a[i]} b={task.b[i]} c={task.c[i]} "
                f"consts={task.consts})")

    async def throttle(self, rng, stop, done=0.4, rd=0.3, wr=0.3):
        """Random low done_ready and stalls of the unit's scratchpad handshakes."""
        dut = self.dut
        await super().throttle(rng, stop, lambda draw: draw >= done,
                               holds=[(dut.rd_stall_i, rd), (dut.wr_stall_i, wr)])

    async def contend(self, rng, stop, base, rows):
        """Random reads and writes of spare rows on the testbench's own port."""
        await super().contend(rng, stop, base, rows, rate=0.3, job=job_of(base))


async def run_batch(bench, tasks, loaded=False):
    """Loads, submits back to back, waits for every completion and checks."""
    if not loaded:
        for task in tasks:
            await bench.load(task)
    for task in tasks:
        bench.submit(task)
    dones = await bench.wait_dones(len(tasks))
    for s in range(SEQS):
        order = [(s, t.tag) for t in tasks if t.seq == s]
        got = [(job, tag) for job, tag, _ in dones if job == s]
        assert got == order, f"completions of sequencer {s} out of order or lost"
    for task in tasks:
        await bench.check(task)
    return dones


def rows_of(log_n):
    return (1 << log_n) // ROW


@cocotb.test()
async def every_subop(dut):
    """Every subop with random and edge operands, out of place and in place."""
    rng = random.Random(1)
    bench = Bench(dut)
    await bench.start(60000)
    log_n = LOG_N[0]
    for in_place in (False, True):
        layout = layouts()
        tasks = []
        for op in range(11):
            q = alu_ref.random_prime(rng, rng.randrange(18, 37))
            dst_as = None
            if in_place:
                dst_as = rng.choice(alu_ref.OPERANDS[op])
            tasks.append(Task(rng, op, log_n, q, layout, seq=op % SEQS, dst_as=dst_as))
        await run_batch(bench, tasks)


@cocotb.test()
async def modulus_widths(dut):
    """MUL, MAC, RED and MODSWITCH at every modulus width from 18 to 36 bits."""
    rng = random.Random(2)
    bench = Bench(dut)
    await bench.start(120000)
    log_n = LOG_N[0]
    n = 1 << log_n
    for bits in range(18, 37):
        q = alu_ref.largest_prime(bits) if bits == 36 else alu_ref.random_prime(rng, bits)
        top = q - 1
        layout = layouts()
        tasks = []
        # q - 1 squared in every other coefficient of the multiplies
        a = [top if i % 2 == 0 else rng.randrange(q) for i in range(n)]
        b = [top if i % 4 < 2 else rng.randrange(q) for i in range(n)]
        tasks.append(Task(rng, MUL, log_n, q, layout, seq=0, a=a, b=b))
        tasks.append(Task(rng, MAC, log_n, q, layout, seq=1 % SEQS, a=a, b=b, dst_as="c"))
        tasks.append(Task(rng, RED, log_n, q, layout, seq=0))
        tasks.append(Task(rng, MODSWITCH, log_n, q, layout, seq=1 % SEQS,
                          consts=[top, top, top]))
        await run_batch(bench, tasks)


@cocotb.test()
async def table_values_across_buffers(dut):
    """Table values in the last lanes of a row and in the next limb buffer."""
    rng = random.Random(3)
    bench = Bench(dut)
    await bench.start(40000)
    layout = layouts()
    tasks = []
    for i, log_n in enumerate([LOG_N[0], LOG_N[-1]]):
        n = 1 << log_n
        q = alu_ref.random_prime(rng, 30 + i)
        # v + 128 falls into the second buffer, v into the last lane of a row
        for op, table_idx in ((MODSWITCH, n - 2 * RECORD + 5), (alu_ref.MULADDC, ROW - 1),
                              (alu_ref.RESCALE, n - RECORD)):
            tasks.append(Task(rng, op, log_n, q, layout, seq=len(tasks) % SEQS,
                              table_idx=table_idx))
    await run_batch(bench, tasks)


@cocotb.test()
async def mixed_traffic(dut):
    """Back-to-back tasks of every sequencer, mixed moduli and degrees, under backpressure."""
    rng = random.Random(4)
    bench = Bench(dut)
    await bench.start(200000)
    spare = 32
    for round_index in range(2):
        layout = layouts(spare)
        tasks = []
        plan = [LOG_N[-1]] + list(LOG_N) + [rng.choice(LOG_N[:2]) for _ in range(24)]
        for log_n in plan:
            # Five buffers and a table row at most, while the partition has room
            seq = rng.randrange(SEQS)
            if layout[seq].room() < 5 * rows_of(log_n) + 2:
                continue
            op = rng.randrange(11)
            q = alu_ref.random_prime(rng, rng.randrange(18, 37))
            dst_as = rng.choice([None, rng.choice(alu_ref.OPERANDS[op])])
            tasks.append(Task(rng, op, log_n, q, layout, seq=seq, dst_as=dst_as))
        for task in tasks:
            await bench.load(task)
        await bench.write_rows(0, [0] * (spare * ROW), spare)
        stop = [False]
        bench.task_gap = 0.3
        cocotb.start_soon(bench.throttle(rng, stop))
        cocotb.start_soon(bench.contend(rng, stop, 0, spare))
        for task in tasks:
            bench.submit(task)
        dones = await bench.wait_dones(len(tasks))
        stop[0] = True
        bench.task_gap = 0.0
        await ClockCycles(dut.clk_i, 8)
        for s in range(SEQS):
            order = [(s, t.tag) for t in tasks if t.seq == s]
            got = [(job, tag) for job, tag, _ in dones if job == s]
            assert got == order, f"completions of sequencer {s} out of order or lost"
        for task in tasks:
            await bench.check(task)
        dut._log.info(f"round {round_index}: {len(tasks)} tasks exact under backpressure")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset while tasks run, nothing completes from before it, a task in the first cycle after."""
    rng = random.Random(5)
    bench = Bench(dut)
    await bench.start(60000)
    layout = layouts()
    before = [Task(rng, rng.randrange(11), LOG_N[1], alu_ref.random_prime(rng, 33), layout,
                   seq=i % SEQS) for i in range(4)]
    after = Task(rng, MODSWITCH, LOG_N[0], alu_ref.random_prime(rng, 36), layout, seq=SEQS - 1)
    second = Task(rng, MAC, LOG_N[0], alu_ref.random_prime(rng, 20), layout, seq=0, dst_as="c")
    for task in before + [after, second]:
        await bench.load(task)
    for task in before:
        bench.submit(task)
    await ClockCycles(dut.clk_i, rng.randrange(150, 400))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    bench.abort()
    # Offered all through the reset and in the first cycle after it
    bench.submit(after)
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert dut.task_ready_o.value == 0, "task taken in reset"
        assert dut.done_valid_o.value == 0, "completion in reset"
    await FallingEdge(dut.clk_i)
    bench.dones.clear()
    dut.rst_ni.value = 1
    bench.submit(second)
    dones = await bench.wait_dones(2)
    assert sorted((job, tag) for job, tag, _ in dones) == sorted(
        [(after.seq, after.tag), (second.seq, second.tag)])
    await ClockCycles(dut.clk_i, 300)
    assert not bench.dones, "completion of a task from before the reset"
    await bench.check(after)
    await bench.check(second)


@cocotb.test()
async def faulted_read_completes(dut):
    """A source outside the job's partition reads as zeros, and the task still completes."""
    rng = random.Random(9)
    bench = Bench(dut)
    await bench.start(20000)
    layout = layouts()
    log_n = LOG_N[0]
    q = alu_ref.random_prime(rng, 31)
    outside = Task(rng, alu_ref.SUB, log_n, q, layout, seq=SEQS - 1)
    # Rows of job 0, which the scratchpad refuses to the last job
    outside.src[0] = layout[0].take(outside.rows)
    outside.expected = alu_ref.result(alu_ref.SUB, q, [0] * outside.n, outside.b, outside.c,
                                      outside.consts)
    inside = Task(rng, MODSWITCH, log_n, q, layout, seq=SEQS - 1)
    bench.faults_allowed = True
    await run_batch(bench, [outside, inside])
    assert bench.faults > 0, "no scratchpad fault for a read outside the partition"


@cocotb.test()
async def latency_single(dut):
    """Cycles from a lone task's handshake to its completion."""
    rng = random.Random(7)
    bench = Bench(dut)
    await bench.start(20000)
    layout = layouts()
    log_n = LOG_N[0]
    q = alu_ref.random_prime(rng, 36)
    for op in (ADD, MAC, MODSWITCH):
        task = Task(rng, op, log_n, q, layout, seq=0)
        await bench.load(task)
        dones = await run_batch(bench, [task], loaded=True)
        cycles = dones[0][2] - bench.accepts[(0, task.tag)]
        line = (f"ALU_LATENCY build={BUILD} subop={alu_ref.NAMES[op]} N={1 << log_n} "
                f"rows={task.rows} cycles={cycles}")
        dut._log.info(line)
        print(line)
        # A row every eight cycles, plus the reads, the lanes and the write
        assert cycles <= 8 * task.rows + 48, f"{cycles} cycles for {task.describe()}"


async def rate(dut, op, seed):
    """Coefficients per cycle between the first and the last completion of a long run."""
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start(100000)
    log_n = LOG_N[0]
    n = 1 << log_n
    count = 48
    layout = layouts()
    q = alu_ref.random_prime(rng, 35)
    a = alu_ref.operand(rng, q, n)
    b = alu_ref.operand(rng, q, n)
    # Every job reads its own copy of the two sources
    shares = []
    for s in range(SEQS):
        share = {"a": layout[s].take(rows_of(log_n)), "b": layout[s].take(rows_of(log_n))}
        await bench.write_rows(share["a"], a, rows_of(log_n))
        await bench.write_rows(share["b"], b, rows_of(log_n))
        shares.append(share)
    tasks = [Task(rng, op, log_n, q, layout, seq=i % SEQS, a=a, b=b, share=shares[i % SEQS])
             for i in range(count)]
    for task in tasks:
        await bench.load(task)
    dones = await run_batch(bench, tasks, loaded=True)
    cycles = dones[-1][2] - dones[0][2]
    measured = (count - 1) * n / cycles
    line = (f"ALU_RATE build={BUILD} subop={alu_ref.NAMES[op]} lanes={LANES} N={n} "
            f"tasks={count} coefficients_per_cycle={measured:.2f} target={LANES}")
    dut._log.info(line)
    print(line)
    assert measured >= 0.99 * LANES, f"{measured:.2f} coefficients per cycle, below {LANES}"


@cocotb.test()
async def rate_add(dut):
    """Sustained coefficients per cycle over a long run of ADD tasks, no backpressure."""
    await rate(dut, ADD, 6)


@cocotb.test()
async def rate_modswitch(dut):
    """The same with MODSWITCH, whose two table reads per task hide behind the rows."""
    await rate(dut, MODSWITCH, 8)
