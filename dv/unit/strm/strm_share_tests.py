"""cocotb tests of agt_strm_share against the slot budget rules."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

SLOTS = 32
NARROW_LIMIT = 4
CAP_BITS = 6
CAP_MAX = 15
READS_PER_JOB = 4

# Base limit and boost per port, by the number of AXI ports of the build
LIMITS = {4: (4, 16), 1: (8, 8)}


@dataclass
class Inputs:
    want: list
    active: list
    over: list
    over_narrow: list
    done_fire: list
    caps: list
    open_valid: bool = False
    open_job: int = 0
    open_cap: int = 0
    open_fire: bool = False


@dataclass
class Outputs:
    admit: list
    narrow: list
    boost: list
    open_room: bool


@dataclass
class ShareModel:
    """The sharing rules of the streaming document, one call per clock edge."""

    streams: int
    base: int
    boost_extra: int
    admitted: list = field(default_factory=list)
    narrowed: list = field(default_factory=list)
    boost_owner: int = -1
    boost_returning: bool = False
    pointer: int = 0
    # Engine caps as counted: last cycle's caps and the cap opened in that cycle
    caps_counted: int = 0
    open_counted: int = 0

    def __post_init__(self):
        self.admitted = [False] * self.streams
        self.narrowed = [False] * self.streams

    def limit(self, stream, inputs):
        if not self.admitted[stream]:
            return 0
        if stream == self.boost_owner:
            return self.base + self.boost_extra
        if self.narrowed[stream] and not inputs.over_narrow[stream]:
            return NARROW_LIMIT
        return self.base

    def keeps_narrow(self, stream, inputs):
        job_open = any(inputs.caps[stream * READS_PER_JOB:(stream + 1) * READS_PER_JOB])
        return job_open or (inputs.open_valid and inputs.open_job == stream)

    def loads(self, inputs):
        return sum(self.limit(s, inputs) for s in range(self.streams))

    def total(self, inputs):
        return self.loads(inputs) + self.caps_counted + self.open_counted

    def raise_choice(self, inputs):
        """The stream admitted or widened this cycle and the sum after it."""
        total = self.total(inputs)
        for stream in range(self.streams):
            if not inputs.active[stream]:
                continue
            if not self.admitted[stream]:
                after = NARROW_LIMIT if self.narrowed[stream] else self.base
            elif self.narrowed[stream] and not self.keeps_narrow(stream, inputs):
                after = self.base
            else:
                continue
            new_total = total - self.limit(stream, inputs) + after
            if new_total <= SLOTS:
                return stream, new_total
        return None, total

    def boost_blocked(self, inputs):
        return any(inputs.caps) or inputs.open_valid or any(self.narrowed)

    def outputs(self, inputs):
        _, after_raise = self.raise_choice(inputs)
        boost = [self.boost_owner == s and not self.boost_returning for s in range(self.streams)]
        room = self.boost_owner < 0 and after_raise + inputs.open_cap <= SLOTS
        return Outputs(list(self.admitted), list(self.narrowed), boost, room)

    def clock(self, inputs):
        assert self.loads(inputs) + sum(inputs.caps) <= SLOTS, "reference sum above the slots of a port"
        assert sum(inputs.caps) <= self.caps_counted + self.open_counted, "engine caps above the counted caps"
        chosen, _ = self.raise_choice(inputs)
        blocked = self.boost_blocked(inputs)

        # Boost
        if self.boost_owner < 0:
            if any(inputs.want) and not blocked:
                wanting = [s for s in range(self.streams) if inputs.want[s]]
                later = [s for s in wanting if s >= self.pointer]
                self.boost_owner = (later or wanting)[0]
                self.boost_returning = False
                self.pointer = (self.boost_owner + 1) % self.streams
        elif not self.boost_returning:
            owner = self.boost_owner
            others_want = any(inputs.want[s] for s in range(self.streams) if s != owner)
            if not inputs.want[owner] or blocked or (others_want and inputs.done_fire[owner]):
                self.boost_returning = True
        elif not any(inputs.over[self.boost_owner]):
            self.boost_owner = -1
            self.boost_returning = False

        # Admission and narrowing
        for stream in range(self.streams):
            keep = self.keeps_narrow(stream, inputs)
            if not inputs.active[stream]:
                self.admitted[stream] = False
                self.narrowed[stream] = keep
            elif keep:
                self.narrowed[stream] = True
        if chosen is not None:
            if self.admitted[chosen]:
                self.narrowed[chosen] = False
            else:
                self.admitted[chosen] = True

        # Counted caps
        self.caps_counted = sum(inputs.caps)
        self.open_counted = inputs.open_cap if inputs.open_fire else 0


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= int(value) << (index * width)
    return word


def unpack(word, count, width=1):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


class ShareBench:
    """Drives agt_strm_share like agt_strm does and checks every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.streams = len(dut.want_i)
        self.ports = len(dut.over_i) // self.streams
        self.engines = len(dut.cap_i) // CAP_BITS
        base, boost_extra = LIMITS[self.ports]
        self.model = ShareModel(self.streams, base, boost_extra)
        self.caps = [0] * self.engines
        self.cycles = 0
        self.counts = {"open": 0, "raise_and_open": 0, "widen": 0, "boost": 0, "full": 0}

    async def reset(self, cycles=100000):
        dut = self.dut
        # The first test writes clock and reset before the first evaluation, so no
        # assertion sees their random state. Later tests start in a read-only phase.
        if get_sim_time() == 0:
            dut.clk_i.value = Immediate(0)
            dut.rst_ni.value = Immediate(0)
        else:
            await Timer(1, unit="ns")
            dut.rst_ni.value = 0
        self.drive(self.idle())
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 2.5, unit="ns").start()
        cocotb.start_soon(watchdog(dut.clk_i, cycles))
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def idle(self):
        zeros = [False] * self.streams
        return Inputs(list(zeros), list(zeros), [[False] * self.ports for _ in zeros], list(zeros),
                      list(zeros), list(self.caps))

    def drive(self, inputs):
        dut = self.dut
        dut.want_i.value = pack(inputs.want, 1)
        dut.active_i.value = pack(inputs.active, 1)
        dut.over_i.value = pack([pack(bits, 1) for bits in inputs.over], self.ports)
        dut.over_narrow_i.value = pack(inputs.over_narrow, 1)
        dut.done_fire_i.value = pack(inputs.done_fire, 1)
        dut.cap_i.value = pack(inputs.caps, CAP_BITS)
        jobs = [any(inputs.caps[j * READS_PER_JOB:(j + 1) * READS_PER_JOB]) for j in range(self.streams)]
        dut.job_open_i.value = pack(jobs, 1)
        dut.open_valid_i.value = int(inputs.open_valid)
        dut.open_job_i.value = inputs.open_job
        dut.open_cap_i.value = inputs.open_cap
        dut.open_fire_i.value = int(inputs.open_fire)

    async def cycle(self, inputs):
        """Drive one cycle's inputs, compare the outputs and clock the model."""
        inputs.caps = list(self.caps)
        expected = self.model.outputs(inputs)
        # agt_strm takes an opening when the room is given, so the fire follows
        # the expected room and a wrong room fails the comparison below
        inputs.open_fire = inputs.open_valid and expected.open_room
        self.drive(inputs)
        await ReadOnly()
        dut = self.dut
        seen = Outputs(
            [bool(bit) for bit in unpack(dut.admit_o.value.to_unsigned(), self.streams)],
            [bool(bit) for bit in unpack(dut.narrow_o.value.to_unsigned(), self.streams)],
            [bool(bit) for bit in unpack(dut.boost_o.value.to_unsigned(), self.streams)],
            bool(dut.open_room_o.value),
        )
        assert seen == expected, f"cycle {self.cycles}: outputs {seen}, expected {expected}"

        # Coverage of the interesting cycles
        chosen, after_raise = self.model.raise_choice(inputs)
        accepted = inputs.open_fire
        widen = chosen is not None and self.model.admitted[chosen]
        self.counts["widen"] += widen
        self.counts["boost"] += any(expected.boost)
        if accepted:
            self.counts["open"] += 1
            self.counts["raise_and_open"] += chosen is not None
            self.counts["full"] += after_raise + inputs.open_cap == SLOTS

        await RisingEdge(dut.clk_i)
        self.model.clock(inputs)
        if accepted:
            first = inputs.open_job * READS_PER_JOB
            engine = next(e for e in range(first, first + READS_PER_JOB) if self.caps[e] == 0)
            self.caps[engine] = inputs.open_cap
        self.cycles += 1
        await FallingEdge(dut.clk_i)
        return accepted

    def free_engine(self, job):
        return any(cap == 0 for cap in self.caps[job * READS_PER_JOB:(job + 1) * READS_PER_JOB])


