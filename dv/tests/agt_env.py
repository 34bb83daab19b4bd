"""Top-level testbench environment: clock, reset, APB, AXI memory and the model scoreboard."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource, AxiRSource,
                                        AxiWSink)

from agt_model import block as b
from agt_model import desc as d
from agt_model.block import BUILDS, BlockModel
from agt_model.host import slot_writes
from agt_model.memory import Memory

CLOCK_NS = 2.5
CLOCK_PS = 2500
BURST_BEATS = 16
BEAT_BYTES = 64
BLOCK_BYTES = 1024
MAX_OUTSTANDING = 32
STATUS_STRB = 0xFF << 56
FULL_STRB = (1 << 64) - 1
RESP_OKAY = 0
RESP_SLVERR = 2


class AxiProfile:
    """Memory timing of one test: latency range and ready/valid gap probabilities."""

    def __init__(self, latency=(0, 0), stall=0.0, interleave=False):
        self.latency = latency
        self.stall = stall
        self.interleave = interleave

    @classmethod
    def random(cls):
        return cls(latency=(1, 200), stall=0.3, interleave=True)

    @classmethod
    def fixed(cls, cycles):
        return cls(latency=(cycles, cycles))


class Hold:
    """A response that the memory keeps back until the test names the cycle to send it.

    Reads and writes that meet [start, end) take the hold, at most count of them when
    count is given. A read hold can also replace the response code.
    """

    def __init__(self, start, end, resp=None, count=None):
        self.start = start
        self.end = end
        self.resp = resp
        self.count = count
        self.until = None
        self.taken = []

    def take(self, address, size, cycle):
        if self.count == 0 or not (self.start < address + size and address < self.end):
            return False
        if self.count is not None:
            self.count -= 1
        self.taken.append(cycle)
        return True

    def release(self, cycle):
        self.until = cycle


def released(hold, cycle):
    return hold is None or hold.until is not None and hold.until <= cycle


def stall_pattern(rng, probability):
    while True:
        yield rng.random() < probability


class AxiPort:
    """AXI4 memory behind one port, with latency, reordering, beat interleaving and checks."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        dut = env.dut
        bus = AxiBus.from_prefix(dut, f"m{port}_axi")
        reset = dut.rst_ni
        self.aw = AxiAWSink(bus.write.aw, dut.clk_i, reset, False)
        self.w = AxiWSink(bus.write.w, dut.clk_i, reset, False)
        self.b = AxiBSource(bus.write.b, dut.clk_i, reset, False)
        self.ar = AxiARSink(bus.read.ar, dut.clk_i, reset, False)
        self.r = AxiRSource(bus.read.r, dut.clk_i, reset, False)
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.queue_occupancy_limit = 2
        for logger in ("aw", "w", "b", "ar", "r"):
            getattr(self, logger).log.setLevel(logging.WARNING)
        self.rng = random.Random(env.seed * 16 + port)
        # Extra B latency in cycles of every write on this port
        self.write_delay = 0
        self.read_event = Event()
        self.write_event = Event()
        self.tasks = []
        self.clear()

    def clear(self):
        self.reads = []
        self.read_ids = set()
        self.writes = []
        self.write_count = 0
        self.b_due = {}
        self.pending_b = []
        self.read_bursts = 0
        self.write_bursts = 0

    def set_profile(self, profile):
        self.profile = profile
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            if profile.stall:
                channel.set_pause_generator(stall_pattern(self.rng, profile.stall))
            else:
                channel.clear_pause_generator()

    def set_pause(self, name, pattern):
        """Replaces the ready or valid gaps of one channel (aw, w, ar, b or r).

        pattern yields once per clock edge, True for a gap. None restores the profile's gaps.
        Keep long gaps off b, since the model ends a job when its status B is queued, not
        when the block takes it.
        """
        channel = getattr(self, name)
        if pattern is not None:
            channel.set_pause_generator(pattern)
        elif self.profile.stall:
            channel.set_pause_generator(stall_pattern(self.rng, self.profile.stall))
        else:
            channel.clear_pause_generator()
            channel.pause = False

    def start(self):
        self.stop()
        self.clear()
        self.tasks = [cocotb.start_soon(self._accept_reads()),
                      cocotb.start_soon(self._send_reads()),
                      cocotb.start_soon(self._accept_writes()),
                      cocotb.start_soon(self._send_writes())]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()

    def _latency(self):
        low, high = self.profile.latency
        return self.env.cycle + self.rng.randint(low, high)

    def _check_request(self, kind, request):
        env = self.env
        address = int(getattr(request, f"{kind}addr"))
        length = int(getattr(request, f"{kind}len"))
        size = int(getattr(request, f"{kind}size"))
        burst = int(getattr(request, f"{kind}burst"))
        for name in ("lock", "cache", "prot", "qos"):
            if int(getattr(request, f"{kind}{name}")):
                env.error(f"port {self.port} {kind}{name} not zero at 0x{address:x}")
        if size != 6 or burst != 1 or length not in (0, BURST_BEATS - 1):
            env.error(f"port {self.port} {kind} burst shape len {length} size {size} burst "
                      f"{burst} at 0x{address:x}")
        if length and address % BLOCK_BYTES or address % BEAT_BYTES:
            env.error(f"port {self.port} {kind} address 0x{address:x} misaligned for len {length}")
        if env.build.axi_ports > 1 and (address >> 10) % env.build.axi_ports != self.port:
            env.error(f"port {self.port} carries {kind} address 0x{address:x}")
        for watcher in env.request_watchers:
            watcher(kind, self.port, address, (length + 1) * BEAT_BYTES)
        return address, (length + 1) * BEAT_BYTES

    async def _accept_reads(self):
        env = self.env
        while True:
            request = await self.ar.recv()
            address, size = self._check_request("ar", request)
            ident = int(request.arid)
            self.read_bursts += 1
            env.stats["read_bursts"] += 1
            env.stats["read_beats"] += size // BEAT_BYTES
            if ident in self.read_ids:
                env.error(f"port {self.port} ARID {ident} reused while outstanding")
            if len(self.reads) >= MAX_OUTSTANDING:
                env.error(f"port {self.port} more than {MAX_OUTSTANDING} reads outstanding")
            for start, end in self.writes:
                if start < address + size and address < end:
                    env.error(f"port {self.port} read 0x{address:x} issued while a write of "
                              f"0x{start:x} waits for B")
            response = env.read_response(address, size)
            hold = env.take_hold(env.read_holds, address, size)
            if hold is not None and hold.resp is not None:
                response = hold.resp
            data = env.memory.read(address, size)
            self.read_ids.add(ident)
            due = self._latency() + env.read_delay(address, size)
            self.reads.append({"id": ident, "data": data, "beat": 0, "due": due,
                               "beats": size // BEAT_BYTES, "resp": response,
                               "range": (address, address + size), "hold": hold})
            self.read_event.set()

    async def _send_reads(self):
        env = self.env
        while True:
            if not self.reads:
                self.read_event.clear()
                await self.read_event.wait()
            await RisingEdge(env.dut.clk_i)
            if not self.reads or self.r.full():
                continue
            due = [read for read in self.reads
                   if read["due"] <= env.cycle and released(read["hold"], env.cycle)]
            if not due:
                continue
            read = self.rng.choice(due) if self.profile.interleave else due[0]
            beat = read["beat"]
            response = self.r._transaction_obj()
            response.rid = read["id"]
            response.rdata = int.from_bytes(read["data"][beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES],
                                            "little")
            # A list gives each beat its own code
            code = read["resp"]
            response.rresp = code[beat] if isinstance(code, list) else code
            response.rlast = int(beat == read["beats"] - 1)
            self.r.send_nowait(response)
            read["beat"] += 1
            if read["beat"] == read["beats"]:
                self.reads.remove(read)
                self.read_ids.discard(read["id"])

    async def _accept_writes(self):
        env = self.env
        while True:
            request = await self.aw.recv()
            address, size = self._check_request("aw", request)
            ident = int(request.awid)
            self.write_bursts += 1
            env.stats["write_bursts"] += 1
            if self.write_count >= MAX_OUTSTANDING:
                env.error(f"port {self.port} more than {MAX_OUTSTANDING} writes outstanding")
            self.write_count += 1
            self.writes.append((address, address + size))
            beats = size // BEAT_BYTES
            data = bytearray(env.memory.read(address, size))
            strobes = []
            for beat in range(beats):
                word = await self.w.recv()
                strobe = int(word.wstrb)
                strobes.append(strobe)
                raw = int(word.wdata).to_bytes(BEAT_BYTES, "little")
                for lane in range(BEAT_BYTES):
                    if strobe >> lane & 1:
                        data[beat * BEAT_BYTES + lane] = raw[lane]
                if int(word.wlast) != int(beat == beats - 1):
                    env.error(f"port {self.port} WLAST wrong on beat {beat} of 0x{address:x}")
            status_write = beats == 1 and strobes[0] == STATUS_STRB
            if not status_write and any(strobe != FULL_STRB for strobe in strobes):
                env.error(f"port {self.port} partial strobe in write of 0x{address:x}")
            response = env.write_response(address, size)
            hold = env.take_hold(env.write_holds, address, size)
            if response == RESP_OKAY:
                env.memory.write(address, bytes(data))
            if status_write:
                env.status_sent(address + 56)
            due = max(self._latency() + env.write_delay(address, size) + self.write_delay,
                      self.b_due.get(ident, 0))
            self.b_due[ident] = due
            self.pending_b.append({"id": ident, "due": due, "resp": response, "cycle": env.cycle,
                                   "range": (address, address + size), "hold": hold,
                                   "status": address + 56 if status_write else None})
            self.write_event.set()

    async def _send_writes(self):
        env = self.env
        while True:
            if not self.pending_b:
                self.write_event.clear()
                await self.write_event.wait()
            await RisingEdge(env.dut.clk_i)
            pending = self.pending_b
            if not pending or self.b.full():
                continue
            due = [entry for entry in pending
                   if entry["due"] <= env.cycle and released(entry["hold"], env.cycle)]
            if not due:
                continue
            entry = min(due, key=lambda item: item["due"])
            same_id = [item for item in pending if item["id"] == entry["id"]]
            entry = same_id[0]
            if entry["due"] > env.cycle or not released(entry["hold"], env.cycle):
                continue
            response = self.b._transaction_obj()
            response.bid = entry["id"]
            response.bresp = entry["resp"]
            self.b.send_nowait(response)
            pending.remove(entry)
            self.writes.remove(entry["range"])
            if env.b_watch is not None:
                env.b_watch(*entry["range"])
            self.write_count -= 1
            if entry["status"] is not None:
                env.status_written(entry["status"], entry["resp"], entry["cycle"])


