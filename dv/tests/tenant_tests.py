"""Top-level tests of tenants under load: reconfiguration, waiting jobs, overlap and faults."""

import bisect
import copy
import json
import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.block import operand_ranges
from agt_model.host import (bconv_limbs, bconv_table, galois_rotation, keyswitch_descriptor,
                            keyswitch_placements, make_params, random_limbs, rescale_table,
                            slot_writes)
from agt_model.keys import SwitchingCase
from agt_model.memory import BLOCK_BYTES, limb_bytes

LONG = os.environ.get("AGT_TENANTS") == "1"
RESULTS = Path(os.environ.get("AGT_RESULTS_DIR", "."))
RING_BASE = 0x0000_2345_0000_0000
DATA_BASE = 0x0000_6789_0000_0000
REGION = 1 << 26
LATENCY = 200
RING_LOG2 = 4
QUEUE_DEPTH = 3
GLOBAL_IRQ_ECC_UNCORRECTABLE = 1 << 2
# Cycles from the edge that completes the CTRL.KILL write to the killed job's last
# new request (Interface specification, section Faults and kill)
KILL_REQUEST_STOP = 4

# Watchdog in simulated time, 2.5 ns per cycle
WATCHDOG_US = 40000 if LONG else 4000

# Targets of the requirements
LOSS_TARGET = 0.05

# Slot of the KEYSWITCH load, above those of the other loads and the tests' own
KEYSWITCH_SLOT = 10
OVERLAP_TARGET = 0.90

_params = {}


def params(build, log_n, limbs, skip=0):
    key = (build.name, log_n, limbs, skip)
    if key not in _params:
        _params[key] = make_params(build, log_n, limbs, skip=skip)
    return _params[key]


def ring_base(ctx):
    return RING_BASE + 0x1_0000 * ctx


def region(index):
    return DATA_BASE + REGION * index


def ntt_job(opcode, limbs, source, destination):
    return d.Descriptor(opcode=opcode, limbs=limbs, addr=[source, 0, destination, 0, 0, 0])


# The load mix, one cycle of jobs per context chained through their destinations.
# Each job reads the result of the one before it, so the domain follows the chain.
MIX = (d.OP_NTT, d.OP_MUL, d.OP_AUTOMORPHISM, d.OP_INTT, d.OP_ADD, d.OP_MAC, d.OP_RESCALE)
TRANSFORMS = (d.OP_NTT, d.OP_INTT)
BUFFER = 1 << 22
COEFFICIENTS_PER_BLOCK = BLOCK_BYTES * 8 / 36
BEATS_PER_BLOCK = 16


def block_cost(build, opcode, log_n, limbs):
    """Cycles of one result block at the peak of its bottleneck, butterflies or AXI ports.

    A transform block takes (log2 N)/2 butterflies per coefficient over B butterflies,
    every other opcode is bounded by the blocks it moves per result block.
    """
    moved = {d.OP_NTT: 2, d.OP_INTT: 2, d.OP_ADD: 3, d.OP_SUB: 3, d.OP_MUL: 3, d.OP_MAC: 4,
             d.OP_AUTOMORPHISM: 2}.get(opcode)
    if opcode == d.OP_RESCALE:
        # l source limbs and the table limb read, l - 1 limbs written
        moved = (2 * limbs) / (limbs - 1)
    port_cycles = moved * BEATS_PER_BLOCK / build.axi_ports
    if opcode in TRANSFORMS:
        return max(port_cycles, COEFFICIENTS_PER_BLOCK * log_n / (2 * build.butterflies))
    return port_cycles


# KEYSWITCH load, (log N, Q, K, alpha, l): two digits of l = Q = 3 limbs
KEYSWITCH_SHAPE = (12, 3, 2, 2, 3)


def keyswitch_cost(build, job, shape):
    """Cycles of one result block of a KEYSWITCH at the peak of the AXI ports.

    The job moves its reads, its two destinations and its workspace, written and read
    again, and the moves are shared out over the destination blocks.
    """
    ranges = operand_ranges(job, shape)
    moved = sum(length for _, length in ranges["read"] + ranges["write"])
    moved += 2 * sum(length for _, length in ranges["work"])
    written = sum(length for _, length in ranges["write"])
    return moved / written * BEATS_PER_BLOCK / build.axi_ports


def commit_bound(log_n):
    return (1 << log_n) // 32 + 200


def save(name, figures):
    (RESULTS / f"tenant_{name}.json").write_text(json.dumps(figures))


