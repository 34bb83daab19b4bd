"""Seeded random test of kills, faults, CTRL.CLEAR_FAULT and doorbells on several contexts."""

import itertools
import os
import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from agt_env import RESP_OKAY, RESP_SLVERR, AxiProfile, Env, Hold
from agt_model import block as b
from agt_model import desc as d
from agt_model.block import execute_job
from agt_model.host import bconv_table, make_params
from agt_model.memory import BLOCK_BYTES, limb_bytes

RESP_DECERR = 3

RING_BASE = 0x0000_3456_0000_0000
DATA_BASE = 0x0000_7890_0000_0000
OPERAND_GAP = 4 * BLOCK_BYTES
LOG_N = 12
Q_LIMBS = 4
P_LIMBS = 2
PLAIN_T = 65537

STATUS_BUSY = 1 << 0
STATUS_FAULTED = 1 << 1
STATUS_KILLING = 1 << 2

# Simulated-time backstop, and the watchdogs of a round and of a kill in cycles
TIMEOUT_US = 60000
ROUND_CYCLES = 400000
KILL_CYCLES = 100000

# The job raises its last new request at most 4 cycles after the kill write's edge
# (Interface specification, section Faults and kill)
KILL_REQUEST_CYCLES = 4

# A job's fault is recorded one edge after its status B and a FETCH fault two edges after
# the failing R beat. An event of another context in the same cycle can delay either, so
# a clear that lands within this many cycles after such a meeting may go either way.
SHARED_CYCLE_SLACK = 3

# Settled state runs this far behind the clock, so every event before it is known
SETTLE_LAG = 24

# Aimed clears: a share of the failing status writes and fetches is held and released
# after a delay, and a CLEAR_FAULT is aimed at an edge from 3 before to 5 after the
# fault's cycle
AIM_SHARE = 0.6
AIM_DELAY = (40, 90)
AIM_OFFSETS = (-3, 5)

# Share of status writes that draw a kill while their B is awaited
KILL_AT_STATUS_SHARE = 0.08

# Job intents and their weights
INTENTS = (("ok", 62), ("read", 12), ("write", 8), ("fetch", 10), ("status", 4),
           ("late_read", 4))

# Opcode mix of each context, and the one context that also runs BCONV
MIXES = [
    (d.OP_NTT, d.OP_INTT),
    (d.OP_ADD, d.OP_SUB, d.OP_NTT),
    (d.OP_MUL, d.OP_MAC),
    (d.OP_MAC, d.OP_NTT, d.OP_ADD),
    (d.OP_BCONV, d.OP_MUL, d.OP_INTT),
    (d.OP_SUB, d.OP_MAC, d.OP_INTT),
]
BCONV_FIRST_SOURCE = 0
BCONV_FIRST_DESTINATION = Q_LIMBS


def ring_base(ctx):
    return RING_BASE + 0x1_0000 * ctx


def blocks_of(ranges):
    for start, end in ranges:
        yield from range(start, end, BLOCK_BYTES)


@dataclass
class Record:
    """A job queued on a ring, with what the test did to it."""
    ctx: int
    index: int
    address: int
    descriptor: d.Descriptor
    intent: str
    block: int
    reads: list
    writes: list
    expected: list
    started: bool = False


@dataclass
class Fault:
    """A fault whose cycle is known once the memory has seen its handshake."""
    ctx: int
    record: tuple
    kind: str
    key: int
    since: int
    certain: bool = True


@dataclass
class Context:
    number: int
    log2: int
    head: int = 0
    tail: int = 0
    jobs: dict = field(default_factory=dict)
    completions: int = 0
    irq_must: int = 0
    irq_may: int = 0
    # True, False, or None while a clear and a fault met too closely to call
    faulted: bool = False
    records: set = field(default_factory=set)
    last_fault: tuple = None
    events: list = field(default_factory=list)
    history: list = field(default_factory=lambda: [(0, False)])
    killing: bool = False
    kill_cycle: int = None
    kill_windows: list = field(default_factory=list)
    last_clear: int = None
    kill_status: object = None

    @property
    def size(self):
        return 1 << self.log2

    def pending(self):
        return (self.tail - self.head) & 0xFFFF

    def entry(self, index):
        return ring_base(self.number) + 64 * (index % self.size)

    def state_at(self, cycle):
        state = (0, False)
        for change in self.history:
            if change[0] > cycle:
                break
            state = change
        return state


class LogIndex:
    """The order monitor's bursts by start address, brought up to date on each look."""

    def __init__(self, order):
        self.order = order
        self.reads = {}
        self.writes = {}
        self.read_count = 0
        self.write_count = 0

    def update(self):
        log = self.order.ar_log
        for entry in log[self.read_count:]:
            self.reads.setdefault(entry["range"][0], []).append(entry)
        self.read_count = len(log)
        log = self.order.aw_log
        for entry in log[self.write_count:]:
            self.writes.setdefault(entry["range"][0], []).append(entry)
        self.write_count = len(log)

    def reads_of(self, ranges):
        self.update()
        return [entry for block in blocks_of(ranges) for entry in self.reads.get(block, ())]

    def writes_of(self, ranges):
        self.update()
        return [entry for block in blocks_of(ranges) for entry in self.writes.get(block, ())]

    def latest(self, table, start, before):
        self.update()
        found = [entry for entry in table.get(start, ()) if entry["presented"] <= before]
        return found[-1] if found else None