def overlaps(first, second):
    return first[0] < second[1] and second[0] < first[1]


def shown(value):
    try:
        return f"0x{int(value):x}"
    except ValueError:
        return str(value)


class HeldChannel:
    """One AR, AW or W channel of a port, and its payload while valid waits for ready."""

    def __init__(self, dut, port, name, fields):
        def signal(suffix):
            return getattr(dut, f"m{port}_axi_{suffix}")

        self.port = port
        self.name = name
        prefix = name.lower()
        self.valid = signal(f"{prefix}valid")
        self.ready = signal(f"{prefix}ready")
        self.fields = {field: signal(f"{prefix}{field}") for field in fields}
        self.clear()

    def clear(self):
        # First cycle and payload of a valid that was not ready at the last edge
        self.since = None
        self.payload = None

    def sample(self, cycle, error):
        """Checks one edge against the last, and returns False if valid fell before ready."""
        valid = int(self.valid.value)
        kept = True
        payload = None
        if self.since is not None:
            if not valid:
                kept = False
                error(f"cycle {cycle} port {self.port} {self.name}: {self.name}VALID fell "
                      f"before {self.name}READY, valid since cycle {self.since} with "
                      + ", ".join(f"{self.name.lower()}{field} {shown(value)}"
                                  for field, value in self.payload.items()))
            else:
                payload = {field: signal.value for field, signal in self.fields.items()}
                changed = [field for field in self.fields if payload[field] != self.payload[field]]
                if changed:
                    error(f"cycle {cycle} port {self.port} {self.name}: payload changed while "
                          f"{self.name}VALID waited for {self.name}READY since cycle "
                          f"{self.since}, " + ", ".join(
                              f"{self.name.lower()}{field} expected {shown(self.payload[field])} "
                              f"seen {shown(payload[field])}" for field in changed))

        if valid and not int(self.ready.value):
            if self.since is None:
                self.since = cycle
            if payload is None:
                payload = {field: signal.value for field, signal in self.fields.items()}
            self.payload = payload
        else:
            self.clear()
        return kept


