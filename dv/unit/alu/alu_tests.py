"""cocotb tests of agt_alu on agt_spad."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Lock, ReadOnly, RisingEdge

import alu_ref
import unit_bench
from alu_ref import ADD, MAC, MODSWITCH, MUL, MULC, RED

SMALL = os.environ.get("AGT_ALU_BUILD") == "small"
BUILD = "small" if SMALL else "full"
ROW = 64 if SMALL else 256
LANES = 8 if SMALL else 32
SEQS = 2 if SMALL else 4
LOG_N = range(12, 15) if SMALL else range(12, 17)
DEPTH = 7296
SHARE = DEPTH // SEQS
RECORD = 64
CHUNKS = ROW // LANES
PULLS = 2
PASS_STREAMS = 6
CAUSE_READ = 0x06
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
                 a=None, b=None, c=None, consts=None, share=None, streams="", dst_stream=False,
                 sids=None, err_at=None):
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
        # Stream operands and result. sids names the stream of each streamed
        # operand and of the result; operands of one stream must hold equal values.
        self.streams = "".join(name for name in "abc" if name in opers and name in streams)
        self.dst_stream = dst_stream
        self.sids = dict(sids or {})
        for name in self.streams + ("d" if dst_stream else ""):
            if name not in self.sids:
                self.sids[name] = StreamIds.take(seq)
        self.sel = [(1 << 3) | self.sids[name] if name in self.streams else 0 for name in "abc"]
        self.dst_sel = (1 << 3) | self.sids["d"] if dst_stream else 0
        # A stream that turns to err vectors from vector err_at[name] on
        self.err_at = dict(err_at or {})
        self.vectors = self.n // LANES
        first_err = min(self.err_at.values()) if self.err_at else None
        self.expect_err = first_err is not None
        self.drop_row = first_err // CHUNKS if self.expect_err else self.rows
        # Operand buffers, shared ones are written once by the caller
        self.share = share
        self.src = [0, 0, 0]
        self.loads = []
        for k, name in enumerate("abc"):
            if name in opers and name in self.streams:
                continue
            if name in opers:
                if share is not None and name in share:
                    self.src[k] = share[name]
                else:
                    self.src[k] = layout.take(self.rows)
                    self.loads.append((self.src[k], [self.a, self.b, self.c][k]))
        if dst_stream:
            self.dst = 0
        elif dst_as is None:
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
        self.before = None
        self.read_streams = {}
        self.write_record = None

    def stream_vectors(self, name):
        """The operand's read stream, one list of LANES coefficients per vector."""
        values = {"a": self.a, "b": self.b, "c": self.c}[name]
        return [values[v * LANES:(v + 1) * LANES] for v in range(self.vectors)]

    def describe(self):
        where = f" streams={self.streams or '-'}{'+dst' if self.dst_stream else ''}"
        if self.err_at:
            where += f" err_at={self.err_at}"
        return (f"{alu_ref.NAMES[self.op]} N=2^{self.log_n} q={self.q} ({self.q.bit_length()} bits) "
                f"seq={self.seq} tag={self.tag}{where}")


def unpack_vector(value):
    return [(value >> (alu_ref.COEF_BITS * i)) & ((1 << alu_ref.COEF_BITS) - 1)
            for i in range(LANES)]


class StreamIds:
    """Pass stream ids of each job slot, handed out in turn."""

    next = {}

    @classmethod
    def take(cls, job):
        sid = cls.next.get(job, 0)
        cls.next[job] = (sid + 1) % PASS_STREAMS
        return sid


class ReadStream:
    """Vectors of one read stream. A stalled stream is empty until it is
    closed, and a closed stream, or one past err_from, delivers the rest as
    zeros with err at full rate."""

    def __init__(self, vectors, err_from=None, stalled=False):
        self.words = [ROWS.pack(v) for v in vectors]
        self.count = len(vectors)
        self.pos = 0
        self.err_from = self.count if err_from is None else err_from
        self.stalled = stalled
        self.closed_at = None

    def close(self):
        self.err_from = min(self.err_from, self.pos)
        self.stalled = False

    def erring(self):
        return self.pos >= self.err_from