async def watchdog(clk, cycles):
    await ClockCycles(clk, cycles)
    raise AssertionError(f"watchdog expired after {cycles} cycles")


async def random_traffic(bench, rng, cycles):
    """Load streams, boost owner and read stream engines as agt_strm drives them."""
    streams, ports, model = bench.streams, bench.ports, bench.model
    active = [False] * streams
    want = [False] * streams
    over = [[False] * ports for _ in range(streams)]
    over_narrow = [False] * streams
    pending = None

    for _ in range(cycles):
        # Load streams
        done_fire = [False] * streams
        for s in range(streams):
            if not active[s]:
                if rng.random() < 0.06:
                    active[s] = True
                    want[s] = True
            elif want[s]:
                done_fire[s] = rng.random() < 0.05
                if rng.random() < 0.03:
                    want[s] = False
            elif rng.random() < 0.05:
                active[s] = False
            elif rng.random() < 0.05:
                want[s] = True

        # Blocks held above the limits
        for s in range(streams):
            admitted = model.admitted[s] and active[s]
            if s == model.boost_owner and admitted:
                for p in range(ports):
                    if model.boost_returning:
                        over[s][p] = over[s][p] and rng.random() < 0.8
                    elif rng.random() < 0.2:
                        over[s][p] = not over[s][p]
            else:
                over[s] = [False] * ports
            if not admitted:
                over_narrow[s] = False
            elif model.narrowed[s]:
                over_narrow[s] = over_narrow[s] and rng.random() < 0.85
            elif rng.random() < 0.1:
                over_narrow[s] = not over_narrow[s]
            over_narrow[s] = over_narrow[s] or any(over[s])

        # Read stream engines
        for engine, cap in enumerate(bench.caps):
            if cap and rng.random() < 0.04:
                bench.caps[engine] = 0
        if pending is None and rng.random() < 0.15:
            jobs = [j for j in range(streams) if bench.free_engine(j)]
            if jobs:
                cap = rng.choice([1, CAP_MAX, rng.randint(1, CAP_MAX), rng.randint(1, CAP_MAX)])
                pending = (rng.choice(jobs), cap)

        inputs = Inputs(list(want), list(active), [list(bits) for bits in over], list(over_narrow),
                        done_fire, [])
        if pending is not None:
            inputs.open_valid = True
            inputs.open_job, inputs.open_cap = pending
        if await bench.cycle(inputs):
            pending = None


