"""Build, clock, reset and scratchpad-port helpers shared by the unit benches on agt_spad_host."""

import contextlib
import os
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import agt_runner

HERE = Path(__file__).resolve().parent
BUILDS = {"full": {}, "small": {"AGT_BUILD_SMALL": 1}}
CLOCK_NS = 2.5
COEF_BITS = 36
COEF_MASK = (1 << COEF_BITS) - 1

# The scratchpad and what it needs, then the unit
SPAD_SOURCES = agt_runner.rtl(
    "pkg/agt_pkg.sv",
    "common/agt_secded_pkg.sv",
    "common/agt_secded_enc.sv",
    "common/agt_secded_dec.sv",
    "common/agt_fifo.sv",
    "common/agt_ram_1r1w.sv",
    "common/agt_ram_fifo.sv",
    "common/agt_rr_arb.sv",
    "spad/agt_spad_bank.sv",
    "spad/agt_spad_rotate.sv",
    "spad/agt_spad.sv",
)


def sources(unit_files, testbench):
    """The scratchpad, the unit's RTL, the scratchpad host and the testbench top."""
    return SPAD_SOURCES + agt_runner.rtl(*unit_files) + [HERE / "agt_spad_host.sv", testbench]


# Builds and runs


def build_args(jobs=None):
    """The shared build arguments, with `jobs` compile jobs when it is given."""
    args = list(agt_runner.BUILD_ARGS)
    if jobs is not None:
        args[args.index("-j") + 1] = str(jobs)
    return args


def run_build(unit, build, testcases, sources, toplevel, test_module, seed, test_dir, jobs=None,
              build_env=None):
    """Build one unit testbench into build/<unit>_<build> and run its cocotb tests.

    The test module reads the build from build_env, AGT_<UNIT>_BUILD unless given.
    """
    name = f"{unit}_{build}"
    os.environ[build_env or f"AGT_{unit.upper()}_BUILD"] = build
    # agt_runner holds the folder from the build to the end of the run, since two
    # pytest entries of one build share it
    shared = agt_runner.BUILD_ARGS
    agt_runner.BUILD_ARGS = build_args(jobs)
    try:
        runner = agt_runner.build(name, sources, toplevel, defines=BUILDS[build])
    finally:
        agt_runner.BUILD_ARGS = shared
    agt_runner.run(runner, name, toplevel, test_module, seed=seed, testcase=testcases,
                   test_dirs=[test_dir, HERE])


# Row format of the testbench port


class RowFormat:
    """One scratchpad row of 36-bit coefficients over BANKS = ROW / 4 banks."""

    def __init__(self, row):
        self.row = row
        self.banks = row // 4
        self.log_banks = self.banks.bit_length() - 1

    def skew(self, row):
        log_banks = self.log_banks
        return (row + (row >> log_banks) + (row >> (log_banks + 2))) % self.banks

    @staticmethod
    def pack(coefs):
        value = 0
        for i, c in enumerate(coefs):
            value |= int(c) << (COEF_BITS * i)
        return value

    def unpack(self, value):
        return [(value >> (COEF_BITS * i)) & COEF_MASK for i in range(self.row)]


def pack_lanes(dut, widths, lanes, valid):
    """Drive task_valid_i from one bit per sequencer and every task_<field>_i
    from one dict of fields per sequencer, zeros where the dict is None."""
    dut.task_valid_i.value = sum(bit << seq for seq, bit in enumerate(valid))
    for name, width in widths.items():
        packed = 0
        for seq, fields in enumerate(lanes):
            if fields is not None:
                packed |= (fields[name] & ((1 << width) - 1)) << (seq * width)
        getattr(dut, f"task_{name}_i").value = packed


# Clock and reset


async def power_up(dut, idle):
    """Clock, reset and the idle inputs low before the first evaluation, then the clock."""
    dut.clk_i.value = 0
    dut.rst_ni.value = 0
    for name, value in idle.items():
        getattr(dut, name).value = value
    await Timer(1, unit="ns")
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start()


async def release_reset(dut, on_release=None):
    """Reset for three cycles, released at a falling edge, then two idle cycles."""
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    if on_release is not None:
        on_release()
    await ClockCycles(dut.clk_i, 2)


