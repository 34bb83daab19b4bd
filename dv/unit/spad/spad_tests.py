"""cocotb tests of agt_spad against a Python model of the scratchpad."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

import secded_model
from bankmap_check import BUILDS, bank_of, skew, vectors

WORD_W = 144
ROW_W = 13
DEPTH = 7296
LATENCY = 4
CAUSE_ECC = 0x08
CAUSE_BOUNDS = 0x09
WORD_MASK = (1 << WORD_W) - 1

# Shortest cycle count from a handshake to the fault report
FAULT_DELAY = {CAUSE_BOUNDS: 3, CAUSE_ECC: 5}


class Geometry:
    def __init__(self, dut):
        self.banks = (len(dut.rd_rsp_o) - 1) // WORD_W
        self.rot_w = self.banks.bit_length() - 1
        self.job_w = len(dut.fault_o) - 8
        self.jobs = len(dut.part_i) // (2 * ROW_W)
        self.rd_clients = len(dut.rd_req_valid_i)
        self.wr_clients = len(dut.wr_req_valid_i)
        self.rd_req_w = self.job_w + self.banks * ROW_W + self.rot_w
        self.wr_req_w = self.rd_req_w + self.banks * WORD_W
        self.fault_sources = 2 << self.job_w
        self.build = "full" if self.banks == 64 else "small"
        # rows per job that the tests fill and then use
        self.window = 64 if self.build == "full" else 128


@dataclass
class Access:
    job: int
    addr: list
    rot: int
    lanes: list = None
    handshake: int = None
    response: list = None
    err: bool = None


@dataclass
class Expected:
    access: Access
    lanes: list
    err: bool
    corrected: int
    uncorrected: int


@dataclass
class FaultEvent:
    job: int
    cause: int
    earliest: int
    reported: bool = False


@dataclass
class Driver:
    queue: deque = field(default_factory=deque)
    offered: Access = None
    rate: float = 1.0
    # Payload shown while valid is low, which the port must ignore
    idle: Access = None


def pack_fields(g, access):
    addr = 0
    for bank, value in enumerate(access.addr):
        addr |= value << (bank * ROW_W)
    return (access.job << (g.banks * ROW_W + g.rot_w)) | (addr << g.rot_w) | access.rot


def pack_lanes(lanes):
    value = 0
    for lane, word in enumerate(lanes):
        value |= word << (lane * WORD_W)
    return value


class Model:
    """Words per (bank, address), with the code bits the test has flipped."""

    def __init__(self, g):
        self.g = g
        self.words = {}
        self.flips = {}
        self.parts = [(0, 0)] * g.jobs

    def in_bounds(self, access):
        if access.job >= self.g.jobs:
            return False
        base, limit = self.parts[access.job]
        return all(base <= a < limit and a < DEPTH for a in access.addr)

    def read(self, access):
        banks = self.g.banks
        if not self.in_bounds(access):
            return Expected(access, [0] * banks, True, 0, 0)
        lanes = []
        corrected = uncorrected = 0
        for lane in range(banks):
            bank = (lane + access.rot) % banks
            key = (bank, access.addr[bank])
            assert key in self.words, f"test reads unwritten word {key}"
            flips = len(self.flips.get(key, ()))
            corrected += flips == 1
            uncorrected += flips == 2
            lanes.append(None if flips == 2 else self.words[key])
        return Expected(access, lanes, uncorrected > 0, corrected, uncorrected)

    def write(self, access):
        if not self.in_bounds(access):
            return
        banks = self.g.banks
        for bank in range(banks):
            key = (bank, access.addr[bank])
            self.words[key] = access.lanes[(bank - access.rot) % banks]
            self.flips.pop(key, None)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.g = Geometry(dut)
        self.rng = random.Random(seed)
        self.model = Model(self.g)
        self.readers = [Driver() for _ in range(self.g.rd_clients)]
        self.writers = [Driver() for _ in range(self.g.wr_clients)]
        self.cycle = 0
        self.responses = {}
        self.ecc_due = {}
        self.faults = []
        self.grants = []
        self.held_write = None
        self.in_reset = False
        self.after_reset = False
        self.rsp_count = 0
        self.fault_count = 0
        self.corrected_count = 0
        self.uncorrected_count = 0
        self.corrected_expected = 0
        self.uncorrected_expected = 0
        self.actions = []
        self.parts = self.default_parts()
        self.set_parts(self.parts)

    # Partitions and address helpers

    def default_parts(self):
        if self.g.jobs == 4:
            return [(0, 300), (1000, 1200), (2500, 2800), (DEPTH - 200, DEPTH)]
        return [(100, 400), (DEPTH - 300, DEPTH)]

    def set_parts(self, parts):
        self.parts = list(parts)
        value = 0
        for job, (base, limit) in enumerate(parts):
            value |= ((base << ROW_W) | limit) << (job * 2 * ROW_W)

        def apply():
            self.model.parts = list(parts)
            self.dut.part_i.value = value

        self.actions.append(apply)

    def random_word(self):
        return self.rng.getrandbits(WORD_W)

    def row_access(self, job, row, lanes=None):
        base = self.parts[job][0]
        return Access(job, [base + row] * self.g.banks, skew(row, self.g.banks), lanes)

    def pattern_access(self, job, lanes=None):
        """A column gather of the bank map inside the filled window."""
        banks = self.g.banks
        while True:
            rows = self.rng.choice(BUILDS[self.g.build]["rows"])
            candidates = [w for _, w in vectors(self.g.build, rows) if max(r for r, _ in w) < self.g.window]
            if candidates:
                break
        words = self.rng.choice(candidates)
        addr = [None] * banks
        for row, column in words:
            addr[bank_of(row, column, banks)] = self.parts[job][0] + row
        return Access(job, addr, self.rng.randrange(banks), lanes)

    def scatter_access(self, job, lanes=None):
        base = self.parts[job][0]
        addr = [base + self.rng.randrange(self.g.window) for _ in range(self.g.banks)]
        return Access(job, addr, self.rng.randrange(self.g.banks), lanes)

    def break_bounds(self, access):
        base, limit = self.parts[access.job]
        choices = [limit, 8191, self.rng.randrange(1 << ROW_W)]
        if base > 0:
            choices.append(base - 1)
        while True:
            value = self.rng.choice(choices)
            if not base <= value < limit:
                break
            choices = [limit, 8191]
        access.addr[self.rng.randrange(self.g.banks)] = value
        return access

    def random_access(self, write, outside=0.0):
        job = self.rng.randrange(self.g.jobs)
        lanes = [self.random_word() for _ in range(self.g.banks)] if write else None
        kind = self.rng.random()
        if kind < 0.4:
            access = self.row_access(job, self.rng.randrange(self.g.window), lanes)
        elif kind < 0.7:
            access = self.pattern_access(job, lanes)
        else:
            access = self.scatter_access(job, lanes)
        if self.rng.random() < outside:
            self.break_bounds(access)
        return access

    # Cycle loop

    def drive(self, drivers, pack):
        valid = 0
        payload = 0
        for index, driver in enumerate(drivers):
            if driver.offered is None and driver.queue and self.rng.random() < driver.rate:
                driver.offered = driver.queue.popleft()
            if driver.offered is not None:
                valid |= 1 << index
                payload |= pack(driver.offered) << (index * self.request_width(drivers))
            elif driver.idle is not None:
                payload |= pack(driver.idle) << (index * self.request_width(drivers))
        return valid, payload

    def request_width(self, drivers):
        return self.g.rd_req_w if drivers is self.readers else self.g.wr_req_w

    async def step(self):
        dut = self.dut
        g = self.g
        await FallingEdge(dut.clk_i)
        self.cycle += 1

        # Partition changes and backdoor writes wait for a writable phase
        for action in self.actions:
            action()
        self.actions.clear()

        # A write reaches the banks in the cycle after its handshake
        if self.held_write is not None and not self.in_reset:
            self.model.write(self.held_write)
        self.held_write = None

        rd_valid, rd_payload = self.drive(self.readers, lambda a: pack_fields(g, a))
        wr_valid, wr_payload = self.drive(
            self.writers, lambda a: (pack_fields(g, a) << (g.banks * WORD_W)) | pack_lanes(a.lanes)
        )
        dut.rd_req_valid_i.value = rd_valid
        dut.rd_req_i.value = rd_payload
        dut.wr_req_valid_i.value = wr_valid
        dut.wr_req_i.value = wr_payload
        await ReadOnly()

        rd_ready = dut.rd_req_ready_o.value.to_unsigned()
        wr_ready = dut.wr_req_ready_o.value.to_unsigned()
        if self.in_reset or self.after_reset:
            assert rd_ready == 0 and wr_ready == 0, "request accepted in reset"
        assert rd_ready & ~rd_valid == 0 and wr_ready & ~wr_valid == 0
        assert bin(rd_ready).count("1") <= 1 and bin(wr_ready).count("1") <= 1
        if not (self.in_reset or self.after_reset):
            assert rd_ready or not rd_valid, "read port idle while requested"
            assert wr_ready or not wr_valid, "write port idle while requested"

        self.check_outputs()

        # Reads see the banks before this cycle's write
        for index, driver in enumerate(self.readers):
            if (rd_ready >> index) & 1:
                access = driver.offered
                driver.offered = None
                access.handshake = self.cycle
                self.grants.append((self.cycle, access.job, LATENCY - 1))
                expected = self.model.read(access)
                self.responses[self.cycle + LATENCY] = (index, expected)
                if not self.model.in_bounds(access):
                    self.expect_fault(access.job, CAUSE_BOUNDS)
                elif expected.uncorrected:
                    self.expect_fault(access.job, CAUSE_ECC)
        for index, driver in enumerate(self.writers):
            if (wr_ready >> index) & 1:
                access = driver.offered
                driver.offered = None
                access.handshake = self.cycle
                self.grants.append((self.cycle, access.job, 1))
                self.held_write = access
                if not self.model.in_bounds(access):
                    self.expect_fault(access.job, CAUSE_BOUNDS)

    def expect_fault(self, job, cause):
        self.faults.append(FaultEvent(job, cause, self.cycle + FAULT_DELAY[cause]))

    def check_outputs(self):
        dut = self.dut
        g = self.g
        rsp_valid = dut.rd_rsp_valid_o.value.to_unsigned()
        # The word counts of a read's ECC events follow its response by a cycle
        corrected = dut.ecc_corrected_o.value.to_unsigned()
        uncorrected = dut.ecc_uncorrected_o.value.to_unsigned()
        due = self.ecc_due.pop(self.cycle, (0, 0))
        assert (corrected, uncorrected) == due, (
            f"ECC counts {corrected}, {uncorrected} expected {due[0]}, {due[1]} at cycle {self.cycle}")
        self.corrected_count += corrected
        self.uncorrected_count += uncorrected
        expected = self.responses.pop(self.cycle, None)
        if expected is None:
            assert rsp_valid == 0, f"unexpected read response at cycle {self.cycle}"
        else:
            client, want = expected
            assert rsp_valid == 1 << client, f"response valid {rsp_valid:#x}, expected client {client}"
            rsp = dut.rd_rsp_o.value.to_unsigned()
            err = bool(rsp & 1)
            lanes = [(rsp >> (1 + lane * WORD_W)) & WORD_MASK for lane in range(g.banks)]
            assert err == want.err, f"err {err} expected {want.err} at cycle {self.cycle}"
            for lane, word in enumerate(want.lanes):
                if word is not None:
                    assert lanes[lane] == word, f"lane {lane} data mismatch at cycle {self.cycle}"
            self.ecc_due[self.cycle + 1] = (want.corrected, want.uncorrected)
            self.corrected_expected += want.corrected
            self.uncorrected_expected += want.uncorrected
            want.access.response = lanes
            want.access.err = err
            self.rsp_count += 1

        # A report covers every pending event of its job and cause
        if dut.fault_valid_o.value:
            fault = dut.fault_o.value.to_unsigned()
            job, cause = fault >> 8, fault & 0xFF
            matched = [
                e
                for e in self.faults
                if e.job == job and e.cause == cause and e.earliest <= self.cycle and not e.reported
            ]
            assert matched, f"unexpected fault job {job} cause {cause:#x} at cycle {self.cycle}"
            for event in matched:
                event.reported = True
            self.fault_count += 1
        for event in self.faults:
            assert event.reported or self.cycle <= event.earliest + g.fault_sources, (
                f"fault job {event.job} cause {event.cause:#x} not reported by cycle {self.cycle}"
            )
        self.check_busy()
        self.faults = [e for e in self.faults if not e.reported]

    def check_busy(self):
        # A job is busy while one of its accesses is in the pipeline (reads three
        # stages, writes one) and until its last fault report, that cycle included
        self.grants = [(cycle, job, stages) for cycle, job, stages in self.grants if cycle + stages >= self.cycle]
        expected = 0
        for _, job, _ in self.grants:
            expected |= 1 << job
        for event in self.faults:
            expected |= 1 << event.job
        busy = self.dut.busy_o.value.to_unsigned()
        assert busy == expected, f"busy {busy:#x} expected {expected:#x} at cycle {self.cycle}"

    async def run_until_idle(self, limit=100_000):
        start = self.cycle
        while any(d.queue or d.offered for d in self.readers + self.writers) or self.responses or self.faults:
            await self.step()
            assert self.cycle - start < limit, "bench did not drain"
        for _ in range(LATENCY + 2):
            await self.step()

    async def reset(self, cycles):
        """Assert reset for some cycles while clients keep requesting."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.in_reset = True
        self.held_write = None
        self.responses.clear()
        self.ecc_due.clear()
        self.faults.clear()
        self.grants.clear()
        for _ in range(cycles):
            await self.step()
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.in_reset = False
        self.after_reset = True
        await self.step_no_edge()
        self.after_reset = False

    async def step_no_edge(self):
        """First cycle after release, which reset() has already entered."""
        await ReadOnly()
        self.cycle += 1
        assert self.dut.rd_req_ready_o.value.to_unsigned() == 0
        assert self.dut.wr_req_ready_o.value.to_unsigned() == 0
        self.check_outputs()

    # Backdoor

    def ram(self, bank):
        return self.dut.g_bank[bank].u_bank.u_ram.mem

    def peek(self, bank, addr):
        return self.ram(bank)[addr].value.to_unsigned()

    def flip(self, bank, addr, positions):
        key = (bank, addr)
        code = self.peek(bank, addr)
        for position in positions:
            code ^= 1 << position
        self.model.flips.setdefault(key, set()).symmetric_difference_update(positions)

        def apply():
            self.ram(bank)[addr].value = code

        self.actions.append(apply)

    def check_backdoor(self, samples):
        keys = self.rng.sample(sorted(self.model.words), samples)
        for bank, addr in keys:
            if (bank, addr) in self.model.flips:
                continue
            code = self.peek(bank, addr)
            assert code == secded_model.encode(self.model.words[(bank, addr)]), f"stored code of {bank}/{addr}"