class StressEnv(Env):
    """The environment with this test's memory errors and its own status scoreboard."""

    def __init__(self, dut, seed, bench):
        super().__init__(dut, seed)
        self.bench = bench

    def read_response(self, address, size):
        return self.bench.read_response(address, size)

    def write_response(self, address, size):
        return self.bench.write_response(address, size)

    def status_sent(self, address):
        self.bench.on_status_data(address - d.STATUS_OFFSET)

    def status_written(self, address, response, cycle):
        self.bench.on_status(address - d.STATUS_OFFSET, response)


class Bench:
    """Contexts, jobs and memory errors of one seed, and the checks on what comes back."""

    def __init__(self, dut, seed):
        self.seed = seed
        self.rng = random.Random(seed)
        self.data_rng = np.random.default_rng(seed)
        self.env = StressEnv(dut, seed, self)
        self.dut = dut
        self.contexts = {}
        self.next_address = DATA_BASE
        # Memory errors: data blocks by address, descriptor fetches and status lines
        self.read_errors = {}
        self.write_errors = {}
        self.fetch_errors = {}
        self.status_errors = {}
        self.pending_faults = []
        self.pending_statuses = []
        # Cycles of context events, for the same-cycle slack, by context
        self.event_cycles = []
        self.checks = []
        self.near_fault = []
        # Held responses by address, and the fault edges that clears are aimed at
        self.holds = {}
        self.aims = []
        self.kill_aims = []
        self.apb_lag = 3
        self.stats = dict.fromkeys(("jobs", "done", "fault", "killed", "status_error",
                                    "fetch_fault", "doorbell_fault", "kills", "idle_kills",
                                    "clears", "clears_near", "clears_aimed", "clears_before_edge",
                                    "clears_after_edge", "clears_undecided", "looks",
                                    "raced_kills", "kills_at_status", "doorbells_in_kill",
                                    "doorbells_after_kill", "stalls",
                                    "pf_mode"), 0)

    @property
    def cycle(self):
        return self.env.cycle

    def error(self, message):
        self.env.error(message)

    # Memory errors
    def read_response(self, address, size):
        if size == d.DESC_BYTES:
            count = self.fetch_errors.get(address)
            if count:
                self.fetch_errors[address] = count - 1
                ctx = (address - RING_BASE) >> 16
                self.pending_faults.append(Fault(ctx, (d.CAUSE_FETCH, address), "fetch",
                                                 address, self.cycle))
                if not self.aim(ctx, address, 2):
                    self.near_fault.append(ctx)
                return self.rng.choice((RESP_SLVERR, RESP_DECERR))
            return RESP_OKAY
        error = self.read_errors.get(address)
        if error is None:
            return RESP_OKAY
        beats, code = error
        return [code if beat in beats else RESP_OKAY for beat in range(size // 64)]

    def write_response(self, address, size):
        if size == d.DESC_BYTES:
            return self.status_errors.pop(address, RESP_OKAY)
        return self.write_errors.get(address, RESP_OKAY)

    # Setup
    def allocate(self, limbs):
        address = self.next_address
        self.next_address += limbs * limb_bytes(LOG_N) + OPERAND_GAP
        return address

    def operand(self, limbs, first=0):
        values = np.stack([self.data_rng.integers(0, self.params.consts[first + limb]["q"],
                                                  1 << LOG_N, dtype=np.uint64)
                           for limb in range(limbs)])
        address = self.allocate(limbs)
        self.env.place_limbs(address, values)
        return address

    async def start(self):
        env = self.env
        profile = AxiProfile(latency=(1, self.rng.choice((40, 120, 200))),
                             stall=self.rng.choice((0.15, 0.3, 0.45)), interleave=True)
        await env.start(profile)
        env.order.logging = True
        env.order.track_beats = True
        self.index = LogIndex(env.order)
        self.params = make_params(env.build, LOG_N, Q_LIMBS, P_LIMBS, plain_t=PLAIN_T)
        await env.write(b.REG_GLOBAL_IRQ_ENABLE, 0)
        await env.program_slot(0, self.params)
        await env.wait_commit(0, 4000)
        count = self.rng.randint(4, 6)
        for ctx in range(count):
            log2 = self.rng.choice((2, 3))
            await env.setup_ring(ctx, ring_base(ctx), log2=log2, bind=0, irq_enable=0x7)
            self.contexts[ctx] = Context(ctx, log2)

    # Jobs
    def make_job(self, ctx, index):
        context = self.contexts[ctx]
        rng = self.rng
        opcode = rng.choice(MIXES[ctx])
        step = limb_bytes(LOG_N)
        limbs = 2 if opcode == d.OP_BCONV else rng.randint(1, 2)
        addr = [0] * 6
        alpha = galois = 0
        addr[0] = self.operand(limbs)
        reads = [(addr[0], addr[0] + limbs * step)]
        outputs = limbs
        if opcode in d.ELEMENTWISE_OPCODES:
            addr[1] = self.operand(limbs)
            reads.append((addr[1], addr[1] + limbs * step))
        if opcode == d.OP_MAC:
            addr[2] = self.operand(limbs)
            reads.append((addr[2], addr[2] + limbs * step))
        elif opcode == d.OP_BCONV:
            outputs = rng.randint(1, 2)
            alpha = outputs
            galois = d.bconv_galois(BCONV_FIRST_SOURCE, BCONV_FIRST_DESTINATION)
            table = np.array(bconv_table(self.params, BCONV_FIRST_SOURCE, limbs,
                                         BCONV_FIRST_DESTINATION, outputs), dtype=np.uint64)
            addr[1] = self.allocate(len(table))
            self.env.place_limbs(addr[1], table)
            reads = [(addr[0], addr[0] + limbs * step), (addr[1], addr[1] + len(table) * step)]
            addr[2] = self.allocate(outputs)
        else:
            addr[2] = self.allocate(limbs)
        writes = [(addr[2], addr[2] + outputs * step)]
        descriptor = d.Descriptor(opcode=opcode, limbs=limbs, alpha=alpha, galois=galois,
                                  addr=addr)
        result = execute_job(descriptor, self.params, self.env.model.memory)
        expected = [(addr[2], np.asarray(result, dtype=np.uint64))]

        intent = rng.choices([name for name, _ in INTENTS],
                             [weight for _, weight in INTENTS])[0]
        address = context.entry(index)
        block = 0
        code = rng.choice((RESP_SLVERR, RESP_DECERR))
        if intent in ("read", "late_read"):
            # One to three beats of one block; late_read picks the operand's last block
            blocks = list(blocks_of(reads))
            block = blocks[-1] if intent == "late_read" else rng.choice(blocks)
            beats = set(rng.sample(range(16), rng.randint(1, 3)))
            self.read_errors[block] = (beats, code)
        elif intent == "write":
            block = rng.choice(list(blocks_of(writes)))
            self.write_errors[block] = code
        elif intent == "fetch":
            self.fetch_errors[address] = rng.randint(1, 2)
            self.hold(address, self.env.read_holds)
        elif intent == "status":
            self.status_errors[address] = code
        if intent in ("read", "late_read", "write", "status"):
            self.hold(address, self.env.write_holds)
        self.stats["jobs"] += 1
        return Record(ctx, index, address, descriptor, intent, block, reads, writes, expected)

    async def queue(self, ctx, count):
        context = self.contexts[ctx]
        for _ in range(count):
            index = context.tail
            self.fetch_errors.pop(context.entry(index), None)
            self.status_errors.pop(context.entry(index), None)
            record = self.make_job(ctx, index)
            context.jobs[index] = record
            self.env.host_write(record.address, record.descriptor.encode())
            context.tail = (context.tail + 1) & 0xFFFF
        pslverr, _ = await self.apb_write(b.ctx_reg(ctx, b.CTX_TAIL), context.tail)
        if pslverr:
            self.error(f"context {ctx}: TAIL write of {context.tail} refused")

    def room(self, ctx):
        """Entries a doorbell may add. HEAD can move while the TAIL write is on its way,
        so only an empty ring, which has no job to end, is filled to the last entry."""
        context = self.contexts[ctx]
        if not context.pending():
            return context.size
        return context.size - 1 - context.pending()

    def hold(self, address, holds):
        if self.rng.random() < AIM_SHARE:
            hold = Hold(address, address + d.DESC_BYTES, count=1)
            holds.append(hold)
            self.holds[address] = hold

    def aim(self, ctx, address, lead):
        """Releases a held response and asks for a clear around the fault it brings."""
        hold = self.holds.pop(address, None)
        if hold is None:
            return False
        release = self.cycle + self.rng.randint(*AIM_DELAY)
        hold.release(release)
        self.aims.append((ctx, release + lead))
        return True

    def forget(self, record):
        for block in blocks_of(record.reads):
            self.read_errors.pop(block, None)
        for block in blocks_of(record.writes):
            self.write_errors.pop(block, None)
        self.fetch_errors.pop(record.address, None)
        self.status_errors.pop(record.address, None)
        hold = self.holds.pop(record.address, None)
        if hold is not None:
            hold.count = 0
            hold.release(self.cycle)

    # Registers
    async def apb_write(self, address, data):
        """One APB write, its PSLVERR and the edge at which its PREADY was sampled."""
        await self.env.apb.write(address, data, strb=0xF)
        complete = self.cycle
        pslverr = self.env._apb_response()[0]
        return pslverr, complete

    async def apb_read(self, address):
        await self.env.apb.read(address)
        complete = self.cycle
        pslverr, data = self.env._apb_response()
        if pslverr:
            self.error(f"APB read 0x{address:04x} answered with PSLVERR")
        return data, complete

    async def read_status(self, ctx):
        """STATUS of a context, with the rule that a cause never shows without FAULTED."""
        value, cycle = await self.apb_read(b.ctx_reg(ctx, b.CTX_STATUS))
        cause = (value >> 8) & 0xFF
        if bool(cause) != bool(value & STATUS_FAULTED):
            self.error(f"context {ctx}: STATUS 0x{value:04x} at cycle {cycle}, fault cause "
                       f"and FAULTED disagree")
        if value & ~0xFF07:
            self.error(f"context {ctx}: STATUS 0x{value:08x} has reserved bits set")
        return value, cycle

    async def read_tail(self, ctx):
        context = self.contexts[ctx]
        value, cycle = await self.apb_read(b.ctx_reg(ctx, b.CTX_TAIL))
        if value != context.tail:
            self.error(f"context {ctx}: TAIL reads {value} at cycle {cycle}, the TAIL in "
                       f"effect is {context.tail}")

    async def read_fault_addr(self, ctx):
        low, _ = await self.apb_read(b.ctx_reg(ctx, b.CTX_FAULT_ADDR_LO))
        high, _ = await self.apb_read(b.ctx_reg(ctx, b.CTX_FAULT_ADDR_HI))
        return low | high << 32

    # Status words
    def on_status_data(self, address):
        """A status word has reached the memory, so a fault may follow at its B."""
        context = self.contexts.get((address - RING_BASE) >> 16)
        record = context.jobs.get(context.head) if context is not None else None
        if record is not None and record.intent in ("read", "late_read", "write", "status"):
            if not self.aim(context.number, address, 1):
                self.near_fault.append(context.number)
        hold = self.holds.pop(address, None)
        if hold is not None:
            hold.release(self.cycle)
        if record is not None and self.rng.random() < KILL_AT_STATUS_SHARE:
            self.kill_aims.append(context.number)

    def on_status(self, address, response):
        ctx = (address - RING_BASE) >> 16
        context = self.contexts.get(ctx)
        if context is None or not address >= RING_BASE:
            self.error(f"status write to 0x{address:x} of no ring")
            return
        record = context.jobs.get(context.head)
        if record is None or record.address != address:
            self.error(f"context {ctx}: status written to entry 0x{address:x} while HEAD is "
                       f"{context.head} with {context.pending()} pending")
            return
        now = self.cycle
        label = (f"context {ctx} entry {record.index} {d.OPCODE_NAMES[record.descriptor.opcode]} "
                 f"({record.intent})")
        own = {"read": (d.CODE_FAULT, d.CAUSE_READ), "late_read": (d.CODE_FAULT, d.CAUSE_READ),
               "write": (d.CODE_FAULT, d.CAUSE_WRITE)}.get(record.intent,
                                                         (d.CODE_DONE, d.CAUSE_NONE))
        killed = (d.CODE_KILLED, d.CAUSE_KILL)
        allowed = {own}
        ended = False
        status_aw = self.index.latest(self.index.writes, address, now)
        if (context.killing and status_aw is not None
                and status_aw["presented"] < context.kill_cycle):
            # The job had ended and its status write was on its way before the kill
            ended = True
        elif context.killing:
            # A kill that meets the job's own end may leave the job's own status word
            # (Faults and kill). A data B at or after the kill's arrival shows the job had
            # not ended, so then only killed is right.
            late_b = [entry for entry in self.index.writes_of(record.writes)
                      if entry["b"] is not None
                      and entry["b"] >= context.kill_cycle + KILL_REQUEST_CYCLES]
            allowed = {killed} if late_b else {killed, own}
        outcome = None
        if response == RESP_OKAY:
            word = self.env.memory.read_u64(address + d.STATUS_OFFSET)
            status = d.decode_status(word)
            outcome = (status["code"], status["cause"])
            if outcome not in allowed:
                self.error(f"{label}: status {status}, allowed {sorted(allowed)}")
            if status["epoch"] != 1 or status["reserved"]:
                self.error(f"{label}: status {status}, epoch 1 and zero high word expected")
        elif record.intent != "status":
            self.error(f"{label}: status write answered with error {response} unasked")
        self.check_drained(record, label, address, outcome)
        if outcome == (d.CODE_DONE, d.CAUSE_NONE) or (outcome is None and not context.killing):
            self.check_result(record, label)

        context.head = (context.head + 1) & 0xFFFF
        del context.jobs[record.index]
        self.forget(record)
        self.pending_statuses.append((ctx, address, now))
        if outcome is None:
            self.stats["status_error"] += 1
            # A failed status write of a killed job records no fault and sets no FAULT bit
            if not context.killing or ended or allowed != {killed}:
                self.pending_faults.append(Fault(ctx, (d.CAUSE_STATUS, address), "status",
                                                 address, now,
                                                 certain=not context.killing or ended))
            self.near_fault.append(ctx)
        elif outcome[0] == d.CODE_DONE:
            self.stats["done"] += 1
            context.completions = (context.completions + 1) & 0xFFFFFFFF
            context.irq_must |= b.IRQ_DONE
        elif outcome[0] == d.CODE_FAULT:
            self.stats["fault"] += 1
            self.pending_faults.append(Fault(ctx, (outcome[1], record.block), "status", address,
                                             now))
        else:
            self.stats["killed"] += 1
        if context.killing:
            context.kill_status = (outcome, now)
            if outcome != killed:
                self.stats["raced_kills"] += 1

    def check_result(self, record, label):
        for address, limbs in record.expected:
            seen = self.env.memory.read_limbs(address, LOG_N, len(limbs))
            if not np.array_equal(seen, limbs):
                wrong = int(np.sum(seen != limbs))
                self.error(f"{label}: {wrong} coefficients of the destination differ from "
                           f"the model")

    def check_drained(self, record, label, address, outcome):
        """The status AW after the B of every write of the job and, for a job that did not
        complete, after the last beat of every read of its operands."""
        status = self.index.latest(self.index.writes, address, self.cycle)
        if status is None:
            self.error(f"{label}: status write not seen by the order monitor")
            return
        presented = status["presented"]
        for entry in self.index.writes_of(record.writes):
            if entry["presented"] >= presented:
                self.error(f"{label}: AW 0x{entry['range'][0]:x} at cycle "
                           f"{entry['presented']}, after the status AW at cycle {presented}")
            elif entry["b"] is None or entry["b"] >= presented:
                self.error(f"{label}: write 0x{entry['range'][0]:x} had its B at cycle "
                           f"{entry['b']}, after the status AW at cycle {presented}")
        if outcome == (d.CODE_DONE, d.CAUSE_NONE):
            return
        late = []
        for entry in self.index.reads_of(record.reads):
            if entry["presented"] >= presented:
                late.append(f"AR 0x{entry['range'][0]:x} at cycle {entry['presented']}")
            elif entry["last"] is None or entry["last"] >= presented:
                late.append(f"read 0x{entry['range'][0]:x} (AR at cycle {entry['presented']}) "
                            f"with its last beat at cycle {entry['last']}")
        for message in late[:3]:
            self.error(f"{label}: {message}, status AW at cycle {presented}")

    # Fault state
    def slack(self, ctx, cycle):
        others = sum(1 for when, owner in self.event_cycles
                     if owner != ctx and abs(when - cycle) <= 2)
        return SHARED_CYCLE_SLACK + others if others else 0

    def resolve(self):
        """Gives each status B and failed fetch its cycle once the monitor has seen it."""
        still = []
        for ctx, address, since in self.pending_statuses:
            entry = self.index.latest(self.index.writes, address, since)
            if entry is None or entry["b"] is None:
                still.append((ctx, address, since))
            else:
                self.event_cycles.append((entry["b"], ctx))
        self.pending_statuses = still
        waiting = []
        for fault in self.pending_faults:
            edge = self.fault_edge(fault)
            if edge is None:
                waiting.append(fault)
                continue
            self.contexts[fault.ctx].events.append((edge, 1, "fault", fault))
        self.pending_faults = waiting
        cutoff = self.cycle - 20000
        self.event_cycles = [event for event in self.event_cycles if event[0] > cutoff]

    def fault_edge(self, fault):
        if fault.kind == "status":
            entry = self.index.latest(self.index.writes, fault.key, fault.since)
            if entry is None or entry["b"] is None:
                return None
            return entry["b"] + 1
        entry = self.index.latest(self.index.reads, fault.key, fault.since)
        if entry is None or entry["last"] is None:
            return None
        # Fetches answered out of request order are recorded in request order
        accepted = entry["accepted"]
        last = entry["last"]
        for other in self.index.order.ar_log[-400:]:
            if other is entry or other["range"][1] - other["range"][0] != d.DESC_BYTES:
                continue
            if other["accepted"] is not None and other["accepted"] < accepted:
                if other["last"] is None:
                    return None
                last = max(last, other["last"])
        self.event_cycles.append((entry["last"], fault.ctx))
        return last + 2

    def settled_until(self):
        limit = self.cycle - SETTLE_LAG
        for fault in self.pending_faults:
            limit = min(limit, fault.since)
        for _, _, since in self.pending_statuses:
            limit = min(limit, since)
        return limit

    def settle(self):
        self.resolve()
        limit = self.settled_until()
        for context in self.contexts.values():
            ready = sorted([event for event in context.events if event[0] <= limit],
                           key=lambda event: (event[0], event[1]))
            context.events = [event for event in context.events if event[0] > limit]
            for cycle, _, kind, data in ready:
                self.apply(context, cycle, kind, data)
        checks = []
        for check in self.checks:
            if check[0] <= limit:
                self.check_not_faulted(*check)
            else:
                checks.append(check)
        self.checks = checks

    def apply(self, context, cycle, kind, data):
        if kind == "clear":
            context.last_clear = cycle
            last = context.last_fault
            if last is not None and cycle - last[0] <= 5:
                self.stats["clears_after_edge"] += 1
            if last is not None and last[0] < cycle <= last[0] + last[1]:
                context.faulted = None
                self.stats["clears_undecided"] += 1
            else:
                context.faulted = False
                context.records = set()
        elif kind == "fault":
            fault = data
            band = self.slack(context.number, cycle)
            if context.last_clear is not None and cycle - 3 <= context.last_clear <= cycle:
                self.stats["clears_before_edge"] += 1
            if fault.kind == "fetch":
                # A fetch picked before a fault or kill may be answered and dropped
                state = context.state_at(fault.since)[1]
                recent = context.last_fault is not None and context.last_fault[0] >= fault.since - 4
                killed = any(start - 4 <= cycle and fault.since <= end + 4
                             for start, end in context.kill_windows)
                fault.certain = state is False and not recent and not killed
                if fault.certain:
                    self.stats["fetch_fault"] += 1
            close = context.last_fault is not None and cycle - context.last_fault[0] <= 4 + band
            if fault.certain:
                if context.faulted is False or not close:
                    context.records = set()
                context.faulted = True
                context.irq_must |= b.IRQ_FAULT
            else:
                if context.faulted is False:
                    context.faulted = None
                context.irq_may |= b.IRQ_FAULT
            context.records.add(fault.record)
            context.last_fault = (cycle, band)
        elif kind == "kill_end":
            context.faulted = False
            context.records = set()
            context.last_fault = None
        context.history.append((cycle, context.faulted))

    def check_not_faulted(self, cycle, ctx, label):
        """A job of a context must not begin while the context is known to be faulted."""
        context = self.contexts[ctx]
        since, state = context.state_at(cycle)
        if state is True and since < cycle - 8:
            self.error(f"{label}: began at cycle {cycle} while the context was faulted from "
                       f"cycle {since}")

    async def clear_fault(self, ctx):
        pslverr, complete = await self.apb_write(b.ctx_reg(ctx, b.CTX_CTRL),
                                                 b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        if pslverr:
            self.error(f"context {ctx}: CTRL write refused")
        self.contexts[ctx].events.append((complete, 0, "clear", None))
        self.stats["clears"] += 1
        return complete

    async def look(self, ctx):
        """Reads STATUS and the fault record and compares them with what may be true."""
        context = self.contexts[ctx]
        value, cycle = await self.read_status(ctx)
        address = await self.read_fault_addr(ctx)
        await ClockCycles(self.dut.clk_i, SETTLE_LAG + 8)
        self.settle()
        if self.settled_until() < cycle + 4 or context.events and context.events[0][0] <= cycle + 4:
            return value
        # Events within a few cycles of the read, or a kill in flight, leave it open
        if context.killing or any(cycle - 4 < change <= cycle + 4 for change, _ in context.history):
            return value
        later = any(change > cycle for change, _ in context.history)
        _, state = context.state_at(cycle)
        faulted = bool(value & STATUS_FAULTED)
        self.stats["looks"] += 1
        if state is None:
            if not later:
                context.faulted = faulted
                if not faulted:
                    context.records = set()
                context.history.append((cycle, faulted))
            return value
        if faulted != state:
            self.error(f"context {ctx}: STATUS 0x{value:04x} at cycle {cycle}, FAULTED "
                       f"expected {int(state)} (fault records {sorted(context.records)})")
            if not later:
                context.faulted = faulted
                context.history.append((cycle, faulted))
        elif faulted and not later and ((value >> 8) & 0xFF, address) not in context.records:
            self.error(f"context {ctx}: fault cause 0x{(value >> 8) & 0xFF:02x} address "
                       f"0x{address:x}, expected one of {sorted(context.records)}")
        return value

    # Kill
    def requests_of(self, record, after=None):
        reads = [entry for entry in self.index.reads_of(record.reads)]
        writes = [entry for entry in self.index.writes_of(record.writes)]
        found = reads + writes
        if after is not None:
            found = [entry for entry in found if entry["presented"] > after]
        return found

    async def kill(self, ctx):
        context = self.contexts[ctx]
        record = context.jobs.get(context.head) if context.pending() else None
        pslverr, kill = await self.apb_write(b.ctx_reg(ctx, b.CTX_CTRL),
                                             b.CTRL_ENABLE | b.CTRL_KILL)
        if pslverr:
            self.error(f"context {ctx}: KILL write refused")
        self.stats["kills"] += 1
        context.killing = True
        context.kill_cycle = kill
        context.kill_status = None
        # A status whose B the memory sent during the write has already been taken
        ended = record is not None and context.jobs.get(record.index) is not record
        started = record is not None and not ended and any(
            entry["presented"] <= kill for entry in self.requests_of(record))
        label = f"context {ctx} killed at cycle {kill}"
        doorbell = None
        while True:
            value, cycle = await self.read_status(ctx)
            if not value & STATUS_KILLING:
                break
            if cycle - kill > KILL_CYCLES:
                raise AssertionError(f"context {ctx}: kill from cycle {kill} still running at "
                                     f"cycle {cycle}")
            await ClockCycles(self.dut.clk_i, self.rng.randint(4, 40))
            if doorbell is None and self.rng.random() < 0.15:
                doorbell = await self.doorbell_in_kill(ctx, label)
            elif self.rng.random() < 0.05:
                # CLEAR_FAULT without ENABLE, which the end of the kill leaves clear anyway
                pslverr, _ = await self.apb_write(b.ctx_reg(ctx, b.CTX_CTRL),
                                                  b.CTRL_CLEAR_FAULT)
                if pslverr:
                    self.error(f"{label}: CTRL write during the kill refused")
        await ClockCycles(self.dut.clk_i, 4)
        if started and context.kill_status is None:
            status = self.index.latest(self.index.writes, record.address, self.cycle)
            shown = "none" if status is None else \
                f"AW at cycle {status['presented']}, B at cycle {status['b']}"
            first = min(entry["presented"] for entry in self.requests_of(record))
            self.error(f"{label}: its job (entry {record.index}, first request at cycle "
                       f"{first}) had begun and wrote no status word before KILLING fell at "
                       f"cycle {cycle}, status write of the entry {shown}")
        if context.kill_status is None:
            self.stats["idle_kills"] += 1
        # No new request of the job after the kill reached it
        for entry in [record] if record is not None else []:
            for late in self.requests_of(entry, kill + KILL_REQUEST_CYCLES)[:3]:
                self.error(f"{label}: request 0x{late['range'][0]:x} of the killed job "
                           f"presented at cycle {late['presented']}")
        # A doorbell that came in after KILLING fell faults the context afresh
        accepted = doorbell is not None and doorbell[0] == 0
        faulted = d.CAUSE_DOORBELL << 8 | STATUS_FAULTED if accepted else 0
        for offset, name, want in ((b.CTX_HEAD, "HEAD", 0), (b.CTX_TAIL, "TAIL", 0),
                                   (b.CTX_CTRL, "CTRL", 0), (b.CTX_STATUS, "STATUS", faulted),
                                   (b.CTX_FAULT_ADDR_LO, "FAULT_ADDR_LO", 0),
                                   (b.CTX_FAULT_ADDR_HI, "FAULT_ADDR_HI", 0)):
            value, _ = await self.apb_read(b.ctx_reg(ctx, offset))
            if value != want:
                self.error(f"{label}: {name} reads 0x{value:x} after the kill, 0x{want:x} "
                           f"expected")
        for index, pending in list(context.jobs.items()):
            self.forget(pending)
        context.jobs = {}
        context.head = context.tail = 0
        context.killing = False
        context.kill_windows.append((kill, cycle))
        context.irq_must |= b.IRQ_KILLED
        if accepted:
            self.stats["doorbells_after_kill"] += 1
            complete = doorbell[1]
            cycle = min(cycle, complete - 1)
            context.events.append((complete + 2, 1, "fault",
                              Fault(ctx, (d.CAUSE_DOORBELL, 0), "doorbell", 0, complete)))
        context.events.append((cycle, 2, "kill_end", None))
        self.event_cycles.append((cycle, ctx))
        pslverr, _ = await self.apb_write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
        if pslverr:
            self.error(f"{label}: CTRL.ENABLE write refused")

    async def doorbell_in_kill(self, ctx, label):
        """A TAIL write past the ring while the kill runs: refused, or a DOORBELL fault
        once KILLING has fallen, and TAIL must agree with the answer."""
        context = self.contexts[ctx]
        value = (context.tail + context.size + 1 + self.rng.randint(0, 3)) & 0xFFFF
        pslverr, complete = await self.apb_write(b.ctx_reg(ctx, b.CTX_TAIL), value)
        self.stats["doorbells_in_kill"] += 1
        seen, _ = await self.apb_read(b.ctx_reg(ctx, b.CTX_TAIL))
        if seen == value:
            self.error(f"{label}: TAIL reads {seen}, a value past the ring written during the "
                       f"kill (PSLVERR {pslverr})")
        return pslverr, complete

    # Doorbell past the ring
    async def overflow(self, ctx):
        context = self.contexts[ctx]
        value = (context.tail + context.size + 1 + self.rng.randint(0, 3)) & 0xFFFF
        pslverr, complete = await self.apb_write(b.ctx_reg(ctx, b.CTX_TAIL), value)
        if pslverr:
            self.error(f"context {ctx}: TAIL write of {value} past the ring answered PSLVERR")
        context.events.append((complete + 2, 1, "fault",
                          Fault(ctx, (d.CAUSE_DOORBELL, 0), "doorbell", 0, complete)))
        self.event_cycles.append((complete + 1, ctx))
        self.stats["doorbell_fault"] += 1
        self.near_fault.append(ctx)
        await self.read_tail(ctx)
        value, _ = await self.read_status(ctx)
        if not value & STATUS_FAULTED:
            self.error(f"context {ctx}: STATUS 0x{value:04x} after a TAIL write past the ring")

    # Memory stalls
    async def stall(self, channel, cycles):
        port = self.rng.choice(self.env.ports)
        port.set_pause(channel, itertools.repeat(True))
        await ClockCycles(self.dut.clk_i, cycles)
        port.set_pause(channel, None)

    # Rounds
    def watch_starts(self):
        """Queues the check that each job that has begun did not begin while faulted."""
        for context in self.contexts.values():
            record = context.jobs.get(context.head)
            if record is None or record.started:
                continue
            requests = self.requests_of(record)
            if requests:
                record.started = True
                first = min(entry["presented"] for entry in requests)
                label = f"context {context.number} entry {record.index}"
                self.checks.append((first, context.number, label))

    async def aimed_clear(self, ctx, edge):
        target = edge + self.rng.randint(*AIM_OFFSETS)
        start = target - self.apb_lag
        if start < self.cycle + 3:
            await self.clear_fault(ctx)
            return
        complete, pslverr = await self.env.write_at(b.ctx_reg(ctx, b.CTX_CTRL),
                                                    b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT, start)
        self.apb_lag = complete - start
        if pslverr:
            self.error(f"context {ctx}: CTRL write refused")
        self.contexts[ctx].events.append((complete, 0, "clear", None))
        self.stats["clears"] += 1
        self.stats["clears_aimed"] += 1
        await self.look(ctx)

    async def idle(self, cycles):
        """Waits, but wakes early for a clear to aim."""
        end = self.cycle + cycles
        while self.cycle < end and not self.aims and not self.kill_aims:
            await ClockCycles(self.dut.clk_i, min(8, end - self.cycle))

    async def act(self):
        rng = self.rng
        numbers = list(self.contexts)
        if self.aims:
            ctx, edge = self.aims.pop(0)
            await self.aimed_clear(ctx, edge)
            return
        if self.kill_aims:
            self.stats["kills_at_status"] += 1
            await self.kill(self.kill_aims.pop(0))
            return
        if self.near_fault and rng.random() < 0.7:
            ctx = self.near_fault.pop(0)
            await self.idle(rng.randint(1, 60))
            await self.clear_fault(ctx)
            self.stats["clears_near"] += 1
            return
        choice = rng.choices(("wait", "kill", "overflow", "look", "tail", "pf", "stall",
                              "queue"), (40, 8, 3, 10, 4, 2, 3, 10))[0]
        if choice == "wait":
            await self.idle(rng.randint(10, 400))
        elif choice == "kill":
            # Mostly a context whose job is reading or writing, sometimes any
            busy = [ctx for ctx in numbers if self.contexts[ctx].pending()
                    and self.requests_of(self.contexts[ctx].jobs[self.contexts[ctx].head])]
            ctx = rng.choice(busy) if busy and rng.random() < 0.8 else rng.choice(numbers)
            if rng.random() < 0.3:
                # Into an ARREADY stall, so reads of the job wait at the port
                self.stats["stalls"] += 1
                cocotb.start_soon(self.stall("ar", rng.randint(100, 300)))
                await self.idle(rng.randint(20, 80))
            await self.kill(ctx)
        elif choice == "overflow":
            await self.overflow(rng.choice(numbers))
        elif choice == "look":
            await self.look(rng.choice(numbers))
        elif choice == "tail":
            await self.read_tail(rng.choice(numbers))
        elif choice == "pf":
            self.stats["pf_mode"] += 1
            await self.env.write(b.REG_PF_MODE, rng.randint(0, 2))
        elif choice == "stall":
            self.stats["stalls"] += 1
            cocotb.start_soon(self.stall(rng.choice(("ar", "aw", "w")), rng.randint(50, 300)))
        else:
            ctx = rng.choice(numbers)
            room = self.room(ctx)
            if room > 0:
                await self.queue(ctx, rng.randint(1, room))

    async def drain(self, label):
        """Clears faults until every context has run its ring dry."""
        start = self.cycle
        progress = {}
        while True:
            self.settle()
            self.watch_starts()
            busy = [context for context in self.contexts.values() if context.pending()]
            if not busy and not self.pending_faults and not self.pending_statuses:
                break
            if self.cycle - start > ROUND_CYCLES:
                stuck = [context.number for context in busy]
                raise AssertionError(f"{label}: contexts {stuck} not idle "
                                     f"within {ROUND_CYCLES} cycles")
            for context in busy:
                mark = progress.get(context.number)
                if mark is None or mark[0] != context.head:
                    progress[context.number] = (context.head, self.cycle)
                    continue
                if context.faulted is not False or self.cycle - mark[1] > 3000:
                    value = await self.look(context.number)
                    if value & STATUS_FAULTED:
                        await self.clear_fault(context.number)
                    progress[context.number] = (context.head, self.cycle)
            while self.aims:
                await self.aimed_clear(*self.aims.pop(0))
            if self.kill_aims:
                self.stats["kills_at_status"] += 1
                await self.kill(self.kill_aims.pop(0))
            await self.idle(64)

    async def check_quiet(self, label):
        """Every register of every context against the scoreboard, then a fresh start."""
        await ClockCycles(self.dut.clk_i, SETTLE_LAG + 16)
        self.settle()
        for ctx, context in self.contexts.items():
            value = await self.look(ctx)
            expected = {b.CTX_HEAD: context.head, b.CTX_TAIL: context.tail,
                        b.CTX_CTRL: b.CTRL_ENABLE,
                        b.CTX_COMPLETIONS: context.completions}
            for offset, want in expected.items():
                seen, _ = await self.apb_read(b.ctx_reg(ctx, offset))
                if seen != want:
                    self.error(f"{label}: context {ctx} register 0x{offset:02x} reads "
                               f"0x{seen:x}, expected 0x{want:x}")
            if value & STATUS_BUSY:
                self.error(f"{label}: context {ctx} BUSY with nothing pending")
            irq, _ = await self.apb_read(b.ctx_reg(ctx, b.CTX_IRQ_STATUS))
            allowed = context.irq_must | context.irq_may
            if irq & context.irq_must != context.irq_must or irq & ~allowed:
                self.error(f"{label}: context {ctx} IRQ_STATUS 0x{irq:x}, must hold "
                           f"0x{context.irq_must:x} and may hold 0x{context.irq_may:x}")
            line = (int(self.dut.ctx_irq_o.value) >> ctx) & 1
            if line != int(bool(irq)):
                self.error(f"{label}: context {ctx} ctx_irq_o {line} with IRQ_STATUS 0x{irq:x}")
            await self.apb_write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), 0x7)
            context.irq_must = context.irq_may = 0
            if value & STATUS_FAULTED and self.rng.random() < 0.7:
                await self.clear_fault(ctx)

    async def run(self, rounds):
        await self.start()
        for number in range(rounds):
            label = f"round {number}"
            for ctx, context in self.contexts.items():
                room = self.room(ctx)
                if room > 0 and self.rng.random() < 0.85:
                    await self.queue(ctx, self.rng.randint(1, room))
            if self.rng.random() < 0.5:
                await self.env.write(b.REG_PF_MODE, self.rng.randint(0, 2))
            for _ in range(self.rng.randint(6, 30)):
                await self.act()
                self.settle()
                self.watch_starts()
                if self.env.errors:
                    raise AssertionError(f"{label}: {self.env.errors[0]}")
            await self.drain(label)
            await self.check_quiet(label)
            if self.env.errors:
                raise AssertionError(f"{label}: {self.env.errors[0]}")
        summary = " ".join(f"{name}={count}" for name, count in self.stats.items())
        print(f"STRESS build={self.env.build.name} seed={self.seed} rounds={rounds} "
              f"contexts={len(self.contexts)} cycles={self.cycle} {summary}")
        assert not self.env.errors, f"{len(self.env.errors)} errors, first: {self.env.errors[0]}"


# Rounds per seed, about half a minute of simulation on the small build and one on the
# full build when the machine is not loaded
ROUNDS = {"small": 4, "full": 6}


def rounds(build):
    return int(os.environ.get("AGT_STRESS_ROUNDS") or ROUNDS[build])


def make_test(seed):
    async def test(dut):
        chosen = int(os.environ.get("AGT_STRESS_SEED", seed))
        bench = Bench(dut, chosen)
        await bench.run(rounds(bench.env.build.name))
    test.__name__ = f"stress_{seed}"
    test.__qualname__ = test.__name__
    test.__doc__ = f"Random kills, faults, clears and doorbells, seed {seed}"
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")(test)


for _seed in range(1, 41):
    globals()[f"stress_{_seed}"] = make_test(_seed)