class StreamModel:
    """Pull ports answering from per-stream queues with random gaps, and a
    write port with random backpressure. Streams of one (job, sid) follow each
    other in the order they were opened."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.reads = {}
        self.writes = {}
        self.gap = 0.0
        self.backpressure = 0.0
        self.pulled = 0
        self.sent = 0

    def open_read(self, job, sid, stream):
        self.reads.setdefault((job, sid), deque()).append(stream)

    def open_write(self, job, sid, task):
        record = {"task": task, "vectors": []}
        self.writes.setdefault((job, sid), deque()).append(record)
        return record

    def idle(self):
        return not any(self.reads.values())

    async def run(self):
        dut = self.dut
        rng = self.rng
        zero = 0
        while True:
            await FallingEdge(dut.clk_i)
            valid = 0
            data = 0
            err = 0
            last = 0
            pull_valid = int(dut.pull_valid_o.value)
            jobs = int(dut.pull_job_o.value)
            sids = int(dut.pull_sid_o.value)
            width = LANES * alu_ref.COEF_BITS
            job_w = max(1, (SEQS - 1).bit_length())
            for p in range(PULLS):
                if not (pull_valid >> p) & 1:
                    continue
                key = ((jobs >> (p * job_w)) & ((1 << job_w) - 1), (sids >> (3 * p)) & 7)
                queue = self.reads.get(key)
                assert queue, f"pull of stream {key} that was never opened"
                stream = queue[0]
                if stream.erring():
                    word, bad = zero, 1
                elif stream.stalled or rng.random() < self.gap:
                    continue
                else:
                    word, bad = stream.words[stream.pos], 0
                # Both pulls are registered, so the transfer is decided here
                valid |= 1 << p
                data |= word << (p * width)
                err |= bad << p
                last |= int(stream.pos == stream.count - 1) << p
                stream.pos += 1
                self.pulled += 1
                if stream.pos == stream.count:
                    queue.popleft()
            dut.vector_valid_i.value = valid
            dut.vector_data_i.value = data
            dut.vector_err_i.value = err
            dut.vector_last_i.value = last
            ready = int(rng.random() >= self.backpressure)
            dut.stream_ready_i.value = ready
            await ReadOnly()
            if ready and dut.stream_valid_o.value == 1:
                key = (int(dut.stream_job_o.value), int(dut.stream_sid_o.value))
                queue = self.writes.get(key)
                assert queue, f"vector for write stream {key} that was never opened"
                record = queue[0]
                record["vectors"].append((unpack_vector(int(dut.stream_data_o.value)),
                                          int(dut.stream_last_o.value),
                                          int(dut.stream_err_o.value)))
                self.sent += 1
                if len(record["vectors"]) == record["task"].vectors:
                    queue.popleft()


class Bench(unit_bench.UnitBench):
    """Sequencer queues with random gaps, stalls of the unit's scratchpad
    handshakes, and the testbench port shared under a lock."""

    FIELDS = dict(tag=8, subop=8, log_n=5, q=36, mu=38, src=16, src1=16, src2=16, dst=16,
                  table_row=16, table_idx=16, src_sel=4, src1_sel=4, src2_sel=4, dst_sel=4)

    def __init__(self, dut):
        super().__init__(dut, ROW, port_lock=Lock())
        self.streams = StreamModel(dut, random.Random(77))
        self.errors = {}
        self.port_rng = random.Random(78)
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
                    tb_rd_valid_i=0, tb_job_i=0, vector_valid_i=0, vector_data_i=0,
                    vector_last_i=0, vector_err_i=0, stream_ready_i=1)
        await super().start(watchdog_cycles, idle,
                            helpers=[self._drive_tasks(), self.streams.run()])

    def spad_fault(self):
        assert self.faults_allowed, "scratchpad fault"
        self.faults += 1

    def sample(self):
        """Completions with err are recorded with their cause and checked per task."""
        dut = self.dut
        if dut.rst_ni.value == 1:
            self.rd_fires += int(dut.alu_rd_fire_o.value)
            self.wr_fires += int(dut.alu_wr_fire_o.value)
        if dut.done_valid_o.value == 1 and dut.done_ready_i.value == 1:
            record = self.completion()
            # Tags may repeat within a job, whose completions come in task order
            self.errors.setdefault(record[:2], deque()).append(
                (int(dut.done_err_o.value), int(dut.done_cause_o.value)))
            self.dones.append(record)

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
                table_row=task.table_row, table_idx=task.table_idx, src_sel=task.sel[0],
                src1_sel=task.sel[1], src2_sel=task.sel[2], dst_sel=task.dst_sel)
                for task in presenting]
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

    async def load(self, task, stalled=()):
        """Operand rows and table rows, the operand streams and the result stream.
        A destination of a task that ends with err is filled first, so the
        rows it must leave alone can be checked."""
        for base, coefs in task.loads:
            await self.write_rows(base, coefs, task.rows)
        for row, coefs in task.table_rows.items():
            await self.write_row(task.table_row + row, coefs, skew(row % task.rows))
        if task.expect_err and not task.dst_stream:
            task.before = [self.port_rng.randrange(task.q) for _ in range(task.n)]
            await self.write_rows(task.dst, task.before, task.rows)
        self.open_streams(task, stalled)

    def open_streams(self, task, stalled=()):
        opened = set()
        for name in task.streams:
            sid = task.sids[name]
            if sid in opened:
                continue
            opened.add(sid)
            stream = ReadStream(task.stream_vectors(name), err_from=task.err_at.get(name),
                                stalled=name in stalled)
            task.read_streams[name] = stream
            self.streams.open_read(task.seq, sid, stream)
        if task.dst_stream:
            task.write_record = self.streams.open_write(task.seq, task.sids["d"], task)

    def check_err(self, task):
        err, cause = self.errors[(task.seq, task.tag)].popleft()
        if task.expect_err:
            assert err == 1 and cause == CAUSE_READ, (
                f"{task.describe()}: completion err={err} cause={cause:#x}, expected a READ error")
        else:
            assert err == 0, f"{task.describe()}: completion with err, cause {cause:#x}"

    async def check(self, task):
        self.check_err(task)
        if task.dst_stream:
            self.check_stream(task)
            return
        got = await self.read_rows(task.dst, task.rows)
        if task.expect_err:
            # Rows from the one holding the first err vector on are not written
            keep = task.drop_row * ROW
            got_kept = got[keep:]
            assert got_kept == task.before[keep:], (
                f"{task.describe()}: rows from {task.drop_row} on were written after the err")
            got = got[:keep]
        bad = [i for i in range(len(got)) if got[i] != task.expected[i]]
        if bad:
            i = bad[0]
            raise AssertionError(
                f"{task.describe()}: {len(bad)} wrong, first at {i}: got {got[i]}, expected "
                f"{task.expected[i]} (a={task.a[i]} b={task.b[i]} c={task.c[i]} "
                f"consts={task.consts})")

    def check_stream(self, task):
        vectors = task.write_record["vectors"]
        assert len(vectors) == task.vectors, (
            f"{task.describe()}: {len(vectors)} vectors on the write stream, expected {task.vectors}")
        for v, (data, last, err) in enumerate(vectors):
            assert last == int(v == task.vectors - 1), f"{task.describe()}: last on vector {v}"
            if v // CHUNKS >= task.drop_row:
                assert err == 1 and data == [0] * LANES, (
                    f"{task.describe()}: vector {v} after the err not sent as zeros with err")
                continue
            assert err == 0, f"{task.describe()}: vector {v} with err"
            want = task.expected[v * LANES:(v + 1) * LANES]
            if data != want:
                lane = next(i for i in range(LANES) if data[i] != want[i])
                i = v * LANES + lane
                raise AssertionError(
                    f"{task.describe()}: stream vector {v} lane {lane}: got {data[lane]}, "
                    f"expected {want[lane]} (a={task.a[i]} b={task.b[i]} c={task.c[i]} "
                    f"consts={task.consts})")

    async def stream_throttle(self, stop, gap=0.3, backpressure=0.3):
        """Random gaps on the pull ports and backpressure on the write port."""
        self.streams.gap = gap
        self.streams.backpressure = backpressure
        while not stop[0]:
            await RisingEdge(self.dut.clk_i)
        self.streams.gap = 0.0
        self.streams.backpressure = 0.0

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


# Pass streams

def stream_choices(op):
    """Every set of at most two stream operands of the subop, the empty set included."""
    opers = alu_ref.OPERANDS[op]
    sets = [""] + list(opers)
    sets += [opers[i] + opers[j] for i in range(len(opers)) for j in range(i + 1, len(opers))]
    return sets


async def run_stream_batch(bench, rng, tasks, gap=0.3, backpressure=0.3, spad=True):
    """Loads, then runs the tasks back to back under stream gaps and
    backpressure, and scratchpad stalls when spad is set."""
    for task in tasks:
        await bench.load(task)
    stop = [False]
    cocotb.start_soon(bench.stream_throttle(stop, gap, backpressure))
    if spad:
        cocotb.start_soon(bench.throttle(rng, stop, done=0.2, rd=0.2, wr=0.2))
    for task in tasks:
        bench.submit(task)
    dones = await bench.wait_dones(len(tasks))
    stop[0] = True
    await ClockCycles(bench.dut.clk_i, 4)
    for s_ in range(SEQS):
        order = [(s_, t.tag) for t in tasks if t.seq == s_]
        got = [(job, tag) for job, tag, _ in dones if job == s_]
        assert got == order, f"completions of sequencer {s_} out of order or lost"
    for task in tasks:
        await bench.check(task)
    assert bench.streams.idle(), "read stream vectors left over"
    return dones


@cocotb.test()
async def stream_operands(dut):
    """Every subop with stream operands in each position and a stream result."""
    rng = random.Random(21)
    bench = Bench(dut)
    await bench.start(200000)
    log_n = LOG_N[0]
    count = 0
    for op in range(11):
        layout = layouts()
        tasks = []
        for streams in stream_choices(op):
            for dst_stream in (False, True):
                if not streams and not dst_stream:
                    continue
                q = alu_ref.random_prime(rng, rng.randrange(18, 37))
                dst_as = None
                spad_opers = [n for n in alu_ref.OPERANDS[op] if n not in streams]
                if not dst_stream and spad_opers and rng.random() < 0.3:
                    dst_as = rng.choice(spad_opers)
                tasks.append(Task(rng, op, log_n, q, layout, seq=len(tasks) % SEQS,
                                  dst_as=dst_as, streams=streams, dst_stream=dst_stream))
        dut._log.info(f"{alu_ref.NAMES[op]}: {len(tasks)} tasks")
        await run_stream_batch(bench, rng, tasks)
        count += len(tasks)
    dut._log.info(f"{count} stream tasks exact")


@cocotb.test()
async def moddown_own_limb_passes(dut):
    """The ModDown passes of a key switch: a MAC of two read streams (source and key limb)
    and -conv in the rows, with w written over -conv, then MODSWITCH of an accumulator
    stream and w, or MULC of w, to a write stream."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start(400000)
    for log_n in (LOG_N[0], LOG_N[-1]):
        layout = layouts()
        q = alu_ref.random_prime(rng, rng.randrange(18, 37))
        macs = [Task(rng, MAC, log_n, q, layout, seq=k % SEQS, dst_as="c", streams="ab")
                for k in range(4)]
        await run_stream_batch(bench, rng, macs)
        finish = []
        for k, mac in enumerate(macs):
            if k % 2 == 0:
                finish.append(Task(rng, MODSWITCH, log_n, q, layout, seq=mac.seq, b=mac.expected,
                                   share={"b": mac.dst}, streams="a", dst_stream=True))
            else:
                finish.append(Task(rng, MULC, log_n, q, layout, seq=mac.seq, a=mac.expected,
                                   share={"a": mac.dst}, dst_stream=True))
        await run_stream_batch(bench, rng, finish)
    dut._log.info("own-limb MAC and finishing passes exact")