ADDRESS_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")
DATA_FIELDS = ("data", "strb", "last")


class PortWatch:
    """Handshake signals of one AXI port and the bursts seen on it."""

    # Every port signal the watch reads, for benches that feed it by hand
    SIGNALS = tuple(f"{channel}{field}" for channel in ("ar", "aw") for field in ADDRESS_FIELDS) \
        + tuple(f"w{field}" for field in DATA_FIELDS) \
        + tuple(f"{channel}{handshake}" for channel in ("ar", "aw", "w", "r", "b")
                for handshake in ("valid", "ready")) + ("bid", "rid", "rlast")

    def __init__(self, dut, port):
        def signal(name):
            return getattr(dut, f"m{port}_axi_{name}")

        self.port = port
        for name in ("arvalid", "arready", "araddr", "arlen", "arid", "awvalid", "awready",
                     "awaddr", "awlen", "awid", "bvalid", "bready", "bid", "rvalid", "rready",
                     "rid", "rlast"):
            setattr(self, name, signal(name))
        self.ar = HeldChannel(dut, port, "AR", ADDRESS_FIELDS)
        self.aw = HeldChannel(dut, port, "AW", ADDRESS_FIELDS)
        self.w = HeldChannel(dut, port, "W", DATA_FIELDS)
        self.clear()

    def clear(self):
        self.ar_held = None
        self.aw_held = None
        for channel in (self.ar, self.aw, self.w):
            channel.clear()
        # Writes from their first AWVALID to their B, in AW order
        self.writes = []
        # Accepted reads by ARID, until their last beat
        self.reads = {}


