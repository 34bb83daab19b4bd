"""Top-level tests of kills of multi-limb transforms and of stores beside KEYSWITCH write runs."""

import math

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import ksw_tests
from agt_env import AxiProfile, Env, Hold, overlaps
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import bconv_table, make_params, random_limbs
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ops_tests import (PLAIN_T, RING_LOG2, Builder, background, check_bconv, descriptor, prepare,
                       settle)
from ops_tests import phase_cycles as ops_phase_cycles
from ops_tests import run_phase as ops_run_phase
from ops_tests import ring_base as ops_ring_base
from timing_tests import (KILL_BUSY, KILL_CTRL, KILL_HEAD, KILL_IRQ_LINE, KILL_IRQ_STATUS,
                          KILL_KILLING, KILL_TAIL, Ports, raw_reads)
from top_tests import job_cycles, ntt_job, params_for, ready_slot, region, ring_base, rng_for

TIMEOUT_US = 4_000_000

VICTIM = 1
NTT_CTX = 2
ALU_CTX = 3
VICTIM_LIMBS = 6
NTT_LIMBS = 4
ALU_LIMBS = 2

# Kill points: the first read, then the AW of a quarter, half, three quarters and all of
# the victim's destination blocks
KILL_SHARES = (0, 0.25, 0.5, 0.75, 1)

# Memory of the kill tests: read and write latency 20 to 120 cycles, beats interleaved
LATENCY = (20, 120)

# Interface specification, sections Faults and kill and Stop time
KILL_REQUEST_STOP = 4
STOP_FIXED = 64
STOP_BURSTS = 512
NTT_TASKS = 4
BURST_BEATS = 16

# The status B of each killed job is held this long after its AW, past any latency,
# so the register reads can be placed around it
STATUS_HOLD = LATENCY[1] + 40
SWEEP_LEAD = 8
SWEEP_CYCLES = 18


def transform_passes(build, log_n):
    return 3 if build.name == "small" and log_n > 12 else 2


def ntt_task_cycles(build, log_n):
    """L_U of agt_ntt, N·log2(N)/W + 64P per limb."""
    return (1 << log_n) * log_n // build.row_width + 64 * transform_passes(build, log_n)


def stop_bound(build, log_n):
    """T_stop of an NTT job with every job in flight at N = 2^log_n.

    L_m is taken as the longest latency plus the beats of one burst, since the 512
    cycles cover the bursts queued on the port.
    """
    memory = LATENCY[1] + BURST_BEATS
    return (STOP_FIXED + (NTT_TASKS + build.job_slots) * ntt_task_cycles(build, log_n) + memory
            + STOP_BURSTS)


# Registers around the B of the killed job's status write, from the register timing
# table (end of a kill). Each entry gives the value expected at an offset from the B,
# given HEAD and TAIL before the kill.
def _status(offset, old):
    busy = 0 if offset >= KILL_BUSY else 1
    killing = 0 if offset >= KILL_KILLING else 1
    return busy | killing << 2


def _head(offset, old):
    if offset >= KILL_HEAD:
        return 0
    return (old["head"] + 1) & 0xFFFF if offset >= 1 else old["head"]


REGISTER_SWEEPS = [
    ("STATUS", b.CTX_STATUS, _status),
    ("HEAD", b.CTX_HEAD, _head),
    ("TAIL", b.CTX_TAIL, lambda offset, old: 0 if offset >= KILL_TAIL else old["tail"]),
    ("CTRL", b.CTX_CTRL, lambda offset, old: 0 if offset >= KILL_CTRL else b.CTRL_ENABLE),
    ("IRQ_STATUS", b.CTX_IRQ_STATUS,
     lambda offset, old: b.IRQ_KILLED if offset >= KILL_IRQ_STATUS else 0),
    ("FAULT_ADDR_LO", b.CTX_FAULT_ADDR_LO, lambda offset, old: 0),
]