@cocotb.test()
async def stream_degrees_and_moduli(dut):
    """Stream operands at every ring degree and at the edge moduli, with q - 1 squared
    at the largest prime below 2^36, and two operands of one stream."""
    rng = random.Random(22)
    bench = Bench(dut)
    await bench.start(400000)
    top_q = alu_ref.largest_prime(36)
    for log_n in LOG_N:
        n = 1 << log_n
        layout = layouts()
        tasks = []
        for bits in (18, 27, 36):
            q = top_q if bits == 36 else alu_ref.random_prime(rng, bits)
            edge = [q - 1] * n
            half = [q - 1 if i % 2 == 0 else rng.randrange(q) for i in range(n)]
            seq = len(tasks) % SEQS
            tasks.append(Task(rng, MUL, log_n, q, layout, seq=seq, a=edge, b=half, streams="ab",
                              dst_stream=True))
            seq = len(tasks) % SEQS
            # Squaring: both operands name one stream
            sid = StreamIds.take(seq)
            tasks.append(Task(rng, MUL, log_n, q, layout, seq=seq, a=half, b=half, streams="ab",
                              sids={"a": sid, "b": sid}))
            tasks.append(Task(rng, MAC, log_n, q, layout, seq=len(tasks) % SEQS, a=edge, b=edge,
                              c=edge, streams="bc", dst_stream=bits == 27))
            tasks.append(Task(rng, MODSWITCH, log_n, q, layout, seq=len(tasks) % SEQS, a=half,
                              b=edge, consts=[q - 1] * 3, streams="b", dst_stream=True))
            tasks.append(Task(rng, RED, log_n, q, layout, seq=len(tasks) % SEQS, streams="a",
                              dst_stream=bits != 27))
        await run_stream_batch(bench, rng, tasks)
        # Every subop once more, with a random set of stream operands
        layout = layouts()
        others = []
        for op in range(11):
            q = alu_ref.random_prime(rng, rng.randrange(18, 37))
            streams = rng.choice([choice for choice in stream_choices(op) if choice])
            others.append(Task(rng, op, log_n, q, layout, seq=op % SEQS, streams=streams,
                               dst_stream=rng.random() < 0.5))
        await run_stream_batch(bench, rng, others)
        dut._log.info(f"N=2^{log_n}: {len(tasks) + len(others)} stream tasks exact")