class AxiOrderMonitor:
    """Bursts as seen at the ports, and the rule that a read never passes the block's own write.

    A read counts as issued at its first cycle of ARVALID, since AXI then holds it, and a
    write waits for its B from its first cycle of AWVALID to its B handshake. On AR, AW
    and W a valid without ready must stay high with every payload field unchanged.
    """

    def __init__(self, env):
        self.env = env
        self.watches = [PortWatch(env.dut, port) for port in range(env.build.axi_ports)]
        self.check = True
        # Tests that look at bursts turn on the log, and the read log's last beats
        self.logging = False
        self.track_beats = False
        self.ar_log = []
        self.aw_log = []
        self.violations = 0
        self.task = None

    def start(self):
        if self.task is None:
            self.task = cocotb.start_soon(self._run())

    def clear(self):
        for watch in self.watches:
            watch.clear()

    def log_from(self, cycle):
        """Reads and writes first presented at or after a cycle."""
        return ([read for read in self.ar_log if read["presented"] >= cycle],
                [write for write in self.aw_log if write["presented"] >= cycle])

    async def _run(self):
        edge = RisingEdge(self.env.dut.clk_i)
        while True:
            await edge
            if self.env.check_quiet:
                continue
            cycle = self.env.cycle
            for watch in self.watches:
                self._sample(watch, cycle)

    def _sample(self, watch, cycle):
        env = self.env
        port = watch.port

        # Valid and payload held until ready
        if not watch.ar.sample(cycle, env.error):
            watch.ar_held = None
        if not watch.aw.sample(cycle, env.error):
            if watch.aw_held in watch.writes:
                watch.writes.remove(watch.aw_held)
            watch.aw_held = None
        watch.w.sample(cycle, env.error)

        # B first, so a read presented in the cycle of the B no longer waits
        if int(watch.bvalid.value) and int(watch.bready.value):
            ident = int(watch.bid.value)
            for write in watch.writes:
                if write["accepted"] is not None and write["id"] == ident:
                    write["b"] = cycle
                    watch.writes.remove(write)
                    break
            else:
                env.error(f"port {port} B of ID {ident} at cycle {cycle} with no write waiting")

        if int(watch.awvalid.value):
            write = watch.aw_held
            if write is None:
                address = int(watch.awaddr.value)
                size = (int(watch.awlen.value) + 1) * BEAT_BYTES
                write = {"port": port, "id": int(watch.awid.value),
                         "range": (address, address + size), "presented": cycle,
                         "accepted": None, "b": None}
                watch.writes.append(write)
                if self.logging:
                    self.aw_log.append(write)
                watch.aw_held = write
            if int(watch.awready.value):
                write["accepted"] = cycle
                watch.aw_held = None

        if int(watch.arvalid.value):
            read = watch.ar_held
            if read is None:
                address = int(watch.araddr.value)
                size = (int(watch.arlen.value) + 1) * BEAT_BYTES
                read = {"port": port, "id": int(watch.arid.value),
                        "range": (address, address + size), "presented": cycle,
                        "accepted": None, "last": None}
                if self.logging:
                    self.ar_log.append(read)
                watch.ar_held = read
                if self.check:
                    self._check_read(watch, read)
            if int(watch.arready.value):
                read["accepted"] = cycle
                watch.ar_held = None
                if self.track_beats:
                    watch.reads[read["id"]] = read

        if self.track_beats and int(watch.rvalid.value) and int(watch.rready.value) \
                and int(watch.rlast.value):
            read = watch.reads.pop(int(watch.rid.value), None)
            if read is not None:
                read["last"] = cycle

    def _check_read(self, watch, read):
        for write in watch.writes:
            if write["presented"] < read["presented"] and overlaps(write["range"], read["range"]):
                self.violations += 1
                self.env.error(
                    f"port {watch.port} AR 0x{read['range'][0]:x} issued at cycle "
                    f"{read['presented']} while the write of 0x{write['range'][0]:x} "
                    f"(AW at cycle {write['presented']}) waits for its B")
                return