class Tenants:
    """Contexts that keep their rings full, and the clocks and counters to measure them."""

    def __init__(self, env):
        self.env = env
        self.build = env.build
        self.rng = np.random.default_rng(env.seed)
        self.loads = []
        self.running = False
        self.feeders = []
        self.output = []
        self.reads = []
        self.read_sizes = []
        self.irq_rises = []
        self.responses = []
        self.plan = {}
        self.load_starts = []
        memory_write = env.memory.write
        read_response = env.read_response

        # Result blocks and reads, by cycle and address
        def logged_write(address, data):
            if len(data) >= BLOCK_BYTES:
                self.output.append((env.cycle, address))
            memory_write(address, data)

        def logged_read(address, size):
            self.reads.append((env.cycle, address))
            self.read_sizes.append((env.cycle, size))
            return read_response(address, size)

        env.memory.write = logged_write
        env.read_response = logged_read

        # B responses with the range of their write, as the memory sends them
        for port in env.ports:
            self._log_responses(port)

        # Faults the model cannot foresee are planned per context and ring entry
        dispatch = env.model.dispatch

        def planned_dispatch():
            dispatch()
            for ctx, context in enumerate(env.model.contexts):
                job = context.job
                if job is None or job.cause or (ctx, job.entry) not in self.plan:
                    continue
                job.cause, job.fault_addr = self.plan.pop((ctx, job.entry))
                env.model.ignore += env.model.destination_ranges(job)

        env.model.dispatch = planned_dispatch

        # Ends with their opcode and the read ranges of their job, for job timing
        self.jobs = []
        job_end = env.model.job_end

        def logged_end(ctx, write_error=False):
            job = env.model.contexts[ctx].job
            ranges = operand_ranges(job.descriptor, job.params)
            written = sum(length for _, length in ranges["write"]) // BLOCK_BYTES
            work = written * self.block_work(ranges["write"][0][0]) if ranges["write"] else 0
            self.jobs.append({"ctx": ctx, "opcode": job.descriptor.opcode,
                              "ranges": ranges["read"], "end": env.cycle, "work": work})
            return job_end(ctx, write_error)

        env.model.job_end = logged_end
        cocotb.start_soon(self._watch_irq())

    def _log_responses(self, port):
        send = port.b.send_nowait

        def logged_send(response):
            entry = next(item for item in port.pending_b if item["id"] == int(response.bid))
            self.responses.append((self.env.cycle, entry["range"][0], entry["range"][1]))
            send(response)

        port.b.send_nowait = logged_send

    def last_response(self, start, end, after):
        """Cycle of the last B response of a write inside [start, end) sent at or after a cycle."""
        cycles = [cycle for cycle, low, high in self.responses
                  if cycle >= after and start <= low and high <= end]
        return max(cycles, default=None)

    async def _watch_irq(self):
        while True:
            await RisingEdge(self.env.dut.global_irq_o)
            self.irq_rises.append(self.env.cycle)

    # Load contexts
    async def add_load(self, ctx, slot, log_n, limbs, index, mixed=False):
        """A context bound to its own slot, chaining jobs over buffers of its own.

        Transform loads alternate NTT and INTT over three buffers. Mixed loads run the
        cycle MIX, each opcode into its own destination buffer, so a result block's
        address gives its opcode. RESCALE drops one limb of limbs + 1, so the slot has
        one Q limb more and every buffer holds limbs + 1 limbs of valid residues.
        """
        env = self.env
        stored = limbs + 1 if mixed else limbs
        load = params(self.build, log_n, stored, skip=index)
        await env.program_slot(slot, load)
        await env.wait_commit(slot, 4000)
        base = 4 * len(self.loads) + 100
        entry = {"ctx": ctx, "log_n": log_n, "limbs": limbs, "base": base, "step": 0,
                 "mixed": mixed}
        if mixed:
            env.place_limbs(region(base), random_limbs(self.rng, load, stored))
            env.place_limbs(self.operand(entry), random_limbs(self.rng, load, stored))
            env.place_limbs(self.table(entry), rescale_table(load, stored))
            for opcode in MIX:
                env.place_limbs(self.destination(entry, opcode),
                                random_limbs(self.rng, load, stored))
        else:
            env.place_limbs(region(base), random_limbs(self.rng, load, limbs))
        await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=slot)
        self.loads.append(entry)
        return entry

    async def add_keyswitch_load(self, ctx, slot, index):
        """A context that runs KEYSWITCH in place, each job switching the last result.

        ADDR2 equals ADDR0, so the first destination is the next job's source. The
        table, key and workspace sit in the load's first region and the destinations in
        the next, so only destination blocks count as results.
        """
        env = self.env
        log_n, q_limbs, p_limbs, alpha, limbs = KEYSWITCH_SHAPE
        shape = make_params(self.build, log_n, q_limbs, p_limbs, skip=index)
        await env.program_slot(slot, shape)
        await env.wait_commit(slot, 4000)
        base = 4 * len(self.loads) + 100
        source = region(base + 1)
        addresses = [source, region(base), source, source + BUFFER, region(base) + BUFFER,
                     region(base) + 2 * BUFFER]
        case = SwitchingCase(shape, alpha, int(self.rng.integers(1 << 30)))
        for address, values in keyswitch_placements(shape, limbs, alpha, addresses,
                                                    random_limbs(self.rng, shape, limbs),
                                                    case.key):
            env.place_limbs(address, values)
        job = keyswitch_descriptor(limbs, alpha, addresses)
        entry = {"ctx": ctx, "log_n": log_n, "limbs": limbs, "base": base, "step": 0,
                 "mixed": False, "keyswitch": job,
                 "cost": keyswitch_cost(self.build, job, shape)}
        await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=slot)
        self.loads.append(entry)
        return entry

    # Buffers of a mixed load: source and operand in its first region, destinations
    # in the next two
    @staticmethod
    def operand(load):
        return region(load["base"]) + BUFFER

    @staticmethod
    def table(load):
        return region(load["base"]) + 2 * BUFFER

    @staticmethod
    def destination(load, opcode):
        return region(load["base"] + 1) + BUFFER * MIX.index(opcode)

    def _next_mixed_job(self, load):
        step = load["step"]
        load["step"] += 1
        limbs = load["limbs"]
        opcode = MIX[step % len(MIX)]
        if step == 0:
            source = region(load["base"])
        else:
            source = self.destination(load, MIX[(step - 1) % len(MIX)])
        destination = self.destination(load, opcode)
        addr = [source, self.operand(load), destination, 0, 0, 0]
        if opcode == d.OP_AUTOMORPHISM:
            return d.Descriptor(opcode=opcode, limbs=limbs, flags=d.FLAG_EVAL,
                                galois=galois_rotation(load["log_n"], 1 + step % 5),
                                addr=[source, 0, destination, 0, 0, 0])
        if opcode == d.OP_RESCALE:
            addr[1] = self.table(load)
            return d.Descriptor(opcode=opcode, limbs=limbs + 1, addr=addr)
        if opcode in TRANSFORMS:
            addr[1] = 0
        return d.Descriptor(opcode=opcode, limbs=limbs, addr=addr)

    def _next_load_job(self, load):
        if "keyswitch" in load:
            load["step"] += 1
            return copy.deepcopy(load["keyswitch"])
        if load["mixed"]:
            return self._next_mixed_job(load)
        base, step = load["base"], load["step"]
        load["step"] += 1
        if step == 0:
            return ntt_job(d.OP_NTT, load["limbs"], region(base), region(base + 1))
        if step % 2:
            return ntt_job(d.OP_INTT, load["limbs"], region(base + 1), region(base + 2))
        return ntt_job(d.OP_NTT, load["limbs"], region(base + 2), region(base + 1))

    async def _feed(self, load):
        env = self.env
        context = env.model.contexts[load["ctx"]]
        while self.running:
            pending = (context.tail - context.head) & 0xFFFF
            if pending < QUEUE_DEPTH:
                jobs = [self._next_load_job(load) for _ in range(QUEUE_DEPTH - pending)]
                await env.submit(load["ctx"], jobs)
            await ClockCycles(env.dut.clk_i, 64)

    def start_loads(self):
        self.running = True
        self.load_starts.append(self.env.cycle)
        self.feeders = [cocotb.start_soon(self._feed(load)) for load in self.loads]

    async def stop_loads(self, max_cycles):
        self.running = False
        for feeder in self.feeders:
            await feeder
        self.feeders = []
        await self.env.wait_idle(max_cycles)

    def block_work(self, address):
        """Cost of a result block of a load context, zero for other blocks."""
        for load in self.loads:
            if not region(load["base"] + 1) <= address < region(load["base"] + 3):
                continue
            if "keyswitch" in load:
                return load["cost"]
            if not load["mixed"]:
                return block_cost(self.build, d.OP_NTT, load["log_n"], load["limbs"])
            opcode = MIX[(address - region(load["base"] + 1)) // BUFFER]
            limbs = load["limbs"] + 1 if opcode == d.OP_RESCALE else load["limbs"]
            return block_cost(self.build, opcode, load["log_n"], limbs)
        return 0

    def breakdown(self, start, end):
        """Result blocks and work of each load context in [start, end), by opcode."""
        figures = []
        for load in self.loads:
            low, high = region(load["base"] + 1), region(load["base"] + 3)
            blocks = {}
            work = 0
            for cycle, address in self.output:
                if start <= cycle < end and low <= address < high:
                    opcode = MIX[(address - low) // BUFFER] if load["mixed"] else d.OP_NTT
                    name = d.OPCODE_NAMES[opcode] if load["mixed"] else "NTT/INTT"
                    if "keyswitch" in load:
                        name = "KEYSWITCH"
                    blocks[name] = blocks.get(name, 0) + 1
                    work += self.block_work(address)
            figures.append({"ctx": load["ctx"], "log_n": load["log_n"], "work": work,
                            "blocks": blocks})
        return figures

    def job_times(self, start, end):
        """Mean wait and run of the jobs of each context and opcode that ended in [start, end).

        A context runs one job at a time, so a job's wait runs from the end of the
        context's previous job to the job's first operand read, and its run from there
        to its status write.
        """
        reads = sorted(self.reads)
        cycles = [cycle for cycle, _ in reads]
        previous = {}
        table = {}
        for job in self.jobs:
            ctx, ended = job["ctx"], job["end"]
            before = previous.get(ctx)
            previous[ctx] = ended
            if before is None or not start <= ended < end:
                continue
            first = None
            for index in range(bisect.bisect_left(cycles, before), len(reads)):
                cycle, address = reads[index]
                if cycle > ended:
                    break
                if any(low <= address < low + length for low, length in job["ranges"]):
                    first = cycle
                    break
            if first is None:
                continue
            job["first"] = first
            key = f"{ctx}/{d.OPCODE_NAMES[job['opcode']]}"
            entry = table.setdefault(key, {"jobs": 0, "wait": 0, "run": 0})
            entry["jobs"] += 1
            entry["wait"] += first - before
            entry["run"] += ended - first
        for entry in table.values():
            entry["wait"] /= entry["jobs"]
            entry["run"] /= entry["jobs"]
        return table

    def occupancy(self, start, end):
        """Cycles in [start, end) with every job slot running a transform, and port use.

        Transforms are butterfly bound, so while they hold every job slot the ports
        idle and the load jobs that need the ports wait for a slot.
        """
        events = []
        for job in self.jobs:
            if "first" in job and job["opcode"] in TRANSFORMS:
                events += [(max(start, job["first"]), 1), (min(end, job["end"]), -1)]
        events.sort()
        running, last, full = 0, start, 0
        for cycle, step in events:
            if running >= self.build.job_slots:
                full += max(0, cycle - last)
            running += step
            last = max(last, cycle)
        beats = sum(size for cycle, size in self.read_sizes if start <= cycle < end) / 64
        beats += BEATS_PER_BLOCK * sum(1 for cycle, _ in self.output if start <= cycle < end)
        return {"all_transform": full / max(1, end - start),
                "port_busy": beats / (self.build.axi_ports * max(1, end - start))}

    def spread_rate(self, start, end):
        """Work of the load contexts per cycle in [start, end), each job's work spread evenly.

        A job's work is spread from the end of its context's previous job, or the last
        start of the loads, to its own end. Result blocks arrive in bursts at the end of
        each job, so counting them quantizes a window to whole jobs. Call it after the
        loads have stopped, so the jobs running at the end of the window have ended.
        """
        previous = {}
        work = 0.0
        for job in self.jobs:
            ctx, ended = job["ctx"], job["end"]
            started = max(cycle for cycle in self.load_starts + [0] if cycle <= ended)
            before = max(previous.get(ctx, 0), started)
            previous[ctx] = ended
            if job["work"] and ended > before:
                overlap = min(end, ended) - max(start, before)
                if overlap > 0:
                    work += job["work"] * overlap / (ended - before)
        return work / max(1, end - start)

    def load_work(self, start, end):
        """Work of the result blocks the load contexts wrote in [start, end)."""
        return sum(self.block_work(address) for cycle, address in self.output
                   if start <= cycle < end)

    def rate(self, start, end):
        return self.load_work(start, end) / max(1, end - start)

    # Waiting on the ports. Ring entries repeat after a kill, so ends are matched
    # from the cycle the job was submitted.
    def find_end(self, ctx, entry, after):
        for end in self.env.ends:
            if end[0] == ctx and end[1].entry == entry and end[4] >= after:
                return end
        return None

    async def wait_end(self, ctx, entry, after, max_cycles=400000):
        """Cycle at which the testbench memory issued the status B of one job."""
        start = self.env.cycle
        while self.env.cycle - start < max_cycles:
            end = self.find_end(ctx, entry, after)
            if end is not None:
                return end[4]
            await RisingEdge(self.env.dut.clk_i)
        self.env.error(f"context {ctx} entry {entry} did not end within {max_cycles} cycles")
        return self.env.cycle

    def end_status(self, ctx, entry, after):
        end = self.find_end(ctx, entry, after)
        return None if end is None else d.decode_status(end[1].status)

    async def wait_dispatched(self, ctx, entry, after, max_cycles=400000):
        """Waits until the job is in flight (BUSY) or has already ended."""
        env = self.env
        start = env.cycle
        while env.cycle - start < max_cycles:
            if self.find_end(ctx, entry, after) is not None:
                return
            status = await env.read(b.ctx_reg(ctx, b.CTX_STATUS), check=False)
            if status & 1:
                return
        env.error(f"context {ctx} entry {entry} never dispatched")

    async def wait_irq(self, after, max_cycles=400000):
        start = self.env.cycle
        while self.env.cycle - start < max_cycles:
            rises = [cycle for cycle in self.irq_rises if cycle >= after]
            if rises:
                return rises[0]
            await RisingEdge(self.env.dut.clk_i)
        self.env.error(f"global_irq_o did not rise within {max_cycles} cycles")
        return self.env.cycle


async def start_env(dut, seed, profile=None):
    # The fault hooks are on in every test of this module, so their inputs are driven
    dut.tb_ecc_arm_i.value = 0
    dut.tb_bounds_arm_i.value = 0
    dut.tb_fault_ctx_i.value = 0
    dut.tb_ecc_single_i.value = 0
    dut.tb_ecc_both_i.value = 0
    env = Env(dut, seed)
    await env.start(profile if profile is not None else AxiProfile.fixed(LATENCY))
    await env.write(b.REG_GLOBAL_IRQ_ENABLE, b.GLOBAL_IRQ_COMMIT)
    return env


def load_shapes(build):
    """(log N, limbs) of the load contexts, the largest N first."""
    top = build.log_n_max
    if not LONG:
        return [(13, 1), (12, 2)]
    if build.name == "full":
        return [(top, 1), (14, 2), (13, 2), (12, 4)]
    return [(top, 1), (13, 2), (12, 2), (12, 4)]


async def setup_loads(env, tenants, first_ctx=1, mixed=False, keyswitch=False):
    shapes = load_shapes(env.build)
    for index, (log_n, limbs) in enumerate(shapes):
        await tenants.add_load(first_ctx + 2 * index, 1 + index, log_n, limbs, index, mixed)
    if keyswitch:
        await tenants.add_keyswitch_load(first_ctx + 2 * len(shapes), KEYSWITCH_SLOT,
                                         len(shapes))


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def reconfig_under_load(dut):
    """Four contexts run the load mix while a fifth context's slot is rewritten and committed."""
    await reconfig(dut, mixed=True)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def reconfig_transforms(dut):
    """The same with load contexts that run NTT and INTT only."""
    await reconfig(dut, mixed=False)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def reconfig_keyswitch(dut):
    """The load mix and a fifth load context that runs KEYSWITCH."""
    await reconfig(dut, mixed=True, keyswitch=True)


async def reconfig(dut, mixed, keyswitch=False):
    """A fifth context's slot is rewritten and committed while four contexts stream.

    The baseline phase runs the same jobs of the fifth context from slots committed
    beforehand, and writes the same shadow registers of an unbound slot without a
    commit. The load contexts' rate is the work of their result blocks written per
    cycle, over the span of the fifth context's job sequence.
    """
    env = await start_env(dut, 31)
    build = env.build
    tenants = Tenants(env)
    await setup_loads(env, tenants, mixed=mixed, keyswitch=keyswitch)
    degrees = list(range(build.log_n_min, build.log_n_max + 1)) if LONG else [12, 13]
    sets = [(log_n, variant) for log_n in degrees for variant in (1, 2)]
    limbs = 2
    ctx = 0
    reconf_slot = 0
    spare_slot = 15
    # Sources of the fifth context, one per parameter set
    for number, (log_n, variant) in enumerate([(degrees[0], 0)] + sets):
        env.place_limbs(region(10 + number),
                        random_limbs(tenants.rng, params(build, log_n, limbs, 4 * variant), limbs))
    for number, log_n in enumerate(degrees):
        await env.program_slot(5 + number, params(build, log_n, limbs))
        await env.wait_commit(5 + number, 4000)
    await env.program_slot(reconf_slot, params(build, degrees[0], limbs))
    await env.wait_commit(reconf_slot, 4000)
    waiter = build.contexts - 1
    await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=5)
    await env.setup_ring(waiter, ring_base(waiter), log2=RING_LOG2, bind=reconf_slot)

    def own_job(number, log_n):
        return ntt_job(d.OP_NTT, limbs, region(10 + number), region(40 + number % 8))

    figures = {"build": build.name, "phases": {}, "commits": []}
    for phase in ("baseline", "reconfig"):
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), 5 if phase == "baseline" else reconf_slot)
        await env.write(b.ctx_reg(waiter, b.CTX_BIND), 5 if phase == "baseline" else reconf_slot)
        tenants.start_loads()
        await ClockCycles(dut.clk_i, 3000)
        context = env.model.contexts[ctx]
        entry = context.tail
        start = env.cycle
        await env.submit(ctx, [own_job(0, degrees[0])])
        epoch = env.model.slots[reconf_slot].epoch
        holding_log_n = degrees[0]
        for number, (log_n, variant) in enumerate(sets):
            new = params(build, log_n, limbs, 4 * variant)
            await tenants.wait_dispatched(ctx, entry, start)
            dispatched = env.cycle
            await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_COMMIT)
            if phase == "baseline":
                for address, data in slot_writes(spare_slot, new):
                    await env.write(address, data)
                await env.write(b.ctx_reg(ctx, b.CTX_BIND), 5 + degrees.index(log_n))
                await env.write(b.ctx_reg(waiter, b.CTX_BIND), 5 + degrees.index(log_n))
            else:
                await env.program_slot(reconf_slot, new, commit=False)
                commit_written = env.cycle
                await env.write(b.slot_reg(reconf_slot, b.SLOT_COMMIT), 1)

            # A second context bound to the slot waits for the commit too
            waiting = env.model.contexts[waiter].tail
            await env.submit(waiter, [ntt_job(d.OP_INTT, limbs, region(11 + number),
                                              region(60 + number % 8))])
            await env.submit(ctx, [own_job(number + 1, log_n)])
            await tenants.wait_end(ctx, entry, start)
            status = tenants.end_status(ctx, entry, start)
            if phase == "reconfig":
                visible = await tenants.wait_irq(commit_written)

                # The drain ends no earlier than the last data B of the holding job
                destination = region(40 + number % 8)
                span = limbs * limb_bytes(holding_log_n)
                released = tenants.last_response(destination, destination + span, dispatched)
                drained = released is not None and released >= commit_written
                latency = visible - released if released is not None else None
                bound = commit_bound(min(holding_log_n, log_n))
                figures["commits"].append({"old_log_n": holding_log_n, "log_n": log_n,
                                           "drained": drained, "latency": latency,
                                           "bound": bound})
                if status is not None and status["epoch"] != epoch:
                    env.error(f"job issued before commit {number} ran under epoch "
                              f"{status['epoch']}, expected {epoch}")
                epoch = (epoch + 1) & 0xFFFF
            await tenants.wait_end(waiter, waiting, start)
            waiter_status = tenants.end_status(waiter, waiting, start)
            if phase == "reconfig" and waiter_status is not None \
                    and waiter_status["epoch"] != epoch:
                env.error(f"job held back by commit {number} ran under epoch "
                          f"{waiter_status['epoch']}, expected {epoch}")
            holding_log_n = log_n
            entry = (entry + 1) & 0xFFFF
        await tenants.wait_end(ctx, entry, start)
        end = env.cycle
        figures["phases"][phase] = {"cycles": end - start,
                                    "work": tenants.load_work(start, end),
                                    "rate": tenants.rate(start, end),
                                    "loads": tenants.breakdown(start, end),
                                    "jobs": tenants.job_times(start, end)}
        await tenants.stop_loads(400000)
        figures["phases"][phase]["spread_rate"] = tenants.spread_rate(start, end)
        figures["phases"][phase].update(tenants.occupancy(start, end))
        print(f"TENANT_OCCUPANCY build={build.name} phase={phase} "
              f"all_slots_transform={figures['phases'][phase]['all_transform']:.4f} "
              f"port_busy={figures['phases'][phase]['port_busy']:.4f}")

    # Job wait and run of each context and opcode, baseline against reconfiguration
    phases = figures["phases"]
    for key in sorted(phases["reconfig"]["jobs"], key=lambda k: (int(k.split("/")[0]), k)):
        base = phases["baseline"]["jobs"].get(key)
        test = phases["reconfig"]["jobs"][key]
        if base is not None:
            print(f"TENANT_JOB_TIMES build={build.name} job={key} "
                  f"jobs={base['jobs']}/{test['jobs']} wait={base['wait']:.0f}/{test['wait']:.0f} "
                  f"run={base['run']:.0f}/{test['run']:.0f}")

    # The loss of the spread rate is checked, the loss of the block count is reported
    base_rate = phases["baseline"]["spread_rate"]
    loss = 1 - phases["reconfig"]["spread_rate"] / base_rate
    block_loss = 1 - phases["reconfig"]["rate"] / phases["baseline"]["rate"]
    figures["loss"] = loss
    figures["block_loss"] = block_loss
    name = "RECONFIG_KEYSWITCH" if keyswitch else "RECONFIG" if mixed else "RECONFIG_TRANSFORMS"
    print(f"TENANT_{name} build={build.name} long={int(LONG)} loss={loss:.4f} "
          f"target={LOSS_TARGET} baseline_rate={base_rate:.4f} "
          f"reconfig_rate={phases['reconfig']['spread_rate']:.4f} block_loss={block_loss:.4f} "
          f"cycles={phases['baseline']['cycles']}/{phases['reconfig']['cycles']} "
          f"commits={len(sets)}")
    for log_n in degrees:
        samples = [c for c in figures["commits"] if c["log_n"] == log_n and c["drained"]]
        worst = max((c["latency"] for c in samples), default=None)
        print(f"TENANT_COMMIT build={build.name} log_n={log_n} drained={len(samples)} "
              f"worst_latency={worst} bound={commit_bound(log_n)}")
    await env.finish()
    save("reconfig_keyswitch" if keyswitch else "reconfig_under_load" if mixed
         else "reconfig_transforms", figures)