class Round:
    """One job of the victim and the operands it alone uses."""

    def __init__(self, env, source, destination, log_n):
        span = VICTIM_LIMBS * limb_bytes(log_n)
        self.source = (source, source + span)
        self.destination = (destination, destination + span)
        self.job = ntt_job(d.OP_NTT, VICTIM_LIMBS, source, destination)
        self.since = env.cycle

    def reads(self, env):
        return [read for read in env.order.ar_log if read["presented"] >= self.since
                and overlaps(read["range"], self.source)]

    def writes(self, env):
        return [write for write in env.order.aw_log if write["presented"] >= self.since
                and overlaps(write["range"], self.destination)]

    def blocks(self):
        return (self.destination[1] - self.destination[0]) // BLOCK_BYTES


class KillBench:
    """A victim NTT of six limbs beside an INTT context and an ADD context."""

    def __init__(self, env, log_n):
        self.env = env
        self.build = env.build
        self.log_n = log_n
        self.params = params_for(env.build, log_n, VICTIM_LIMBS)
        self.rng = rng_for(env, 70 + log_n)
        self.ports = Ports(env)
        self.next_region = 8
        self.offsets = []
        self.stops = []
        self.late_kills = 0

    def fresh(self):
        self.next_region += 1
        return region(self.next_region)

    async def setup(self):
        env = self.env
        await ready_slot(env, 0, self.params)
        await env.write(b.REG_PF_MODE, 2)
        for ctx in (VICTIM, NTT_CTX, ALU_CTX):
            await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=b.IRQ_KILLED)
        env.place_limbs(region(0), random_limbs(self.rng, self.params, VICTIM_LIMBS))
        env.place_limbs(region(1), random_limbs(self.rng, self.params, NTT_LIMBS))
        env.place_limbs(region(2), random_limbs(self.rng, self.params, ALU_LIMBS))
        env.place_limbs(region(3), random_limbs(self.rng, self.params, ALU_LIMBS))
        env.order.logging = True
        env.order.track_beats = True

    async def submit(self, number):
        """Submits the round's jobs. Odd rounds queue the INTT ahead of the victim in agt_ntt."""
        env = self.env
        victim = Round(env, region(0), self.fresh(), self.log_n)
        others = {NTT_CTX: ntt_job(d.OP_INTT, NTT_LIMBS, region(1), self.fresh()),
                  ALU_CTX: d.Descriptor(opcode=d.OP_ADD, limbs=ALU_LIMBS,
                                        addr=[region(2), region(3), self.fresh(), 0, 0, 0])}
        if number % 2:
            await env.submit(NTT_CTX, [others[NTT_CTX]])
            await env.submit(VICTIM, [victim.job])
        else:
            await env.submit(VICTIM, [victim.job])
            await env.submit(NTT_CTX, [others[NTT_CTX]])
        await env.submit(ALU_CTX, [others[ALU_CTX]])
        return victim

    async def settle(self, label):
        if not await self.env.wait_idle(job_cycles(self.env, VICTIM_LIMBS + NTT_LIMBS)):
            raise AssertionError(f"{label}: {self.env.errors[-1]}")

    async def first_read(self, victim, label):
        start = self.env.cycle
        while not victim.reads(self.env):
            if self.env.cycle - start > job_cycles(self.env, VICTIM_LIMBS):
                raise AssertionError(f"{label}: the victim never read")
            await ClockCycles(self.env.dut.clk_i, 1)
        return victim.reads(self.env)[0]["presented"]

    async def stores_presented(self, victim, count, label):
        """Waits for the AW of the victim's count-th destination block."""
        log = self.env.order.aw_log
        seen = set()
        index = 0
        start = self.env.cycle
        while len(seen) < count:
            for write in log[index:]:
                if write["presented"] >= victim.since and \
                        overlaps(write["range"], victim.destination):
                    seen.add(write["range"][0])
            index = len(log)
            if self.env.cycle - start > job_cycles(self.env, VICTIM_LIMBS):
                raise AssertionError(f"{label}: the victim stored {len(seen)} blocks only")
            await ClockCycles(self.env.dut.clk_i, 1)

    async def kill_round(self, number, share):
        """Kills the victim at its first read (share 0) or once a share of its blocks has an AW."""
        env = self.env
        label = f"N = 2^{self.log_n}, kill at {share:.0%} of the stores"
        victim = await self.submit(number)
        context = env.model.contexts[VICTIM]
        status = context.entry_address(context.head) + d.STATUS_OFFSET
        hold = Hold(status, status + 8, count=1)
        env.write_holds.append(hold)
        first = await self.first_read(victim, label)
        if share:
            await self.stores_presented(victim, math.ceil(victim.blocks() * share), label)

        # The write's access completes as soon as the driver allows
        start = env.cycle + 3
        complete, pslverr = await env.write_at(b.ctx_reg(VICTIM, b.CTX_CTRL),
                                               b.CTRL_ENABLE | b.CTRL_KILL, start)
        self.offsets.append(complete - first)
        if pslverr:
            env.error(f"{label}: CTRL.KILL answered with PSLVERR")
        context = env.model.contexts[VICTIM]
        old = {"head": context.head, "tail": context.tail}
        answered = {write["range"][0] for write in victim.writes(env)
                    if write["b"] is not None and write["b"] <= complete}
        ended = len(answered) == (victim.destination[1] - victim.destination[0]) // BLOCK_BYTES
        if ended:
            env.log.warning("%s: every store had its B before the kill, so the job had ended",
                            label)
        else:
            env.model.apb_write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_KILL)

        # Status AW, then the registers around its held B
        aw = None
        while aw is None:
            aw = self.ports.status_aw(VICTIM, first)
            if aw is None and env.cycle - complete > 4 * stop_bound(self.build, self.log_n):
                raise AssertionError(f"{label}: no status write")
            await FallingEdge(env.dut.clk_i)
        release = aw[0] + STATUS_HOLD
        hold.release(release)
        name, offset_reg, expected = REGISTER_SWEEPS[number % len(REGISTER_SWEEPS)]
        sweep_start = release - SWEEP_LEAD + (number + 1) % 4
        samples = await raw_reads(env, b.ctx_reg(VICTIM, offset_reg), sweep_start,
                                  sweep_start + SWEEP_CYCLES)
        if ended:
            env.model.apb_write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_KILL)
        await self.settle(label)
        env.write_holds.remove(hold)
        edge = self.ports.b_of(aw)
        if edge is None:
            env.error(f"{label}: no B for the status write")
        elif not ended:
            self.check_stop(label, victim, complete, aw[0])
            self.check_registers(label, name, lambda offset: expected(offset, old), samples,
                                 edge)
            end = [entry for entry in env.ends if entry[0] == VICTIM][-1]
            decoded = d.decode_status(end[1].status)
            if (decoded["code"], decoded["cause"]) != (d.CODE_KILLED, d.CAUSE_KILL):
                env.error(f"{label}: status {decoded}, killed with cause KILL expected")
        self.late_kills += ended
        await env.check_registers()
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_KILLED)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE)

    def check_stop(self, label, victim, complete, status_aw):
        env = self.env
        limit = complete + KILL_REQUEST_STOP
        requests = [("AR", read) for read in victim.reads(env)] + \
            [("AW", write) for write in victim.writes(env)]
        late = [(kind, entry) for kind, entry in requests if entry["presented"] > limit]
        for kind, entry in late[:4]:
            env.error(f"{label}: {kind} 0x{entry['range'][0]:x} of the killed job first valid "
                      f"at cycle {entry['presented']}, {entry['presented'] - complete} cycles "
                      f"after the CTRL.KILL write completed")

        # Bursts in flight are answered before the status write
        for read in victim.reads(env):
            if read["last"] is None or read["last"] >= status_aw:
                env.error(f"{label}: read 0x{read['range'][0]:x} had its last beat at cycle "
                          f"{read['last']}, status AW at cycle {status_aw}")
        for write in victim.writes(env):
            if write["b"] is None or write["b"] >= status_aw:
                env.error(f"{label}: write 0x{write['range'][0]:x} had its B at cycle "
                          f"{write['b']}, status AW at cycle {status_aw}")

        stop = status_aw - complete
        bound = stop_bound(self.build, self.log_n)
        self.stops.append(stop)
        last = max([entry["presented"] for _, entry in requests], default=complete) - complete
        env.log.info("%s: last request %+d, status AW %d cycles after the kill (bound %d)",
                     label, last, stop, bound)
        if stop > bound:
            env.error(f"{label}: status AW {stop} cycles after the kill, bound {bound}")

    def check_registers(self, label, name, expected, samples, edge):
        env = self.env
        shown = " ".join(f"{access - edge:+d}:0x{data:x}" for access, data in samples)
        print(f"STOP_KILL_REGISTER build={self.build.name} N=2^{self.log_n} {name} {shown}")
        for access, data in samples:
            if data != expected(access - edge):
                env.error(f"{label}: {name} read {access - edge:+d} cycles from the status B "
                          f"returned 0x{data:x}, 0x{expected(access - edge):x} expected")
        rise = self.ports.irq_rise(VICTIM, edge - 8)
        if rise != edge + KILL_IRQ_LINE:
            env.error(f"{label}: ctx_irq_o first sampled high at {rise}, status B at {edge}, "
                      f"{KILL_IRQ_LINE} cycles later expected")