async def watchdog(clk, cycles):
    await ClockCycles(clk, cycles)
    raise AssertionError(f"watchdog expired after {cycles} cycles")


async def setup(dut, seed, cycles):
    # The first test writes clock and reset before the first evaluation, so no
    # assertion sees their random state. Later tests start in a read-only phase.
    if get_sim_time() == 0:
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
    else:
        await Timer(1, unit="ns")
        dut.rst_ni.value = 0
    dut.rd_req_valid_i.value = 0
    dut.wr_req_valid_i.value = 0
    dut.rd_req_i.value = 0
    dut.wr_req_i.value = 0
    bench = Bench(dut, seed)

    # Partitions are valid before reset ends
    for action in bench.actions:
        action()
    bench.actions.clear()
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 2.5, unit="ns").start()
    cocotb.start_soon(watchdog(dut.clk_i, cycles))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)
    return bench


async def fill(bench):
    """Write every row of each job's window once."""
    writers = bench.writers
    count = 0
    for job in range(bench.g.jobs):
        for row in range(bench.g.window):
            lanes = [bench.random_word() for _ in range(bench.g.banks)]
            writers[count % len(writers)].queue.append(bench.row_access(job, row, lanes))
            count += 1
    await bench.run_until_idle()


def queue_random(bench, reads, writes, outside):
    for _ in range(reads):
        bench.rng.choice(bench.readers).queue.append(bench.random_access(False, outside))
    for _ in range(writes):
        bench.rng.choice(bench.writers).queue.append(bench.random_access(True, outside))


