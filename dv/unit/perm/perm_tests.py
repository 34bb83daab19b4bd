"""cocotb tests of agt_perm_auto on agt_spad, against the index rule in auto_ref."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import auto_ref
import unit_bench

SMALL = os.environ.get("AGT_PERM_BUILD") == "small"
BUILD = "small" if SMALL else "full"
BANKS = 16 if SMALL else 64
ROW = 4 * BANKS
LOG_N = range(12, 15) if SMALL else range(12, 17)
LOG_N_MAX = LOG_N[-1]
SEQS = 2 if SMALL else 4
DEPTH = 7296
SHARE = DEPTH // SEQS // 64 * 64
FULL_DRAW = 384
ROWS = unit_bench.RowFormat(ROW)
skew = ROWS.skew
pack = ROWS.pack
unpack = ROWS.unpack


def rows_of(log_n):
    return (1 << log_n) // ROW


def passes_of(log_n):
    return 2 if (not SMALL or log_n == 12) else 3


def random_modulus(rng):
    return rng.randrange(1 << 35, 1 << 36) | 1


def random_limb(rng, log_n, q):
    n = 1 << log_n
    values = [rng.randrange(q) for _ in range(n)]
    # zeros and q - 1 check the sign change at both ends
    for _ in range(n // 64):
        values[rng.randrange(n)] = 0
        values[rng.randrange(n)] = q - 1
    return values


class Task:
    def __init__(self, seq, log_n, evaluation, galois, q, src, dst, tag, source, job=0):
        self.seq = seq
        self.job = job
        self.log_n = log_n
        self.evaluation = evaluation
        self.galois = galois
        self.q = q
        self.src = src
        self.dst = dst
        self.tag = tag
        self.source = source

    def expected(self):
        return [int(v) for v in auto_ref.automorphism(self.source, self.galois, self.q,
                                                      self.evaluation)]

    def name(self):
        domain = "eval" if self.evaluation else "coef"
        return f"N=2^{self.log_n} {domain} g={self.galois}"


class Bench:
    """One driver coroutine sets every input at the falling edge and samples
    the registered outputs there, so each handshake is decided in one step."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.tasks = deque()
        self.dones = []
        self.writes = deque()
        self.reads = deque()
        self.read_kinds = deque()
        self.responses = []
        self.stall = 0.0
        self.done_throttle = 0.0
        self.contend = None
        self.reset_cycles = 0
        self.in_reset = False
        self.ready_seen_in_reset = False

    async def start(self, watchdog):
        idle = {name: 0 for name in ("task_push_i", "done_ready_i", "stall_rd_i", "stall_wr_i",
                                     "tb_wr_push_i", "tb_rd_push_i")}
        await unit_bench.power_up(self.dut, idle)
        await unit_bench.release_reset(
            self.dut, on_release=lambda: cocotb.start_soon(self._drive(watchdog)))

    def _sample(self):
        dut = self.dut
        assert dut.spad_fault_o.value == 0, "scratchpad fault"
        if dut.tb_rd_rsp_valid_o.value == 1:
            keep = self.read_kinds.popleft()
            if keep:
                self.responses.append(int(dut.tb_rd_rsp_data_o.value))

    def _push_task(self):
        dut = self.dut
        space = int(dut.task_space_o.value)
        for index, task in enumerate(self.tasks):
            if (space >> task.seq) & 1:
                del self.tasks[index]
                dut.task_push_i.value = 1
                dut.task_seq_i.value = task.seq
                dut.task_eval_i.value = int(task.evaluation)
                dut.task_log_n_i.value = task.log_n
                dut.task_q_i.value = task.q
                dut.task_galois_i.value = task.galois
                dut.task_src_i.value = task.src
                dut.task_dst_i.value = task.dst
                dut.task_tag_i.value = task.tag
                dut.task_job_i.value = task.job
                return
        dut.task_push_i.value = 0

    def _push_port(self):
        dut = self.dut
        rng = self.rng
        push_write = False
        if self.writes and dut.tb_wr_space_o.value == 1:
            row, rot, value = self.writes.popleft()
            push_write = True
        elif self.contend and dut.tb_wr_space_o.value == 1 and rng.random() < 0.4:
            base, rows = self.contend
            row, rot, value = base + rng.randrange(rows), rng.randrange(BANKS), 0
            push_write = True
        if push_write:
            dut.tb_wr_row_i.value = row
            dut.tb_wr_rot_i.value = rot
            dut.tb_wr_data_i.value = value
        dut.tb_wr_push_i.value = int(push_write)
        push_read = False
        if self.reads and dut.tb_rd_space_o.value == 1:
            row, rot = self.reads.popleft()
            push_read, keep = True, True
        elif self.contend and dut.tb_rd_space_o.value == 1 and rng.random() < 0.4:
            base, rows = self.contend
            row, rot = base + rng.randrange(rows), rng.randrange(BANKS)
            push_read, keep = True, False
        if push_read:
            dut.tb_rd_row_i.value = row
            dut.tb_rd_rot_i.value = rot
            self.read_kinds.append(keep)
        dut.tb_rd_push_i.value = int(push_read)

    async def _drive(self, watchdog):
        dut = self.dut
        rng = self.rng
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            assert self.cycle < watchdog, f"watchdog expired after {watchdog} cycles"
            if self.reset_cycles:
                # the unit takes nothing while its reset is asserted
                if self.in_reset and int(dut.task_ready_o.value) != 0:
                    self.ready_seen_in_reset = True
                self.reset_cycles -= 1
                self.in_reset = True
                dut.rst_ni.value = 0
                for name in ("task_push_i", "tb_wr_push_i", "tb_rd_push_i"):
                    getattr(dut, name).value = 0
                self.read_kinds.clear()
                continue
            if self.in_reset:
                self.in_reset = False
                dut.rst_ni.value = 1
            else:
                self._sample()
                ready = int(rng.random() >= self.done_throttle)
                if dut.done_valid_o.value == 1 and ready:
                    assert dut.done_err_o.value == 0, "completion with an error"
                    self.dones.append((int(dut.done_tag_o.value), int(dut.done_job_o.value),
                                       self.cycle))
                dut.done_ready_i.value = ready
            dut.stall_rd_i.value = int(rng.random() < self.stall)
            dut.stall_wr_i.value = int(rng.random() < self.stall)
            self._push_task()
            self._push_port()

    async def idle(self, cycles):
        await ClockCycles(self.dut.clk_i, cycles)

    async def load(self, base, coefs):
        rows = len(coefs) // ROW
        for r in range(rows):
            self.writes.append((base + r, skew(r), pack(coefs[r * ROW:(r + 1) * ROW])))
        while self.writes:
            await FallingEdge(self.dut.clk_i)
        await self.idle(8)

    async def fetch(self, base, rows):
        self.responses = []
        for r in range(rows):
            self.reads.append((base + r, skew(r)))
        while len(self.responses) < rows:
            await FallingEdge(self.dut.clk_i)
        result = []
        for value in self.responses:
            result.extend(unpack(value))
        return result

    async def run(self, tasks):
        """Queue tasks, wait for one completion each, and return the done records."""
        start = len(self.dones)
        self.tasks.extend(tasks)
        while len(self.dones) < start + len(tasks):
            await FallingEdge(self.dut.clk_i)
        records = self.dones[start:]
        assert sorted((t.tag, t.job) for t in tasks) == sorted((tag, job) for tag, job, _ in records)
        return records

    async def check(self, tasks, references=None):
        references = {} if references is None else references
        for task in tasks:
            got = await self.fetch(task.dst, rows_of(task.log_n))
            key = (task.log_n, task.evaluation, task.galois, task.q, id(task.source))
            if key not in references:
                references[key] = task.expected()
            want = references[key]
            bad = [i for i in range(len(want)) if got[i] != want[i]]
            assert not bad, (
                f"{task.name()}: {len(bad)} wrong, first at {bad[0]}: {got[bad[0]]} != {want[bad[0]]}"
            )