@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def pending_head_of_line(dut):
    """Contexts held back by a pending commit do not slow the contexts bound to other slots.

    One context's long job holds slot 0. In the pending phase the slot is committed and
    three more contexts bound to it queue jobs, which must wait until the commit. The
    baseline phase writes the same shadow registers without a commit and leaves the
    three contexts idle. The window runs from the holding job's dispatch to its last
    data B response.
    """
    env = await start_env(dut, 35)
    build = env.build
    tenants = Tenants(env)
    await setup_loads(env, tenants)
    holder, slot = 0, 0
    waiters = [build.contexts - 1, build.contexts - 2, build.contexts - 3]
    log_n, limbs = (build.log_n_max, 2) if LONG else (13, 2)
    first, second = params(build, log_n, limbs), params(build, log_n, limbs, skip=4)
    await env.program_slot(slot, first)
    await env.wait_commit(slot, 4000)
    for ctx in [holder] + waiters:
        await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=slot)
    env.place_limbs(region(20), random_limbs(tenants.rng, second, limbs))
    destination = region(21)
    span = limbs * limb_bytes(log_n)
    figures = {"build": build.name}
    for phase in ("baseline", "pending"):
        tenants.start_loads()
        await ClockCycles(dut.clk_i, 3000)
        entry = env.model.contexts[holder].tail
        submitted = env.cycle
        await env.submit(holder, [ntt_job(d.OP_NTT, limbs, region(20), destination)])
        await tenants.wait_dispatched(holder, entry, submitted)
        start = env.cycle
        if phase == "baseline":
            for address, data in slot_writes(15, second):
                await env.write(address, data)
        else:
            await env.program_slot(slot, second)
            if not env.model.slots[slot].pending:
                env.error("the holding job ended before the commit was written")
            held = []
            for index, ctx in enumerate(waiters):
                held.append((ctx, env.model.contexts[ctx].tail))
                await env.submit(ctx, [ntt_job(d.OP_INTT, limbs, region(20),
                                               region(22 + index))])
        await tenants.wait_end(holder, entry, submitted)
        end = tenants.last_response(destination, destination + span, start) or env.cycle
        figures[phase] = {"cycles": end - start, "rate": tenants.rate(start, end)}
        if phase == "pending":
            for ctx, waiting in held:
                await tenants.wait_end(ctx, waiting, submitted)
        await tenants.stop_loads(400000)
    loss = 1 - figures["pending"]["rate"] / figures["baseline"]["rate"]
    figures["loss"] = loss
    print(f"TENANT_PENDING build={build.name} long={int(LONG)} loss={loss:.4f} "
          f"target={LOSS_TARGET} window={figures['pending']['cycles']} waiting_contexts=3")
    await env.finish()
    save("pending_head_of_line", figures)