@cocotb.test()
async def random_rows_and_gathers(dut):
    bench = await setup(dut, 501, 20_000)
    await fill(bench)
    for driver in bench.readers + bench.writers:
        driver.rate = bench.rng.uniform(0.3, 1.0)
    queue_random(bench, 600, 400, outside=0.0)
    await bench.run_until_idle()
    assert bench.rsp_count >= 600
    bench.check_backdoor(200)


@cocotb.test()
async def read_after_write(dut):
    bench = await setup(dut, 502, 5_000)
    await fill(bench)
    reader = bench.readers[0]
    writer = bench.writers[0]
    for trial in range(8):
        job = trial % bench.g.jobs
        old = bench.pattern_access(job)
        new_lanes = [bench.random_word() for _ in range(bench.g.banks)]
        write = Access(job, list(old.addr), bench.rng.randrange(bench.g.banks), new_lanes)
        same = Access(job, list(old.addr), old.rot)
        after = Access(job, list(old.addr), write.rot)
        before = bench.model.read(same).lanes

        # Read and write granted together, then a read one cycle behind
        writer.queue.append(write)
        reader.queue.append(same)
        reader.queue.append(after)
        await bench.run_until_idle()
        assert same.handshake == write.handshake
        assert after.handshake == write.handshake + 1
        assert same.response == before, "same-cycle read must return the old word"
        assert after.response == new_lanes, "read after write must return the new word"