@cocotb.test()
async def every_galois_smallest_degree(dut):
    """Odd g below 2N at N = 2^12, the evaluation domain in the small build and the
    coefficient domain in the full build. Every g with AGT_PERM_SWEEP=1 (make
    unit-long), otherwise a seeded draw, which keeps the per-landing run short."""
    rng = random.Random(1)
    bench = Bench(dut, rng)
    await bench.start(2_000_000)
    log_n = 12
    evaluation = SMALL
    rows = rows_of(log_n)
    q = random_modulus(rng)
    source = random_limb(rng, log_n, q)
    await bench.load(0, source)
    batch = 64 if not SMALL else 32
    galois_all = list(range(1, 2 << log_n, 2))
    if os.environ.get("AGT_PERM_SWEEP") != "1":
        galois_all = sorted(rng.sample(galois_all, FULL_DRAW))
    for first in range(0, len(galois_all), batch):
        tasks = [
            Task(i % SEQS, log_n, evaluation, g, q, 0, rows * (1 + i), i, source)
            for i, g in enumerate(galois_all[first:first + batch])
        ]
        await bench.run(tasks)
        await bench.check(tasks)
        if (first // batch) % 16 == 15:
            dut._log.info(f"g up to {galois_all[first + batch - 1]} checked")
    dut._log.info(f"{len(galois_all)} values of g at N=2^12 match the rule")


@cocotb.test()
async def random_draws_every_degree(dut):
    """Conjugation, g = 1, rotations and random g at every N, both domains, with stalls."""
    rng = random.Random(2)
    bench = Bench(dut, rng)
    await bench.start(400_000)
    bench.stall = 0.2
    bench.done_throttle = 0.3
    tag = 0
    for log_n in LOG_N:
        n = 1 << log_n
        rows = rows_of(log_n)
        q = random_modulus(rng)
        source = random_limb(rng, log_n, q)
        await bench.load(0, source)
        for evaluation in (False, True):
            draws = [1, 2 * n - 1, pow(5, rng.randrange(1, n // 2), 2 * n)]
            draws += [rng.randrange(1, 2 * n, 2) for _ in range(2)]
            tasks = []
            for i, g in enumerate(draws):
                tasks.append(Task(rng.randrange(SEQS), log_n, evaluation, g, q, 0,
                                  rows * (1 + i), tag % 256, source))
                tag += 1
            await bench.run(tasks)
            await bench.check(tasks)


@cocotb.test()
async def several_sequencers_with_backpressure(dut):
    """Mixed degrees and domains from every sequencer back to back, stalled ports,
    a slow completion consumer and testbench traffic on the scratchpad."""
    rng = random.Random(3)
    bench = Bench(dut, rng)
    await bench.start(300_000)
    plan = [LOG_N_MAX, 12, 13, 12, LOG_N_MAX, 13, 12, 12]
    tasks = []
    # each sequencer runs its own job, whose buffers lie in the job's rows
    bases = [job * SHARE for job in range(SEQS)]
    for i, log_n in enumerate(plan):
        n = 1 << log_n
        rows = rows_of(log_n)
        job = i % SEQS
        base = bases[job]
        q = random_modulus(rng)
        source = random_limb(rng, log_n, q)
        await bench.load(base, source)
        galois = [2 * n - 1, rng.randrange(1, 2 * n, 2), pow(5, i + 1, 2 * n)][i % 3]
        tasks.append(Task(job, log_n, bool(i % 2), galois, q, base, base + rows, i, source, job))
        bases[job] += 2 * rows
    spare = 64
    base = bases[0]
    await bench.load(base, [0] * (spare * ROW))
    bench.contend = (base, spare)
    bench.stall = 0.5
    bench.done_throttle = 0.6
    await bench.run(tasks)
    bench.contend = None
    bench.stall = 0.0
    await bench.idle(16)
    await bench.check(tasks)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of three tasks, then a task pushed in the first cycle after it."""
    rng = random.Random(4)
    bench = Bench(dut, rng)
    await bench.start(100_000)
    log_n = 13
    rows = rows_of(log_n)
    q = random_modulus(rng)
    source = random_limb(rng, log_n, q)
    await bench.load(0, source)
    first = [Task(i % SEQS, log_n, bool(i % 2), 2 * i + 3, q, 0, rows * (1 + i), i, source)
             for i in range(3)]
    bench.stall = 0.3
    bench.tasks.extend(first)
    await bench.idle(rng.randrange(150, 400))
    bench.reset_cycles = 4
    while bench.reset_cycles or bench.in_reset:
        await FallingEdge(dut.clk_i)
    assert not bench.ready_seen_in_reset, "a task was taken during reset"
    bench.tasks.clear()
    bench.dones.clear()
    # the driver pushes this task at the edge that ends the reset
    again = Task(0, log_n, False, (1 << (log_n + 1)) - 1, q, 0, rows * 5, 77, source)
    bench.stall = 0.0
    await bench.run([again])
    await bench.idle(32)
    assert [tag for tag, _, _ in bench.dones] == [77], "completion of a task from before the reset"
    await bench.check([again])


@cocotb.test()
async def cycles_per_limb(dut):
    """Back-to-back limbs at the largest N in both domains, and the cycles each takes."""
    rng = random.Random(5)
    bench = Bench(dut, rng)
    await bench.start(200_000)
    log_n = LOG_N_MAX
    n = 1 << log_n
    rows = rows_of(log_n)
    q = random_modulus(rng)
    source = random_limb(rng, log_n, q)
    await bench.load(0, source)
    count = 4
    for evaluation in (False, True):
        galois = pow(5, 3, 2 * n)
        tasks = [Task(i % SEQS, log_n, evaluation, galois, q, 0, rows * (1 + i), i, source)
                 for i in range(count)]
        records = await bench.run(tasks)
        cycles = [cycle for _, _, cycle in records]
        per_limb = (cycles[-1] - cycles[0]) / (count - 1)
        ideal = passes_of(log_n) * rows
        domain = "eval" if evaluation else "coef"
        line = (f"PERM_RATE build={BUILD} N={n} domain={domain} cycles_per_limb={per_limb:.1f} "
                f"vector_cycles={ideal}")
        dut._log.info(line)
        print(line)
        await bench.check(tasks[:1])