def large_shape(build, medium=False):
    """log2 N, source limbs and outputs of a BCONV with a large working set.

    At the build's largest N the large job has 19 source limbs, the most that
    fitted before BCONV ran in slices. It now runs as slices of 16 and 3 limbs
    and takes (16 + 10 + T)·N/W rows of the 7296. The medium job takes 4096
    rows, more than the load contexts leave free at their peak, so it waits for
    space but leaves room for them while it runs.
    """
    log_n = build.log_n_max
    outputs = 8
    rows = (1 << log_n) // build.row_width
    fixed = 8 + bconv_limbs(log_n, outputs)
    limbs = 4096 // rows - fixed if medium else 19
    return log_n, limbs, outputs


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def large_job_waiting(dut):
    """A BCONV that takes most of the scratchpad is queued while the load contexts run the mix."""
    await job_waiting(dut, medium=False)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def medium_job_waiting(dut):
    """A BCONV of 4096 rows is queued while the load contexts run the mix."""
    await job_waiting(dut, medium=True)


async def job_waiting(dut, medium):
    """One context queues a job with a large working set while the load contexts run the mix.

    The job phase rings the job's doorbell and ends with its status write. The
    baseline phase runs the loads alone for as many cycles. The loss of the load
    contexts is reported over the whole window, over the job's wait (from the
    doorbell to its first read) and over its run.
    """
    env = await start_env(dut, 36)
    build = env.build
    tenants = Tenants(env)
    await setup_loads(env, tenants, mixed=True)
    ctx, slot = 0, 0
    log_n, limbs, outputs = large_shape(build, medium)
    shape = make_params(build, log_n, limbs, outputs, skip=9)
    await env.program_slot(slot, shape)
    await env.wait_commit(slot, 4000)
    await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=slot)
    source, table, destination = region(20), region(21), region(22)
    env.place_limbs(source, random_limbs(tenants.rng, shape, limbs))
    env.place_limbs(table, bconv_table(shape, 0, limbs, limbs, outputs))
    job = d.Descriptor(opcode=d.OP_BCONV, limbs=limbs, alpha=outputs,
                       galois=d.bconv_galois(0, limbs),
                       addr=[source, table, destination, 0, 0, 0])
    rows = b.bconv_rows(job, log_n, build)
    figures = {"build": build.name, "log_n": log_n, "limbs": limbs, "outputs": outputs,
               "rows": rows}

    tenants.start_loads()
    await ClockCycles(dut.clk_i, 3000)
    entry = env.model.contexts[ctx].tail
    start = env.cycle
    await env.submit(ctx, [job])
    end = await tenants.wait_end(ctx, entry, start, max_cycles=2000000)
    status = tenants.end_status(ctx, entry, start)
    if status is None or status["code"] != d.CODE_DONE:
        env.error(f"large job ended with {status}")
    dispatched = min((cycle for cycle, address in tenants.reads
                      if cycle >= start and (source <= address < source + limbs * limb_bytes(log_n)
                                             or table <= address < destination)),
                     default=end)
    figures["large"] = {"loads": tenants.breakdown(start, end),
                        "window": end - start, "wait": dispatched - start,
                        "run": end - dispatched, "rate": tenants.rate(start, end),
                        "wait_rate": tenants.rate(start, dispatched),
                        "run_rate": tenants.rate(dispatched, end)}
    await tenants.stop_loads(400000)
    large = figures["large"]
    for name, low, high in (("", start, end), ("wait_", start, dispatched),
                            ("run_", dispatched, end)):
        large[f"{name}spread_rate"] = tenants.spread_rate(low, high)

    tenants.start_loads()
    await ClockCycles(dut.clk_i, 3000)
    start = env.cycle
    await ClockCycles(dut.clk_i, large["window"])
    end = env.cycle
    figures["baseline"] = {"rate": tenants.rate(start, end),
                           "loads": tenants.breakdown(start, end)}
    await tenants.stop_loads(400000)
    figures["baseline"]["spread_rate"] = tenants.spread_rate(start, end)

    # Losses of the spread rate, and of the block count for comparison
    base_rate = figures["baseline"]["spread_rate"]
    for name in ("", "wait_", "run_"):
        figures[f"{name}loss"] = 1 - large[f"{name}spread_rate"] / base_rate
        figures[f"{name}block_loss"] = 1 - large[f"{name}rate"] / figures["baseline"]["rate"]
    name = "MEDIUM_JOB" if medium else "LARGE_JOB"
    print(f"TENANT_{name} build={build.name} long={int(LONG)} N={1 << log_n} limbs={limbs} "
          f"rows={rows} loss={figures['loss']:.4f} target={LOSS_TARGET} "
          f"wait={large['wait']} wait_loss={figures['wait_loss']:.4f} run={large['run']} "
          f"run_loss={figures['run_loss']:.4f} baseline_rate={base_rate:.4f} "
          f"block_loss={figures['block_loss']:.4f} "
          f"wait_block_loss={figures['wait_block_loss']:.4f}")
    await env.finish()
    save("medium_job_waiting" if medium else "large_job_waiting", figures)