def fresh_word(bench):
    """A read vector and one of its banks whose word carries no error yet."""
    while True:
        access = bench.random_access(False)
        bank = bench.rng.randrange(bench.g.banks)
        if (bank, access.addr[bank]) not in bench.model.flips:
            return access, bank


@cocotb.test()
async def ecc_injection(dut):
    bench = await setup(dut, 503, 20_000)
    await fill(bench)
    g = bench.g
    reader = bench.readers[-1]

    # Every code bit position once as a single error
    for position in range(secded_model.CODE_W):
        access, bank = fresh_word(bench)
        bench.flip(bank, access.addr[bank], [position])
        reader.queue.append(access)
        await bench.run_until_idle()
        assert access.err is False
    # Earlier flipped words read again in later vectors count again
    assert bench.corrected_count == bench.corrected_expected >= secded_model.CODE_W
    assert bench.fault_count == 0

    # Two single errors in different banks of one vector count as two words
    before = bench.corrected_count
    access = bench.row_access(0, 1)
    bench.flip(0, access.addr[0], [5])
    bench.flip(g.banks - 1, access.addr[g.banks - 1], [150])
    reader.queue.append(access)
    await bench.run_until_idle()
    assert bench.corrected_count - before >= 2
    assert bench.corrected_count == bench.corrected_expected

    # Double errors, data and check bits
    pairs = [(0, 1), (3, 144), (144, 152), (70, 152), (151, 152), (10, 143)]
    for first, second in pairs:
        access, bank = fresh_word(bench)
        bench.flip(bank, access.addr[bank], [first, second])
        reader.queue.append(access)
        await bench.run_until_idle()
        assert access.err is True
    assert bench.uncorrected_count == bench.uncorrected_expected >= len(pairs)
    assert bench.fault_count >= 1

    # A rewrite clears the errors
    for key in list(bench.model.flips):
        bank, addr = key
        row = addr - next(base for base, limit in bench.parts if base <= addr < limit)
        job = next(j for j, (base, limit) in enumerate(bench.parts) if base <= addr < limit)
        lanes = [bench.random_word() for _ in range(g.banks)]
        bench.writers[0].queue.append(bench.row_access(job, row, lanes))
        await bench.run_until_idle()
        check = bench.row_access(job, row)
        reader.queue.append(check)
        await bench.run_until_idle()
        assert check.err is False and check.response == lanes