@cocotb.test()
async def share_random(dut):
    """Three fixed seeds of random load streams, boost and openings."""
    bench = ShareBench(dut)
    await bench.reset()
    await FallingEdge(dut.clk_i)
    for seed in (1, 2, 3):
        await random_traffic(bench, random.Random(seed), 4000)
    dut._log.info("share_random %s", bench.counts)
    for name in ("open", "raise_and_open", "widen", "boost", "full"):
        assert bench.counts[name] > 0, f"no {name} cycle in the random traffic"


async def raise_meets_open(dut, short):
    """A widening of job slot 0's load stream in the cycle job slot 1 opens."""
    bench = ShareBench(dut)
    await bench.reset()
    await FallingEdge(dut.clk_i)
    base = bench.model.base
    streams = bench.streams
    held = [s == 0 for s in range(streams)]

    def load_inputs():
        inputs = bench.idle()
        inputs.active = list(held)
        inputs.want = list(held)
        return inputs

    async def open_stream(job, cap, wait=20):
        for _ in range(wait):
            inputs = load_inputs()
            inputs.open_valid, inputs.open_job, inputs.open_cap = True, job, cap
            if await bench.cycle(inputs):
                return
        raise AssertionError(f"opening of job slot {job} with cap {cap} never accepted")

    # Load stream 0 admitted, then narrowed by its own pass
    for _ in range(4):
        await bench.cycle(load_inputs())
    assert bench.model.admitted[0]
    if bench.model.boost_owner >= 0:
        inputs = load_inputs()
        inputs.want = [False] * streams
        for _ in range(3):
            await bench.cycle(inputs)
    await open_stream(0, 7)
    await bench.cycle(load_inputs())
    assert bench.model.narrowed[0]

    # Job slot 1 takes most of what is left
    await open_stream(1, CAP_MAX)
    await bench.cycle(load_inputs())

    # Job slot 0's pass ends as job slot 1 opens with room for both, or one
    # short. The ended pass's cap still counts in this cycle.
    bench.caps[0] = 0
    inputs = load_inputs()
    inputs.open_valid, inputs.open_job = True, 1
    inputs.caps = list(bench.caps)
    chosen, after_raise = bench.model.raise_choice(inputs)
    assert chosen == 0 and after_raise == base + CAP_MAX + 7
    inputs.open_cap = SLOTS - after_raise + int(short)
    accepted = await bench.cycle(inputs)
    assert accepted != short, f"opening {'accepted' if short else 'refused'} beside the widening"
    assert not bench.model.narrowed[0]
    if short:
        assert await bench.cycle(inputs), "opening refused after the ended pass left the count"


@cocotb.test()
async def share_raise_and_open(dut):
    """A widening and an opening with exactly room for both take effect together."""
    await raise_meets_open(dut, short=False)


@cocotb.test()
async def share_raise_and_open_short(dut):
    """The same with one slot too few, so the opening waits."""
    await raise_meets_open(dut, short=True)