@cocotb.test()
async def stream_mixed_traffic(dut):
    """Stream and scratchpad tasks of every sequencer mixed back to back, under
    stream gaps, write backpressure and scratchpad stalls."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start(300000)
    for round_index in range(2):
        layout = layouts()
        tasks = []
        for _ in range(40):
            seq = rng.randrange(SEQS)
            log_n = rng.choice(LOG_N[:2])
            if layout[seq].room() < 5 * rows_of(log_n) + 2:
                continue
            op = rng.randrange(11)
            q = alu_ref.random_prime(rng, rng.randrange(18, 37))
            streams = rng.choice(stream_choices(op))
            dst_stream = rng.random() < 0.5
            tasks.append(Task(rng, op, log_n, q, layout, seq=seq, streams=streams,
                              dst_stream=dst_stream))
        await run_stream_batch(bench, rng, tasks)
        dut._log.info(f"round {round_index}: {len(tasks)} mixed tasks exact")


@cocotb.test()
async def stream_err_mid_pass(dut):
    """A stream turns to err vectors in mid-pass. The task completes with a READ
    error, writes no row from the one holding the first err vector on, sends
    zeros with err on the write stream from there, and later tasks are exact."""
    rng = random.Random(24)
    bench = Bench(dut)
    await bench.start(200000)
    log_n = LOG_N[1]
    vectors = (1 << log_n) // LANES
    layout = layouts()
    tasks = []
    cases = [(MUL, "ab", "a", False), (MUL, "ab", "b", True), (MAC, "c", "c", False),
             (MODSWITCH, "a", "a", True), (ADD, "b", "b", False), (RED, "a", "a", True)]
    for op, streams, bad, dst_stream in cases:
        at = rng.choice([0, 3, vectors // 2 + 5, vectors - 1])
        q = alu_ref.random_prime(rng, rng.randrange(18, 37))
        seq = len(tasks) % SEQS
        tasks.append(Task(rng, op, log_n, q, layout, seq=seq, streams=streams,
                          dst_stream=dst_stream, err_at={bad: at}))
        # A clean task of another job behind it
        tasks.append(Task(rng, rng.randrange(11), LOG_N[0], q, layout, seq=(seq + 1) % SEQS,
                          streams=rng.choice(["", "a"]), dst_stream=rng.random() < 0.5))
    await run_stream_batch(bench, rng, tasks)


@cocotb.test()
async def stalled_pass_bound(dut):
    """A pass stalls on an empty stream with another job's task queued behind it.
    The unit keeps taking tasks, and once the stream is closed the stalled pass
    ends within N / lanes + 40 cycles and the queued task right after it."""
    rng = random.Random(25)
    bench = Bench(dut)
    await bench.start(200000)
    log_n = LOG_N[-1]
    n = 1 << log_n
    vectors = n // LANES
    layout = layouts()
    q = alu_ref.random_prime(rng, 35)
    stalled = Task(rng, MUL, log_n, q, layout, seq=0, streams="ab", dst_stream=True)
    behind = Task(rng, ADD, LOG_N[0], q, layout, seq=1 % SEQS)
    behind_too = Task(rng, MAC, LOG_N[0], q, layout, seq=SEQS - 1, streams="c")
    await bench.load(stalled)
    await bench.load(behind)
    await bench.load(behind_too)
    stream = stalled.read_streams["b"]
    # The b stream delivers a third of its vectors and then runs empty
    stream.stalled = False
    stop_at = vectors // 3
    stream.err_from = stream.count
    bench.submit(stalled)
    while stream.pos < stop_at:
        await RisingEdge(dut.clk_i)
    stream.stalled = True
    await ClockCycles(dut.clk_i, 5)
    bench.submit(behind)
    bench.submit(behind_too)
    hold = 3 * vectors
    await ClockCycles(dut.clk_i, hold)
    assert (1 % SEQS, behind.tag) in bench.accepts, "task intake stalled behind the pass"
    assert (SEQS - 1, behind_too.tag) in bench.accepts, "task intake stalled behind the pass"
    assert not bench.dones, "a task passed the stalled pass"
    # Kill of the job: its streams deliver the rest as err vectors at full rate
    await FallingEdge(dut.clk_i)
    closed = bench.cycle
    for name in ("a", "b"):
        stalled.read_streams[name].close()
    stalled.err_at = {"b": stream.pos}
    stalled.expect_err = True
    stalled.drop_row = stream.pos // CHUNKS
    dones = await bench.wait_dones(3)
    ends = {(job, tag): cycle for job, tag, cycle in dones}
    end_stalled = ends[(0, stalled.tag)] - closed
    end_behind = max(ends[(1 % SEQS, behind.tag)], ends[(SEQS - 1, behind_too.tag)]) - closed
    left = vectors - stop_at
    line = (f"ALU_STALL_BOUND build={BUILD} N={n} lanes={LANES} vectors_left={left} "
            f"stalled_for={hold} pass_end_after_close={end_stalled} "
            f"queued_end_after_close={end_behind} bound={vectors + 40}")
    dut._log.info(line)
    print(line)
    assert end_stalled <= vectors + 40, f"stalled pass ended {end_stalled} cycles after the close"
    assert end_behind <= end_stalled + 2 * 8 * rows_of(LOG_N[0]) + 80, (
        f"queued tasks ended {end_behind} cycles after the close")
    for task in (stalled, behind, behind_too):
        await bench.check(task)


@cocotb.test()
async def stream_reset_in_traffic(dut):
    """Reset while stream tasks run. No pull, vector or completion in reset, nothing
    of the old tasks after it, and a stream task offered in the first cycle after."""
    rng = random.Random(28)
    bench = Bench(dut)
    await bench.start(60000)
    layout = layouts()
    q = alu_ref.random_prime(rng, 34)
    before = [Task(rng, MUL, LOG_N[1], q, layout, seq=i % SEQS, streams="ab",
                   dst_stream=i % 2 == 0) for i in range(4)]
    after = Task(rng, MAC, LOG_N[0], alu_ref.largest_prime(36), layout, seq=SEQS - 1,
                 streams="ac", dst_stream=True)
    for task in before + [after]:
        await bench.load(task)
    stop = [False]
    cocotb.start_soon(bench.stream_throttle(stop, 0.2, 0.2))
    for task in before:
        bench.submit(task)
    await ClockCycles(dut.clk_i, rng.randrange(150, 400))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    bench.abort()
    # The streams of the old tasks end with the reset
    bench.streams.reads.clear()
    bench.streams.writes.clear()
    bench.open_streams(after)
    bench.submit(after)
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert dut.pull_valid_o.value == 0, "pull in reset"
        assert dut.stream_valid_o.value == 0, "write stream vector in reset"
        assert dut.done_valid_o.value == 0, "completion in reset"
    await FallingEdge(dut.clk_i)
    bench.dones.clear()
    bench.errors.clear()
    dut.rst_ni.value = 1
    dones = await bench.wait_dones(1)
    assert [(job, tag) for job, tag, _ in dones] == [(after.seq, after.tag)]
    await ClockCycles(dut.clk_i, 300)
    stop[0] = True
    assert not bench.dones, "completion of a task from before the reset"
    await bench.check(after)
    assert bench.streams.idle(), "read stream vectors left over"


async def stream_rate(dut, seed, mixed):
    """Coefficients per cycle between the first and the last completion of a
    long run of stream tasks, alternating with scratchpad tasks when mixed."""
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
    shares = []
    for s_ in range(SEQS):
        share = {"a": layout[s_].take(rows_of(log_n)), "b": layout[s_].take(rows_of(log_n))}
        await bench.write_rows(share["a"], a, rows_of(log_n))
        await bench.write_rows(share["b"], b, rows_of(log_n))
        shares.append(share)
    tasks = []
    for i in range(count):
        seq = i % SEQS
        if mixed and i % 2:
            tasks.append(Task(rng, MUL, log_n, q, layout, seq=seq, a=a, b=b, share=shares[seq]))
        else:
            # Both operands from streams, the result to a stream
            tasks.append(Task(rng, MAC if i % 3 == 0 else MUL, log_n, q, layout, seq=seq, a=a,
                              b=b, c=a, share=shares[seq], streams="ab",
                              dst_stream=True))
    for task in tasks:
        await bench.load(task)
    for task in tasks:
        bench.submit(task)
    dones = await bench.wait_dones(count)
    for task in tasks:
        await bench.check(task)
    cycles = dones[-1][2] - dones[0][2]
    measured = (count - 1) * n / cycles
    kind = "mixed" if mixed else "stream"
    line = (f"ALU_STREAM_RATE build={BUILD} passes={kind} lanes={LANES} N={n} "
            f"tasks={count} coefficients_per_cycle={measured:.2f} target={LANES}")
    dut._log.info(line)
    print(line)
    assert measured >= 0.99 * LANES, f"{measured:.2f} coefficients per cycle, below {LANES}"


@cocotb.test()
async def rate_stream(dut):
    """Back-to-back passes with two read streams and a write stream, no gaps."""
    await stream_rate(dut, 26, mixed=False)


@cocotb.test()
async def rate_stream_mixed(dut):
    """Stream passes alternating with scratchpad passes, no gaps."""
    await stream_rate(dut, 27, mixed=True)