class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.seed = seed
        self.build = BUILDS[os.environ.get("AGT_BUILD", "full")]
        self.log = logging.getLogger("cocotb.env")
        self.rng = random.Random(seed)
        self.memory = Memory()
        self.model = BlockModel(self.build, Memory())
        self.errors = []
        self.stats = {"read_bursts": 0, "read_beats": 0, "write_bursts": 0}
        self.ends = []
        self.error_ranges = []
        # Extra B latency in cycles for writes that meet a range, (start, end, cycles)
        self.delay_ranges = []
        # Extra latency in cycles for reads that meet a range, (start, end, cycles)
        self.read_delay_ranges = []
        self.delayed_reads = 0
        # Called with (kind, port, address, bytes) of every AR and AW the memory accepts
        self.request_watchers = []
        # Called with the range of every write whose B response is sent
        self.b_watch = None
        # Responses held back until released, Hold objects
        self.read_holds = []
        self.write_holds = []
        # The model decides READ and WRITE faults from the same ranges
        self.model.data_errors = self.error_ranges
        self.contexts_used = set()
        self.slots_used = set()
        self.check_quiet = False
        self.quiet_event = Event()

    # Scoreboard
    @property
    def cycle(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    def error(self, message):
        self.log.error(message)
        self.errors.append(message)

    def read_response(self, address, size):
        for start, end, kind in self.error_ranges:
            if kind == "read" and start < address + size and address < end:
                return RESP_SLVERR
        return RESP_OKAY

    def write_response(self, address, size):
        for start, end, kind in self.error_ranges:
            if kind == "write" and start < address + size and address < end:
                return RESP_SLVERR
        return RESP_OKAY

    def take_hold(self, holds, address, size):
        for hold in holds:
            if hold.take(address, size, self.cycle):
                return hold
        return None

    def write_delay(self, address, size):
        return sum(cycles for start, end, cycles in self.delay_ranges
                   if start < address + size and address < end)

    def read_delay(self, address, size):
        cycles = sum(cycles for start, end, cycles in self.read_delay_ranges
                     if start < address + size and address < end)
        self.delayed_reads += bool(cycles)
        return cycles

    def status_sent(self, address):
        """A status write has arrived, so its job has ended and released its slot."""
        for ctx, context in enumerate(self.model.contexts):
            if context.job is not None and context.job.address + d.STATUS_OFFSET == address:
                self.model.job_release(ctx)
                return

    def status_written(self, address, response, cycle):
        model = self.model
        owners = [ctx for ctx, context in enumerate(model.contexts)
                  if context.job is not None and context.job.address + d.STATUS_OFFSET == address]
        if not owners:
            self.error(f"status write to 0x{address:x} matches no job in flight")
            return
        ctx = owners[0]
        end = model.job_end(ctx, write_error=response != RESP_OKAY)
        if response != RESP_OKAY:
            self.ends.append((ctx, end, None, cycle, self.cycle))
            return
        seen = self.memory.read_u64(address)
        self.ends.append((ctx, end, seen, cycle, self.cycle))
        if seen != end.status:
            self.error(f"context {ctx} entry {end.entry}: status expected "
                       f"{d.decode_status(end.status)} seen {d.decode_status(seen)}")

    # Clock, reset and ports
    async def start(self, profile=None):
        dut = self.dut
        # Reset falls before the first clock edge, so every asynchronously reset flop
        # sees an edge whatever its random initial value, and no assertion sees random state
        dut.rst_ni.value = 1
        await Timer(500, unit="ps")
        dut.rst_ni.value = 0
        await Timer(500, unit="ps")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        bus = ApbBus.from_prefix(dut, "apb")
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=2000, seednum=self.seed)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        # PSLVERR is compared against the register model here, so the driver's own
        # check, which raises inside its coroutine, is switched off.
        self.apb.pslverr_present = False
        self.ports = [AxiPort(self, port) for port in range(self.build.axi_ports)]
        for port in self.ports:
            port.set_profile(profile or AxiProfile())
        self.order = AxiOrderMonitor(self)
        cocotb.start_soon(self._monitor_quiet())
        await self.reset(initial=True)
        self.order.start()

    def set_profile(self, profile):
        for port in self.ports:
            port.set_profile(profile)

    def valid_outputs(self):
        dut = self.dut
        signals = [dut.apb_pready]
        for port in range(self.build.axi_ports):
            for name in ("awvalid", "wvalid", "arvalid"):
                signals.append(getattr(dut, f"m{port}_axi_{name}"))
        return signals

    async def _monitor_quiet(self):
        """While check_quiet is set, PREADY and every AXI valid must be low."""
        signals = self.valid_outputs()
        while True:
            if not self.check_quiet:
                await self.quiet_event.wait()
                self.quiet_event.clear()
            await RisingEdge(self.dut.clk_i)
            if not self.check_quiet:
                continue
            for signal in signals:
                if str(signal.value) != "0":
                    self.error(f"{signal._name} is {signal.value} while the block is in reset")

    async def reset(self, cycles=32, initial=False):
        """Resets the block and the memory behind it together."""
        dut = self.dut
        dut.rst_ni.value = 0
        if initial:
            # A flop whose random initial state already holds its internal reset low
            # sees no reset edge in simulation, and settles only at the first clock edge.
            await RisingEdge(dut.clk_i)
        self.check_quiet = True
        self.quiet_event.set()
        self._forget_jobs()
        self.model.reset()
        for port in self.ports:
            port.stop()
        self.order.clear()
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for port in self.ports:
            port.start()
        # Two synchronizer edges after release
        await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        self.check_quiet = False

    def _forget_jobs(self):
        """Jobs cut by a reset leave undefined destinations and status words."""
        for context in self.model.contexts:
            job = context.job
            if job is None:
                continue
            self.model.ignore += self.model.destination_ranges(job)
            status = job.address + d.STATUS_OFFSET
            self.model.ignore.append((status, status + 8))

    # Registers
    def _apb_response(self):
        """PSLVERR and PRDATA of the access the driver has just seen complete.

        The driver returns on the falling edge at which it saw PREADY, so the
        completer's outputs still hold the response.
        """
        dut = self.dut
        if str(dut.apb_pready.value) != "1":
            self.error("APB access returned without PREADY")
        return int(dut.apb_pslverr.value), int(dut.apb_prdata.value)

    async def write(self, address, data, strb=0xF, check_error=True):
        await self.apb.write(address, data, strb=strb)
        pslverr = self._apb_response()[0]
        expected = self.model.apb_write(address, data, strb)
        if check_error and pslverr != int(expected):
            self.error(f"APB write 0x{address:04x} = 0x{data:08x}: PSLVERR expected "
                       f"{int(expected)} seen {pslverr}")
        return pslverr

    async def write_at(self, address, data, start):
        """One APB write whose setup phase the block samples at the edge of cycle start.

        Returns the cycle of the edge that completes it and its PSLVERR. The register
        model is left to the caller, which knows how the write meets other events. The
        driver must be idle, and it releases the bus at the edge after its last access,
        so start lies at least two cycles ahead.
        """
        dut = self.dut
        if start < self.cycle + 3:
            raise ValueError(f"APB write at cycle {start} asked for at cycle {self.cycle}")
        await RisingEdge(dut.clk_i)
        while self.cycle < start - 1:
            await RisingEdge(dut.clk_i)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 1
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = 0xF
        await RisingEdge(dut.clk_i)
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk_i)
        for _ in range(2000):
            if str(dut.apb_pready.value) == "1":
                break
            await FallingEdge(dut.clk_i)
        else:
            raise TimeoutError(f"APB write 0x{address:04x} got no PREADY")

        # A falling edge carries the number of the rising edge that follows it
        complete = self.cycle
        pslverr = int(dut.apb_pslverr.value)
        await RisingEdge(dut.clk_i)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        return complete, pslverr

    async def read(self, address, check=True):
        await self.apb.read(address)
        pslverr, data = self._apb_response()
        expected, expected_err = self.model.apb_read(address)
        data_wrong = expected is not None and data != expected
        if check and (data_wrong or pslverr != int(expected_err)):
            shown = "undefined" if expected is None else f"0x{expected:08x}"
            self.error(f"APB read 0x{address:04x}: expected {shown} "
                       f"err {int(expected_err)} seen 0x{data:08x} err {pslverr}")
        return data

    async def program_slot(self, slot, params, commit=True):
        self.slots_used.add(slot)
        for address, data in slot_writes(slot, params):
            await self.write(address, data)
        if commit:
            await self.write(b.slot_reg(slot, b.SLOT_COMMIT), 1)

    async def wait_commit(self, slot, max_cycles):
        for _ in range(max_cycles // 4):
            value = await self.read(b.slot_reg(slot, b.SLOT_COMMIT), check=False)
            if value & 1 == 0:
                return
        self.error(f"slot {slot} commit still pending after {max_cycles} cycles")

    async def setup_ring(self, ctx, base, log2=4, bind=0, irq_enable=0x7):
        self.contexts_used.add(ctx)
        await self.write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), base & 0xFFFFFFFF)
        await self.write(b.ctx_reg(ctx, b.CTX_RING_BASE_HI), base >> 32)
        await self.write(b.ctx_reg(ctx, b.CTX_RING_LOG2), log2)
        await self.write(b.ctx_reg(ctx, b.CTX_BIND), bind)
        await self.write(b.ctx_reg(ctx, b.CTX_IRQ_ENABLE), irq_enable)
        await self.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)

    def host_write(self, address, data):
        self.memory.write(address, data)
        self.model.memory.write(address, data)

    def place_limbs(self, address, limbs):
        self.memory.write_limbs(address, limbs)
        self.model.memory.write_limbs(address, limbs)

    def queue_jobs(self, ctx, descriptors):
        """Writes descriptors at the context's model tail and returns the new tail."""
        context = self.model.contexts[ctx]
        tail = context.tail
        for descriptor in descriptors:
            self.host_write(context.entry_address(tail), descriptor.encode())
            tail = (tail + 1) & 0xFFFF
        return tail

    async def submit(self, ctx, descriptors):
        tail = self.queue_jobs(ctx, descriptors)
        await self.write(b.ctx_reg(ctx, b.CTX_TAIL), tail)

    # Waiting
    def model_idle(self):
        for context in self.model.contexts:
            if context.job is not None:
                return False
        return True

    async def wait_idle(self, max_cycles, settle=32):
        start = self.cycle
        while not self.model_idle():
            if self.cycle - start > max_cycles:
                busy = [ctx for ctx, context in enumerate(self.model.contexts) if context.job]
                self.error(f"jobs of contexts {busy} not ended within {max_cycles} cycles, "
                           f"AXI traffic so far {self.stats}")
                return False
            await ClockCycles(self.dut.clk_i, 16)
        await ClockCycles(self.dut.clk_i, settle)
        return True

    async def wait_busy(self, ctx, max_cycles=5000):
        for _ in range(max_cycles // 4):
            value = await self.read(b.ctx_reg(ctx, b.CTX_STATUS), check=False)
            if value & 1:
                return True
        self.error(f"context {ctx} never showed BUSY")
        return False

    # Quiescent checks
    async def check_registers(self, contexts=None, slots=None):
        """Registers of the given contexts and slots, all used ones by default.

        HEAD, COMPLETIONS and REFCOUNT of a context whose jobs still run may change
        between the model's update at a B response and the APB read, so a caller
        leaves such contexts and their slots out.
        """
        mask = -1 if contexts is None else sum(1 << ctx for ctx in contexts)
        contexts = self.contexts_used if contexts is None else contexts
        slots = self.slots_used if slots is None else slots
        for ctx in sorted(contexts):
            for offset in (b.CTX_HEAD, b.CTX_TAIL, b.CTX_CTRL, b.CTX_STATUS, b.CTX_FAULT_ADDR_LO,
                           b.CTX_FAULT_ADDR_HI, b.CTX_COMPLETIONS, b.CTX_IRQ_STATUS):
                await self.read(b.ctx_reg(ctx, offset))
        for slot in sorted(slots):
            for offset in (b.SLOT_COMMIT, b.SLOT_EPOCH, b.SLOT_REFCOUNT, b.SLOT_ACTIVE_LOG_N,
                           b.SLOT_ACTIVE_LIMBS):
                await self.read(b.slot_reg(slot, offset))
        for address in (b.REG_COMMIT_DONE, b.REG_GLOBAL_IRQ_STATUS):
            await self.read(address)
        await RisingEdge(self.dut.clk_i)
        irq = int(self.dut.ctx_irq_o.value) & mask
        if irq != self.model.ctx_irq_vector() & mask:
            self.error(f"ctx_irq_o expected 0x{self.model.ctx_irq_vector() & mask:x} "
                       f"seen 0x{irq:x}")
        if int(self.dut.global_irq_o.value) != int(self.model.global_irq()):
            self.error(f"global_irq_o expected {int(self.model.global_irq())} "
                       f"seen {self.dut.global_irq_o.value}")

    def check_memory(self):
        differences = self.memory.differences(self.model.memory, ignore=self.model.ignore)
        for start, end in differences[:8]:
            self.error(f"memory differs from the model at 0x{start:x}..0x{end:x}")
        if len(differences) > 8:
            self.error(f"memory differs in {len(differences)} ranges in all")

    async def finish(self):
        if self.model_idle():
            await self.check_registers()
        self.check_memory()
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