@cocotb.test()
async def ecc_counts_only_performed_reads(dut):
    bench = await setup(dut, 507, 20_000)
    await fill(bench)
    g = bench.g
    reader = bench.readers[0]

    # An in-bounds vector stays on every read bus while valid is low
    for driver in bench.readers:
        driver.idle = bench.row_access(0, 2)

    # Each errored read is followed at once by an out-of-bounds read, which
    # counts no ECC event
    for flips in [[7], [7, 100]] * 4:
        access, bank = fresh_word(bench)
        bench.flip(bank, access.addr[bank], flips)
        outside = bench.break_bounds(Access(access.job, list(access.addr), access.rot))
        reader.queue.extend([access, outside])
        await bench.run_until_idle()
        assert outside.handshake == access.handshake + 1
        assert outside.err is True and outside.response == [0] * g.banks
    assert bench.corrected_count == bench.corrected_expected >= 4
    assert bench.uncorrected_count == bench.uncorrected_expected >= 4


@cocotb.test()
async def bounds_violations(dut):
    bench = await setup(dut, 504, 20_000)
    await fill(bench)
    g = bench.g

    # Out-of-bounds reads and writes from every job
    for job in range(g.jobs):
        read = bench.break_bounds(bench.scatter_access(job))
        bench.readers[0].queue.append(read)
        lanes = [bench.random_word() for _ in range(g.banks)]
        write = bench.break_bounds(bench.row_access(job, 3, lanes))
        bench.writers[0].queue.append(write)
        await bench.run_until_idle()
        assert read.err is True and read.response == [0] * g.banks
        check = bench.row_access(job, 3)
        check.addr = [a if base_ok else a for a, base_ok in zip(check.addr, [True] * g.banks)]
        bench.readers[0].queue.append(check)
        await bench.run_until_idle()
        assert check.err is False and check.response != lanes
    reported = bench.fault_count

    # Faults of different jobs in the same cycle are all reported
    read = bench.break_bounds(bench.row_access(0, 0))
    write = bench.break_bounds(bench.row_access(1, 0, [0] * g.banks))
    bench.readers[0].queue.append(read)
    bench.writers[0].queue.append(write)
    await bench.run_until_idle()
    assert read.handshake == write.handshake
    assert bench.fault_count == reported + 2

    # An empty partition admits nothing
    parts = list(bench.parts)
    parts[1] = (0, 0)
    bench.set_parts(parts)
    read = bench.row_access(1, 0)
    read.addr = [0] * g.banks
    bench.readers[0].queue.append(read)
    await bench.run_until_idle()
    assert read.err is True
    bench.set_parts(bench.default_parts())

    # Random traffic with violations mixed in
    for driver in bench.readers + bench.writers:
        driver.rate = bench.rng.uniform(0.4, 1.0)
    queue_random(bench, 300, 200, outside=0.1)
    await bench.run_until_idle()


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await setup(dut, 505, 20_000)
    await fill(bench)
    for round_index in range(3):
        for driver in bench.readers + bench.writers:
            driver.rate = 1.0
        queue_random(bench, 200, 200, outside=0.05)
        for _ in range(40 + 17 * round_index):
            await bench.step()
        await bench.reset(3 + round_index)

        # Requests were waiting through reset and go first after it
        await bench.run_until_idle()
    bench.check_backdoor(100)