async def kill_spread(dut, seed, log_n=None):
    """Kills from the victim's first read to the AW of its last store."""
    env = Env(dut, seed)
    await env.start(AxiProfile(latency=LATENCY, interleave=True))
    log_n = env.build.log_n_max if log_n is None else log_n
    bench = KillBench(env, log_n)
    await bench.setup()
    for number, share in enumerate(KILL_SHARES):
        await bench.kill_round(number, share)
        if env.errors:
            raise AssertionError(env.errors[0])
    if bench.late_kills:
        env.error(f"{bench.late_kills} kill writes completed after the B of the victim's last "
                  f"store, so they missed the running job")
    print(f"STOP_KILL build={env.build.name} N=2^{log_n} limbs={VICTIM_LIMBS} "
          f"kill_after_first_read={bench.offsets} stop_cycles={bench.stops} "
          f"bound={stop_bound(env.build, log_n)}")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def stop_kill_ntt_smallest(dut):
    """A six-limb NTT at N = 2^12 killed at five points from its first read to its last store."""
    await kill_spread(dut, 901, 12)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def stop_kill_ntt_largest(dut):
    """The same at the build's largest N."""
    await kill_spread(dut, 902)


# Stores of other job slots while a KEYSWITCH writes, and reads that wait for their block's B