def victim_shape(build):
    return (13, 2) if LONG else (12, 2)


async def clean_job(env, tenants, ctx, job):
    entry = env.model.contexts[ctx].tail
    submitted = env.cycle
    await env.submit(ctx, [job])
    await tenants.wait_dispatched(ctx, entry, submitted)
    dispatched = env.cycle
    await tenants.wait_end(ctx, entry, submitted)
    return env.cycle - dispatched


@cocotb.test(timeout_time=WATCHDOG_US * 3, timeout_unit="us")
async def fault_containment(dut):
    """Read, write, ECC, bounds and kill faults of one context while four others stream.

    Each fault hits the victim's job at several points, given as a fraction of the
    shortest victim job of the baseline phase less two memory latencies, so the job
    is still running. After each one the fault record is read and the fault
    cleared, and after the last point of each fault a clean job must be exact.
    """
    env = await start_env(dut, 32)
    build = env.build
    tenants = Tenants(env)
    await setup_loads(env, tenants, mixed=True, keyswitch=True)
    victim = 0
    log_n, limbs = victim_shape(build)
    shape = params(build, log_n, limbs, skip=7)
    await env.program_slot(6, shape)
    await env.wait_commit(6, 4000)
    await env.setup_ring(victim, ring_base(victim), log2=RING_LOG2, bind=6)
    env.place_limbs(region(20), random_limbs(tenants.rng, shape, limbs))
    source, destination = region(20), region(21)
    blocks = limbs * limb_bytes(log_n) // BLOCK_BYTES
    job = ntt_job(d.OP_NTT, limbs, source, destination)
    points = (0.0, 0.45, 0.8) if LONG else (0.45,)
    figures = {"build": build.name, "injections": []}

    # Baseline, the same victim jobs without faults
    tenants.start_loads()
    await ClockCycles(dut.clk_i, 3000)
    start = env.cycle
    lengths = [await clean_job(env, tenants, victim, job) for _ in range(2 * len(points))]
    # The status write and the last data B take two memory latencies at the end
    length = max(1, min(lengths) - 2 * LATENCY)
    baseline_window = (start, env.cycle)

    start = env.cycle
    for kind in ("read", "write", "ecc", "bounds", "kill"):
        for point in points:
            entry = env.model.contexts[victim].tail
            block = min(blocks - 1, int(point * blocks))
            if kind == "read":
                address = source + BLOCK_BYTES * block
                env.error_ranges.append((address, address + BLOCK_BYTES, "read"))
                tenants.plan[(victim, entry)] = (d.CAUSE_READ, address)
            elif kind == "write":
                address = destination + BLOCK_BYTES * block
                env.error_ranges.append((address, address + BLOCK_BYTES, "write"))
                tenants.plan[(victim, entry)] = (d.CAUSE_WRITE, address)
            elif kind == "ecc":
                tenants.plan[(victim, entry)] = (d.CAUSE_ECC, 0)
            elif kind == "bounds":
                tenants.plan[(victim, entry)] = (d.CAUSE_BOUNDS, 0)
            submitted = env.cycle
            env.order.logging = kind == "kill"
            await env.submit(victim, [job])
            await tenants.wait_dispatched(victim, entry, submitted)
            busy = env.cycle
            await ClockCycles(dut.clk_i, max(1, int(point * length)))
            dut.tb_fault_ctx_i.value = victim
            if kind == "ecc":
                dut.tb_ecc_arm_i.value = 1
            elif kind == "bounds":
                dut.tb_bounds_arm_i.value = 1
            elif kind == "kill":
                await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_KILL)
            injected = env.cycle - busy
            ended = await tenants.wait_end(victim, entry, submitted)

            # No new request of a killed job after the bound. A request counts from its
            # first cycle of valid, so an AR or AW already valid at the kill may still
            # wait for its ready.
            span = blocks * BLOCK_BYTES
            late = [request["presented"] for request in env.order.ar_log + env.order.aw_log
                    if request["presented"] > busy + injected + KILL_REQUEST_STOP
                    and any(low <= request["range"][0] < low + span
                            for low in (source, destination))]
            if kind == "kill" and late:
                env.error(f"{len(late)} requests of the killed job issued after the kill, "
                          f"the last {max(late) - busy - injected} cycles after it")
            env.order.logging = False
            env.order.ar_log.clear()
            env.order.aw_log.clear()
            fired = {"ecc": dut.tb_ecc_fired_o, "bounds": dut.tb_bounds_fired_o}.get(kind)
            if fired is not None and int(fired.value) != 1:
                env.error(f"{kind} hook did not fire in the victim's job")
            dut.tb_ecc_arm_i.value = 0
            dut.tb_bounds_arm_i.value = 0
            env.error_ranges.clear()
            status = tenants.end_status(victim, entry, submitted)
            figures["injections"].append({"kind": kind, "point": point, "injected": injected,
                                          "ended": ended - busy, "status": status,
                                          "late_reads": len(late)})
            await ClockCycles(dut.clk_i, 16)

            # Fault record, then recovery
            for offset in (b.CTX_STATUS, b.CTX_FAULT_ADDR_LO, b.CTX_FAULT_ADDR_HI, b.CTX_HEAD,
                           b.CTX_CTRL, b.CTX_IRQ_STATUS):
                await env.read(b.ctx_reg(victim, offset))
            if kind == "ecc":
                env.model.global_irq_status |= GLOBAL_IRQ_ECC_UNCORRECTABLE
                count = await env.read(b.REG_ECC_UNCORRECTABLE, check=False)
                if count < 1:
                    env.error("ECC_UNCORRECTABLE did not count the injected word")
                await env.write(b.REG_ECC_UNCORRECTABLE, 0)
                await env.write(b.REG_GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ECC_UNCORRECTABLE)
            if kind == "kill":
                await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_KILLED)
                await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE)
            else:
                await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_FAULT)
                await env.write(b.ctx_reg(victim, b.CTX_CTRL),
                                b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
            if point == points[-1]:
                await clean_job(env, tenants, victim, job)
    fault_window = (start, env.cycle)
    await tenants.stop_loads(400000)
    baseline = tenants.spread_rate(*baseline_window)
    faulted = tenants.spread_rate(*fault_window)
    for port in env.ports:
        if port.reads or port.pending_b:
            env.error(f"port {port.port} has bursts outstanding after the run")
    loss = 1 - faulted / baseline
    figures.update({"baseline_rate": baseline, "fault_rate": faulted, "loss": loss})
    print(f"TENANT_FAULT build={build.name} long={int(LONG)} injections="
          f"{len(figures['injections'])} loss={loss:.4f} baseline_rate={baseline:.4f} "
          f"fault_rate={faulted:.4f}")
    await env.finish()
    save("fault_containment", figures)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def kill_at_commit(dut):
    """A kill of a context lands around the cycle its slot's commit completes.

    The context's job holds the slot while a commit is pending and a second context
    bound to the slot waits. A first trial measures the cycles from the holding job's
    last data B to the commit on global_irq_o. Later trials time the kill write to
    complete at that predicted cycle plus an offset. The model takes the kill after
    the status B, because a kill that arrives after the job has ended leaves its
    status word as it is and completes after it.
    """
    env = await start_env(dut, 33)
    build = env.build
    tenants = Tenants(env)
    await setup_loads(env, tenants)
    victim, other, slot = 0, build.contexts - 1, 0
    sets = [params(build, 12, 1), params(build, 12, 1, skip=4)]
    await env.program_slot(slot, sets[0])
    await env.wait_commit(slot, 4000)
    await env.setup_ring(victim, ring_base(victim), log2=RING_LOG2, bind=slot)
    await env.setup_ring(other, ring_base(other), log2=RING_LOG2, bind=slot)
    env.place_limbs(region(20), random_limbs(tenants.rng, sets[1], 1))
    offsets = [None] + (list(range(-4, 7)) if LONG else [-1, 0, 1])
    deltas = []
    calibration = 0
    apb_cycles = 0
    destination = region(21)
    span = limb_bytes(12)
    tenants.start_loads()
    for trial, offset in enumerate(offsets):
        entry = env.model.contexts[victim].tail
        submitted = env.cycle
        await env.submit(victim, [ntt_job(d.OP_NTT, 1, region(20), destination)])
        await tenants.wait_dispatched(victim, entry, submitted)
        dispatched = env.cycle
        await env.program_slot(slot, sets[(trial + 1) % 2], commit=False)
        before = env.cycle
        await env.write(b.REG_GLOBAL_IRQ_STATUS, b.GLOBAL_IRQ_COMMIT)
        apb_cycles = env.cycle - before
        commit_written = env.cycle
        await env.write(b.slot_reg(slot, b.SLOT_COMMIT), 1)
        waiting = env.model.contexts[other].tail
        await env.submit(other, [ntt_job(d.OP_INTT, 1, region(20), region(22))])

        # The holding job's last data B, from which the commit is predicted
        count = 0
        seen = 0
        while count < span // BLOCK_BYTES:
            for cycle, low, high in tenants.responses[seen:]:
                if cycle >= dispatched and destination <= low and high <= destination + span:
                    count += 1
            seen = len(tenants.responses)
            await RisingEdge(dut.clk_i)
        last = tenants.last_response(destination, destination + span, dispatched)
        if last < commit_written:
            env.log.warning("trial %d: the job released the slot before the commit write", trial)
        if offset is None:
            visible = await tenants.wait_irq(commit_written)
            calibration = visible - last
            await tenants.wait_end(victim, entry, submitted)
            await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_KILL)
            kill_done = env.cycle
        else:
            # The kill write starts so that it completes at the predicted commit plus offset
            target = last + calibration + offset
            await ClockCycles(dut.clk_i, max(1, target - apb_cycles - env.cycle))
            await env.apb.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_KILL)
            kill_done = env.cycle
            if env._apb_response()[0]:
                env.error(f"trial {trial}: kill refused with PSLVERR")
            await tenants.wait_end(victim, entry, submitted)
            env.model.apb_write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_KILL)
            visible = await tenants.wait_irq(commit_written)
            deltas.append(kill_done - visible)
        await tenants.wait_end(other, waiting, submitted)
        status = tenants.end_status(other, waiting, submitted)
        epoch = env.model.slots[slot].epoch
        if status is not None and status["epoch"] != epoch:
            env.error(f"trial {trial}: waiting job ran under epoch {status['epoch']}, "
                      f"expected {epoch}")
        await ClockCycles(dut.clk_i, 16)
        for register in (b.CTX_STATUS, b.CTX_HEAD, b.CTX_TAIL, b.CTX_CTRL, b.CTX_IRQ_STATUS):
            await env.read(b.ctx_reg(victim, register))
        await env.read(b.slot_reg(slot, b.SLOT_EPOCH))
        await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_KILLED)
        await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE)
    await tenants.stop_loads(400000)
    print(f"TENANT_KILL_COMMIT build={build.name} long={int(LONG)} trials={len(deltas)} "
          f"commit_after_last_b={calibration} kill_minus_commit={sorted(set(deltas))}")
    await env.finish()
    save("kill_at_commit", {"build": build.name, "deltas": deltas,
                            "calibration": calibration})


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def job_overlap(dut):
    """Multi-limb NTT jobs of several contexts queued back to back, butterflies against peak."""
    env = await start_env(dut, 34)
    build = env.build
    rng = np.random.default_rng(34)
    log_n = build.log_n_max if LONG else build.log_n_min
    limbs = 8 if LONG else 2
    contexts = [2, 4, 6, 8]
    rounds = 2
    shape = params(build, log_n, limbs)
    await env.program_slot(1, shape)
    await env.wait_commit(1, 4000)
    for index, ctx in enumerate(contexts):
        env.place_limbs(region(2 * index), random_limbs(rng, shape, limbs))
        await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=1)
    tails = {}
    for index, ctx in enumerate(contexts):
        jobs = [ntt_job(d.OP_NTT if step % 2 == 0 else d.OP_INTT, limbs, region(2 * index),
                        region(2 * index + 1)) for step in range(rounds)]
        tails[ctx] = env.queue_jobs(ctx, jobs)
    reads = []
    read_response = env.read_response

    def logged_read(address, size):
        reads.append((env.cycle, address))
        return read_response(address, size)

    env.read_response = logged_read
    doorbell = env.cycle
    for ctx in contexts:
        await env.write(b.ctx_reg(ctx, b.CTX_TAIL), tails[ctx])
    await env.wait_idle(400000, settle=4)
    last = max(end[3] for end in env.ends)
    jobs = len(contexts) * rounds
    butterflies = jobs * limbs * (1 << log_n) // 2 * log_n
    utilization = butterflies / (build.butterflies * (last - doorbell))

    # The first source read of each job against the end of the job before it
    span = limbs * limb_bytes(log_n)
    ends = sorted(env.ends, key=lambda end: end[3])
    overlapped = 0
    for before, after in zip(ends, ends[1:]):
        ctx = after[0]
        index = contexts.index(ctx)
        first = min((cycle for cycle, address in reads
                     if region(2 * index) <= address < region(2 * index) + span
                     and cycle >= doorbell), default=None)
        if first is not None and first < before[3]:
            overlapped += 1
    print(f"TENANT_OVERLAP build={build.name} long={int(LONG)} N={1 << log_n} limbs={limbs} "
          f"jobs={jobs} utilization={utilization:.4f} target={OVERLAP_TARGET} "
          f"overlapped={overlapped}/{jobs - 1}")
    await env.finish()
    save("job_overlap", {"build": build.name, "utilization": utilization, "jobs": jobs,
                         "overlapped": overlapped})