class UnitBench:
    """Cycle count, watchdog, completion records and the testbench port of a
    unit on agt_spad_host.

    COLLECT_IN_RESET says whether completions are recorded while rst_ni is low.
    A subclass names its record in completion() and may lock the testbench port.
    """

    COLLECT_IN_RESET = True

    def __init__(self, dut, row, port_lock=None):
        self.dut = dut
        self.cycle = 0
        self.dones = deque()
        self.rows = RowFormat(row)
        self.port_lock = port_lock

    async def start(self, watchdog_cycles, idle, helpers=()):
        """Power up, start the monitors and any helper coroutines, and leave reset."""
        dut = self.dut
        await power_up(dut, idle)
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._watchdog(watchdog_cycles))
        cocotb.start_soon(self._collect())
        for helper in helpers:
            cocotb.start_soon(helper)
        await release_reset(dut)

    # Monitors

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            await ReadOnly()
            if self.dut.spad_fault_o.value == 1:
                self.spad_fault()

    def spad_fault(self):
        raise AssertionError("scratchpad fault")

    async def _watchdog(self, cycles):
        await ClockCycles(self.dut.clk_i, cycles)
        raise AssertionError(f"watchdog expired after {cycles} cycles")

    async def _collect(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            self.sample()

    def sample(self):
        """Record the completion taken in this cycle, if any."""
        dut = self.dut
        if not self.COLLECT_IN_RESET and dut.rst_ni.value != 1:
            return
        if dut.done_valid_o.value == 1 and dut.done_ready_i.value == 1:
            assert dut.done_err_o.value == 0, "completion with an error"
            self.dones.append(self.completion())

    def completion(self):
        dut = self.dut
        return (int(dut.done_tag_o.value), int(dut.done_job_o.value), self.cycle)

    async def wait_dones(self, count):
        while len(self.dones) < count:
            await RisingEdge(self.dut.clk_i)
        return [self.dones.popleft() for _ in range(count)]

    # Testbench port

    def _port(self):
        return self.port_lock if self.port_lock is not None else contextlib.nullcontext()

    async def _handshake(self, ready, bit=None):
        """Wait for ready in the low phase. The transfer is at the next rising
        edge, whose cycle number is returned."""
        while True:
            await ReadOnly()
            value = int(ready.value)
            taken = (value >> bit) & 1 if bit is not None else value
            await RisingEdge(self.dut.clk_i)
            cycle = self.cycle
            await FallingEdge(self.dut.clk_i)
            if taken:
                return cycle

    async def write_rows(self, base, coefs, job=None, rows_per_buffer=None):
        """Write whole rows from `base`, each rotated by the skew of its row in
        its buffer. The port's job is set first when one is given."""
        dut = self.dut
        rows = len(coefs) // self.rows.row
        width = self.rows.row
        async with self._port():
            await FallingEdge(dut.clk_i)
            if job is not None:
                dut.tb_job_i.value = job
            for r in range(rows):
                dut.tb_wr_valid_i.value = 1
                dut.tb_wr_row_i.value = base + r
                dut.tb_wr_rot_i.value = self.rows.skew(r % rows_per_buffer if rows_per_buffer else r)
                dut.tb_wr_data_i.value = self.rows.pack(coefs[r * width:(r + 1) * width])
                await self._handshake(dut.tb_wr_ready_o)
            dut.tb_wr_valid_i.value = 0

    async def read_rows(self, base, rows, job=None):
        """Read whole rows from `base`, requests back to back, in lane order."""
        dut = self.dut
        result = []
        async with self._port():
            pending = 0
            r = 0
            await FallingEdge(dut.clk_i)
            if job is not None:
                dut.tb_job_i.value = job
            while r < rows or pending:
                dut.tb_rd_valid_i.value = int(r < rows)
                dut.tb_rd_row_i.value = base + min(r, rows - 1)
                dut.tb_rd_rot_i.value = self.rows.skew(min(r, rows - 1))
                await ReadOnly()
                taken = r < rows and dut.tb_rd_ready_o.value == 1
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                if taken:
                    r += 1
                    pending += 1
                if dut.tb_rd_rsp_valid_o.value == 1:
                    result.extend(self.rows.unpack(int(dut.tb_rd_rsp_data_o.value)))
                    pending -= 1
                await FallingEdge(dut.clk_i)
            dut.tb_rd_valid_i.value = 0
        return result

    # Backpressure

    async def throttle(self, rng, stop, ready_when, holds=()):
        """Until stop[0] is set, done_ready_i follows ready_when(draw) for one
        uniform draw a cycle, and each (signal, chance) hold is high with its
        chance. Everything is released at the end."""
        dut = self.dut
        while not stop[0]:
            await FallingEdge(dut.clk_i)
            dut.done_ready_i.value = int(ready_when(rng.random()))
            for signal, chance in holds:
                signal.value = int(rng.random() < chance)
        await FallingEdge(dut.clk_i)
        dut.done_ready_i.value = 1
        for signal, _ in holds:
            signal.value = 0

    async def contend(self, rng, stop, base, rows, rate, job=None):
        """Random reads and writes of spare rows on the testbench port until
        stop[0] is set. A request keeps its payload until the scratchpad takes
        it. A given job is set at a falling edge before the first request."""
        dut = self.dut
        async with self._port():
            if job is not None:
                await FallingEdge(dut.clk_i)
                dut.tb_job_i.value = job
            wr_busy = rd_busy = False
            while not stop[0] or wr_busy or rd_busy:
                await FallingEdge(dut.clk_i)
                if not wr_busy and not stop[0] and rng.random() < rate:
                    wr_busy = True
                    dut.tb_wr_row_i.value = base + rng.randrange(rows)
                    dut.tb_wr_rot_i.value = 0
                    dut.tb_wr_data_i.value = rng.getrandbits(35 * self.rows.row)
                if not rd_busy and not stop[0] and rng.random() < rate:
                    rd_busy = True
                    dut.tb_rd_row_i.value = base + rng.randrange(rows)
                    dut.tb_rd_rot_i.value = 0
                dut.tb_wr_valid_i.value = int(wr_busy)
                dut.tb_rd_valid_i.value = int(rd_busy)
                await ReadOnly()
                wr_busy = wr_busy and dut.tb_wr_ready_o.value != 1
                rd_busy = rd_busy and dut.tb_rd_ready_o.value != 1
            await FallingEdge(dut.clk_i)
            dut.tb_wr_valid_i.value = 0
            dut.tb_rd_valid_i.value = 0