PASS_LATENCY = 100
# Extra B latency of the writes a test holds, so later reads of a block come behind them
HELD_B_CYCLES = 600
STREAM_WARMUP = 2000


def keyswitch_writes(job, params):
    """Workspace and destination ranges of a KEYSWITCH, from its operand ranges table."""
    step = limb_bytes(params.log_n)
    workspace = (job.addr[5], job.addr[5] + 2 * (job.limbs + params.p_limbs) * step)
    destinations = [(job.addr[2], job.addr[2] + job.limbs * step),
                    (job.addr[3], job.addr[3] + job.limbs * step)]
    return workspace, destinations


def stores_inside_runs(writes, stores):
    """Stores first presented between two consecutive blocks of one KEYSWITCH write run."""
    ordered = sorted(writes, key=lambda write: write["presented"])
    count = 0
    for before, after in zip(ordered, ordered[1:]):
        if after["range"][0] != before["range"][0] + BLOCK_BYTES:
            continue
        count += sum(before["presented"] < store["presented"] < after["presented"]
                     for store in stores)
    return count


def writes_behind_open_writes(writes):
    """Writes of a block first presented while an earlier write of the block waits for B."""
    count = 0
    for index, write in enumerate(writes):
        count += any(earlier["presented"] < write["presented"]
                     and (earlier["b"] is None or earlier["b"] > write["presented"])
                     and overlaps(earlier["range"], write["range"])
                     for earlier in writes[:index])
    return count