# Runner, used by the pytest files of both builds. The tests share the top-level
# testbench build, whose fault hooks stay off without the plusarg.
class Figures:
    """Figures of a build's tenant tests run so far, for the checks that follow them."""

    def __init__(self, build):
        self.build = build
        self.results = {}

    def run(self, testcase):
        figures = run_test(self.build, testcase)
        self.results[testcase] = figures
        assert figures is not None, f"{testcase} wrote no figures"
        return figures

    def earlier(self, testcase):
        figures = self.results.get(testcase)
        assert figures is not None, f"{testcase} did not run before this check"
        return figures


def check_drained_commits(figures):
    """Some commit waited for a holding job, and each such commit kept its bound."""
    drained = [commit for commit in figures["commits"] if commit["drained"]]
    assert drained, "no commit waited for a holding job"
    for commit in drained:
        assert commit["latency"] <= commit["bound"], commit


def run_test(build, testcase):
    """Runs one test of this module with the fault hooks on and returns its figures."""
    import top_runner
    output = top_runner.build_dir(build) / f"tenant_{testcase}.json"
    output.unlink(missing_ok=True)
    top_runner.run(build, testcase, extra_env={"AGT_TENANTS": os.environ.get("AGT_TENANTS", "0")},
                   module="tenant_tests", plusargs=["+agt_fault_hooks"])
    return json.loads(output.read_text()) if output.exists() else None