def read_gaps(reads, writes):
    """Cycles from the B of each read block's last held write to the read's AR."""
    gaps = []
    for read in reads:
        earlier = [write for write in writes if write["presented"] < read["presented"]
                   and overlaps(write["range"], read["range"])]
        if not earlier:
            continue
        last = max(earlier, key=lambda write: write["presented"])
        if last["b"] is None or last["b"] - last["presented"] < HELD_B_CYCLES:
            continue
        gaps.append(read["presented"] - last["b"])
    return sorted(gaps)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def store_behind_pass_stream(dut):
    """A KEYSWITCH with every write's B held 600 cycles beside contexts that keep storing.

    The other job slots run NTT, ADD and MUL jobs whose stores land between the
    blocks of the KEYSWITCH's write runs, and the KEYSWITCH reads back workspace
    blocks whose writes were held. Every read must wait for its block's B,
    the job's status AW must follow the B of its last write, the KEYSWITCH must
    match the model and decrypt, and every other job must be exact.
    """
    env = Env(dut, 911)
    await env.start(AxiProfile.fixed(PASS_LATENCY))
    ksw_tests.serialize_apb(env)
    build = env.build
    builder = ksw_tests.KeyBuilder(build, 911)
    params, slot, plain, plain_slot, job = ksw_tests.mid_job_keyswitch(builder)
    others = list(range(2, 1 + build.job_slots))
    streams = [ksw_tests.Stream(env, builder, plain, ctx) for ctx in others]
    plan = builder.plan
    await prepare(env, plan)
    await env.write(b.REG_PF_MODE, 2)
    for ctx in others:
        await env.setup_ring(ctx, ops_ring_base(ctx), log2=RING_LOG2, bind=plain_slot)
    victim = 1
    await env.write(b.ctx_reg(victim, b.CTX_BIND), slot)
    workspace, destinations = keyswitch_writes(job, params)
    for low, high in [workspace] + destinations:
        env.delay_ranges.append((low, high, HELD_B_CYCLES))
    env.order.logging = True
    env.order.track_beats = True

    label = "KEYSWITCH with held B beside storing contexts"
    budget = ksw_tests.keyswitch_cycles(build, params, plan.phases[0].jobs[0]) + 200000
    for stream in streams:
        stream.start()
    await ClockCycles(dut.clk_i, STREAM_WARMUP)
    ends = len(env.ends)
    since = env.cycle
    await env.submit(victim, [job])
    end = await ksw_tests.wait_victim(env, victim, ends, budget, label)
    for stream in streams:
        stream.stop()
    await settle(env, 400000, "the storing contexts' last jobs")

    status = d.decode_status(end[1].status)
    if status["code"] != d.CODE_DONE:
        env.error(f"{label}: status {status}")
    message = plan.phases[0].jobs[0].check(env.memory)
    if message:
        env.error(f"{label}: {message}")
    for failure in ksw_tests.destination_failures(env, job, params, label):
        env.error(failure)

    # What the run reached, and the job end behind the last B
    aws = [write for write in env.order.aw_log if write["presented"] >= since]
    ars = [read for read in env.order.ar_log if read["presented"] >= since]
    own = [write for write in aws if any(overlaps(write["range"], span)
                                         for span in [workspace] + destinations)]
    work = [write for write in own if overlaps(write["range"], workspace)]
    stores = [write for write in aws if any(stream.low <= write["range"][0] < stream.high
                                            for stream in streams)]
    work_reads = [read for read in ars if overlaps(read["range"], workspace)]
    inside = stores_inside_runs(work, stores)
    inside_all = stores_inside_runs(own, stores)
    gaps = read_gaps(work_reads, work)
    doubled = writes_behind_open_writes(own)
    waited = len(gaps)
    status_aw = min((write["presented"] for write in aws
                     if write["range"][0] <= end[1].status_address < write["range"][1]),
                    default=None)
    late = [write for write in own if write["b"] is None
            or status_aw is None or write["b"] >= status_aw]
    for write in late[:4]:
        env.error(f"{label}: write 0x{write['range'][0]:x} had its B at cycle {write['b']}, "
                  f"status AW at cycle {status_aw}")
    if not inside:
        env.error(f"{label}: no store of another job slot landed inside a workspace write run")
    if not waited:
        env.error(f"{label}: no workspace read of a block whose write was held, so the case "
                  f"was not reached")
    print(f"STOP_STORE_BEHIND_PASS build={build.name} keyswitch_cycles={end[3] - since} "
          f"keyswitch_writes={len(own)} stores={len(stores)} stores_inside_work_runs={inside} "
          f"stores_inside_runs={inside_all} work_reads={len(work_reads)} "
          f"reads_behind_held_writes={waited} closest_after_b={gaps[:4]} "
          f"writes_behind_open_writes={doubled} "
          f"order_violations={env.order.violations}")
    await env.check_registers()
    await env.finish()


# Sliced BCONV shapes (source limbs, output limbs): the last slice reads each partial sum
# back after the slice before it wrote it
SLICED_SHAPES = [(17, 1), (17, 4), (18, 3)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_behind_held_write(dut):
    """Sliced BCONVs whose partial sums are read back while their writes' B are held.

    Every destination write's B comes 600 cycles late, and an NTT context runs
    alongside. No read of a destination block may be presented before the B of
    that block's write, and every result must be exact.
    """
    env = Env(dut, 912)
    await env.start(AxiProfile.fixed(PASS_LATENCY))
    build = env.build
    builder = Builder(build, 912)
    params = make_params(build, 12, 20, 4, plain_t=PLAIN_T)
    slot = builder.slot(params)
    destinations = []
    for limbs, outputs in SLICED_SHAPES:
        builder.new_phase({VICTIM: slot, NTT_CTX: slot})
        values = builder.residues(params, limbs)
        source = builder.place(values)
        table = builder.place(bconv_table(params, 0, limbs, 20, outputs))
        destination = builder.reserve(12, outputs)
        destinations.append((destination, destination + outputs * limb_bytes(12)))
        builder.add(VICTIM, descriptor(d.OP_BCONV, limbs, source, table, destination,
                                       galois=d.bconv_galois(0, 20), alpha=outputs),
                    check=check_bconv(params, values, destination, 0, 20, outputs),
                    name=f"bconv l={limbs} m={outputs}")
        background(builder, params, NTT_CTX, 2)
    await prepare(env, builder.plan)
    await env.write(b.REG_PF_MODE, 2)
    for low, high in destinations:
        env.delay_ranges.append((low, high, HELD_B_CYCLES))
    env.order.logging = True
    figures = []
    for phase, span, (limbs, outputs) in zip(builder.plan.phases, destinations, SLICED_SHAPES):
        since = env.cycle
        label = f"sliced BCONV l={limbs} m={outputs} with held B"
        await ops_run_phase(env, phase, ops_phase_cycles(build, builder.plan, phase), label)
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
        writes = [write for write in env.order.aw_log
                  if write["presented"] >= since and overlaps(write["range"], span)]
        reads = [read for read in env.order.ar_log
                 if read["presented"] >= since and overlaps(read["range"], span)]
        gaps = read_gaps(reads, writes)
        figures.append((limbs, outputs, len(writes), len(reads), len(gaps), gaps[:4]))
        if not gaps:
            env.error(f"{label}: no read of a destination block whose write was held")
    print(f"STOP_READ_BEHIND_WRITE build={build.name} shapes="
          + " ".join(f"l={limbs},m={outputs}:writes={writes},reads={reads},"
                     f"behind_held={behind},closest_after_b={closest}"
                     for limbs, outputs, writes, reads, behind, closest in figures))
    await env.finish()

