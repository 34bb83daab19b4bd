"""cocotb tests of agt_strm against the memory formats of the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from strm_env import TASK_LOAD, TASK_STORE, Env, Task
from strm_model import BLOCK, limb_blocks, limb_bytes, limb_rows

CAUSE_NONE = 0x00
CAUSE_READ = 0x06
CAUSE_WRITE = 0x07
CAUSE_KILL = 0x0C
PF_OFF = 0
PF_DEGREE_ONE = 1
PF_ADAPTIVE = 2


async def start(dut, seed, pf_mode=PF_DEGREE_ONE):
    random.seed(seed)
    env = Env(dut)
    env.reset_inputs()
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    env.in_reset = True
    cocotb.start_soon(env.run())
    await ClockCycles(dut.clk_i, 6)
    dut.rst_ni.value = 1
    env.in_reset = False
    dut.pf_mode_i.value = pf_mode
    await ClockCycles(dut.clk_i, 2)
    return env


async def restart(env, pf_mode):
    """Reset the unit and the memory and scratchpad models together."""
    dut = env.dut
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    env.in_reset = True
    env.reset_inputs()
    for port in env.axi:
        port.reset()
    env.spad.reset()
    env.task_queues = [type(q)() for q in env.task_queues]
    env.task_offer = [None] * env.seqs
    await ClockCycles(dut.clk_i, 4)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.pf_mode_i.value = pf_mode
    env.in_reset = False
    env.dones.clear()


async def wait_until(env, predicate, limit, what):
    for _ in range(limit):
        if predicate():
            return
        await ClockCycles(env.dut.clk_i, 1)
    raise AssertionError(f"watchdog: {what} not done after {limit} cycles")


async def wait_dones(env, count, limit=200000):
    await wait_until(env, lambda: len(env.dones) >= count, limit, f"{count} completions")


async def wait_quiet(env, limit=20000):
    await wait_until(env, lambda: env.idle() and env.busy() == (0, 0), limit, "drain")


def random_limb(n):
    return [random.getrandbits(36) for _ in range(n)]


class Limb:
    """A limb placed in memory with its expected rows."""

    def __init__(self, env, log_n, addr, coefs=None):
        self.n = 1 << log_n
        self.log_n = log_n
        self.addr = addr
        self.coefs = coefs if coefs is not None else random_limb(self.n)
        self.raw = limb_bytes(self.coefs)
        self.rows = limb_rows(self.coefs, env.width)
        self.blocks = limb_blocks(self.n)

    def place(self, env):
        env.mem.load(self.addr, self.raw)

    @property
    def end(self):
        return self.addr + (self.blocks - 1) * BLOCK


def load_task(limb, dst_row, job=0, ctx=1, epoch=1, tag=0, oper_end=None):
    return Task(TASK_LOAD, job, ctx, epoch, tag, limb.log_n, limb.addr,
                limb.end if oper_end is None else oper_end, dst_row=dst_row)


def store_task(limb, src_row, addr, job=0, tag=0):
    return Task(TASK_STORE, job, 1, 1, tag, limb.log_n, addr, addr, src_row=src_row)


def check_rows(env, limb, base):
    for index, expected in enumerate(limb.rows):
        got = env.spad.rows.get(base + index)
        assert got == expected, f"row {index} of limb at {limb.addr:#x} differs"


def check_memory(env, addr, raw):
    got = bytes(env.mem.data[addr : addr + len(raw)])
    if got != raw:
        first = next(i for i in range(len(raw)) if got[i] != raw[i])
        raise AssertionError(f"memory at {addr:#x} differs from byte {first}")


def check_done(done, tag, err=0, cause=CAUSE_NONE, err_addr=None):
    assert done.tag == tag, f"completion tag {done.tag}, expected {tag}"
    assert done.err == err, f"tag {tag}: err {done.err}, expected {err}"
    assert done.cause == cause, f"tag {tag}: cause {done.cause:#x}, expected {cause:#x}"
    if err_addr is not None:
        assert done.err_addr == err_addr, f"tag {tag}: err_addr {done.err_addr:#x}"


@cocotb.test()
async def load_store_every_n(dut):
    """LOAD and STORE of one limb at every N of the build."""
    env = await start(dut, 1)
    base = 0x100000
    for log_n in range(12, env.log_n_max + 1):
        limb = Limb(env, log_n, base)
        limb.place(env)
        rows = len(limb.rows)
        env.spad.expect(256, rows)
        tag = 2 * (log_n - 12)
        env.task_queues[0].append(load_task(limb, 256, tag=tag))
        await wait_dones(env, tag + 1)
        check_done(env.dones[-1], tag)
        check_rows(env, limb, 256)

        out = 0x800000 + 0x40000 * (log_n - 12)
        env.task_queues[0].append(store_task(limb, 256, out, tag=tag + 1))
        await wait_dones(env, tag + 2)
        check_done(env.dones[-1], tag + 1)
        check_memory(env, out, limb.raw)
        await wait_quiet(env)
        env.spad.expect_rot.clear()


def blocks_read(env, first, count):
    """Read bursts per block of a range, counted at the AR handshakes."""
    hits = [0] * count
    for _, _, addr, beats in env.mem.reads:
        index = (addr - first) // BLOCK
        if beats > 1 and 0 <= index < count:
            hits[index] += 1
    return hits


@cocotb.test()
async def streams_at_once(dut):
    """A LOAD and a STORE on every sequencer at the same time."""
    env = await start(dut, 2, PF_ADAPTIVE)
    log_ns = list(range(12, env.log_n_max + 1))
    expected = []
    for seq in range(env.seqs):
        log_n = log_ns[seq % len(log_ns)]
        limb = Limb(env, log_n, 0x100000 + seq * 0x80000)
        limb.place(env)
        src = Limb(env, log_n, 0)
        dst_row = 512 * seq
        src_row = 512 * seq + 256
        env.spad.expect(dst_row, len(limb.rows))
        env.spad.place(src_row, src.rows)
        out = 0x800000 + seq * 0x80000
        env.task_queues[seq].append(load_task(limb, dst_row, job=seq, ctx=seq, tag=2 * seq))
        env.task_queues[seq].append(store_task(src, src_row, out, job=seq, tag=2 * seq + 1))
        expected.append((limb, dst_row, src, out))
    await wait_dones(env, 2 * env.seqs)
    for done in env.dones:
        check_done(done, done.tag)
    for limb, dst_row, src, out in expected:
        check_rows(env, limb, dst_row)
        check_memory(env, out, src.raw)
    for seq in range(env.seqs):
        env.job_end = seq
        await ClockCycles(dut.clk_i, 1)
    await wait_quiet(env)


@cocotb.test()
async def descriptor_fetch_and_status(dut):
    """Descriptor reads in order, status write-backs with only bytes 56 to 63 enabled."""
    env = await start(dut, 3)
    ring = 0x300000
    lines = [ring + 64 * i for i in range(0, 40, 3)]
    descs = {}
    for addr in lines:
        value = random.getrandbits(512)
        env.mem.write_beat(addr, value, (1 << 64) - 1)
        descs[addr] = value
    for ctx, addr in enumerate(lines):
        env.dfetch_queue.append((ctx, addr))
    await wait_until(env, lambda: len(env.dfetch_rsps) == len(lines), 20000, "descriptor fetches")
    for ctx, addr in enumerate(lines):
        rsp = env.dfetch_rsps[ctx]
        assert rsp == (ctx, descs[addr], 0), f"descriptor {ctx} at {addr:#x} differs"

    # Status write-backs, then fetches of the same lines behind them
    statuses = {}
    for ctx, addr in enumerate(lines[:6]):
        status = random.getrandbits(64)
        statuses[addr] = status
        env.swb_queue.append((ctx, addr, status))
        env.dfetch_queue.append((ctx, addr))
    await wait_until(env, lambda: len(env.swb_rsps) == 6, 20000, "status write-backs")
    await wait_until(env, lambda: len(env.dfetch_rsps) == len(lines) + 6, 20000, "refetches")
    for ctx, addr in enumerate(lines[:6]):
        assert env.swb_rsps[ctx] == (ctx, 0)
        raw = bytes(env.mem.data[addr : addr + 64])
        old = descs[addr].to_bytes(64, "little")
        assert raw[:56] == old[:56], f"status write at {addr:#x} touched bytes 0 to 55"
        assert int.from_bytes(raw[56:], "little") == statuses[addr], f"status at {addr:#x}"

    # Error responses
    bad = ring + 0x4000
    env.mem.read_errors.add(bad >> 10)
    env.mem.write_errors.add(bad >> 10)
    env.dfetch_queue.append((5, bad))
    env.swb_queue.append((6, bad + 64, 1))
    await wait_until(env, lambda: len(env.swb_rsps) == 7, 20000, "failing write-back")
    await wait_until(env, lambda: len(env.dfetch_rsps) == len(lines) + 7, 20000, "failing fetch")
    assert env.dfetch_rsps[-1][0] == 5 and env.dfetch_rsps[-1][2] == 1
    assert env.swb_rsps[-1] == (6, 1)
    await wait_quiet(env)


@cocotb.test()
async def identical_operands(dut):
    """Two streams of one job on the same operand each complete (squaring case)."""
    env = await start(dut, 4, PF_ADAPTIVE)
    streams = min(env.seqs, 2)
    for round_index, log_n in enumerate((12, 13)):
        limb = Limb(env, log_n, 0x100000 + round_index * 0x40000)
        limb.place(env)
        for seq in range(streams):
            dst_row = 1024 * seq + 512 * round_index
            env.spad.expect(dst_row, len(limb.rows))
            env.task_queues[seq].append(load_task(limb, dst_row, job=0, tag=10 * round_index + seq))
        await wait_dones(env, streams * (round_index + 1), 50000)
        for seq in range(streams):
            check_rows(env, limb, 1024 * seq + 512 * round_index)
    for done in env.dones:
        check_done(done, done.tag)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def write_drops_prefetch(dut):
    """A STORE to a block an earlier stream prefetched, then a LOAD of it sees the new data."""
    env = await start(dut, 5, PF_DEGREE_ONE)
    first = Limb(env, 12, 0x100000)
    second = Limb(env, 12, first.addr + first.blocks * BLOCK)
    first.place(env)
    second.place(env)
    env.spad.expect(0, len(first.rows))
    env.task_queues[0].append(load_task(first, 0, oper_end=second.end, tag=1))
    await wait_dones(env, 1)
    check_done(env.dones[0], 1)
    await ClockCycles(dut.clk_i, 400)
    prefetched = blocks_read(env, second.addr, second.blocks)
    assert prefetched[0] == 1, "the first stream did not prefetch past its limb"

    fresh = Limb(env, 12, second.addr)
    env.spad.place(1024, fresh.rows)
    env.task_queues[0].append(store_task(fresh, 1024, second.addr, tag=2))
    await wait_dones(env, 2)
    check_done(env.dones[1], 2)
    env.spad.expect(2048, len(fresh.rows))
    env.task_queues[0].append(load_task(second, 2048, tag=3))
    await wait_dones(env, 3)
    check_done(env.dones[2], 3)
    check_rows(env, fresh, 2048)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def read_waits_for_write_response(dut):
    """A LOAD of a block whose write has no B yet waits for the B and sees the new data."""
    env = await start(dut, 6, PF_ADAPTIVE)
    env.knobs.write_latency = (250, 400)
    old = Limb(env, 12, 0x200000)
    old.place(env)
    fresh = Limb(env, 12, old.addr)
    env.spad.place(1024, fresh.rows)
    env.task_queues[0].append(store_task(fresh, 1024, old.addr, tag=1))

    def all_addresses_sent():
        sent = {addr for _, _, addr, beats in env.aw_log if beats > 1}
        return len(sent) == old.blocks

    await wait_until(env, all_addresses_sent, 20000, "write addresses")
    assert not env.dones, "store finished before its B responses"
    env.spad.expect(0, len(old.rows))
    env.task_queues[1 % env.seqs].append(load_task(old, 0, tag=2))
    await wait_dones(env, 2)
    for done in env.dones:
        check_done(done, done.tag)
    check_rows(env, fresh, 0)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def read_and_write_errors(dut):
    """SLVERR on a demand read, on a prefetched block and on a write."""
    env = await start(dut, 7, PF_DEGREE_ONE)
    limb = Limb(env, 13, 0x100000)
    limb.place(env)
    bad = limb.addr + 5 * BLOCK
    env.mem.read_errors.add(bad >> 10)
    env.spad.expect(0, len(limb.rows))
    env.task_queues[0].append(load_task(limb, 0, tag=1))
    await wait_dones(env, 1)
    check_done(env.dones[0], 1, 1, CAUSE_READ, bad)
    env.job_end = 0
    await wait_quiet(env)

    # An error on a block that was only prefetched faults nobody
    first = Limb(env, 12, 0x200000)
    second = Limb(env, 12, first.addr + first.blocks * BLOCK)
    first.place(env)
    second.place(env)
    env.mem.read_errors.add(second.addr >> 10)
    env.task_queues[0].append(load_task(first, 0, oper_end=second.end, tag=2))
    await wait_dones(env, 2)
    check_done(env.dones[1], 2)
    check_rows(env, first, 0)
    env.task_queues[0].append(load_task(second, 256, oper_end=second.end, tag=3))
    await wait_dones(env, 3)
    check_done(env.dones[2], 3, 1, CAUSE_READ, second.addr)
    env.job_end = 0
    await wait_quiet(env)

    # Write error
    src = Limb(env, 12, 0)
    env.spad.place(512, src.rows)
    out = 0x400000
    env.mem.write_errors.add((out >> 10) + 7)
    env.task_queues[0].append(store_task(src, 512, out, tag=4))
    await wait_dones(env, 4)
    check_done(env.dones[3], 4, 1, CAUSE_WRITE, out + 7 * BLOCK)
    await wait_quiet(env)


@cocotb.test()
async def abort_mid_stream(dut):
    """Abort during a LOAD and a STORE drains everything and leaves no slot behind."""
    env = await start(dut, 8, PF_ADAPTIVE)
    log_n = env.log_n_max
    limb = Limb(env, log_n, 0x100000)
    limb.place(env)
    src = Limb(env, log_n, 0)
    env.spad.place(2048, src.rows)
    env.spad.expect(0, len(limb.rows))
    seq_store = 1 % env.seqs
    env.task_queues[0].append(load_task(limb, 0, job=0, tag=1))
    env.task_queues[seq_store].append(store_task(src, 2048, 0x800000, job=0, tag=2))
    await ClockCycles(dut.clk_i, 300)
    assert not env.dones, "tasks ended before the abort"
    env.abort = 1
    await wait_dones(env, 2, 20000)
    for done in env.dones:
        check_done(done, done.tag, 1, CAUSE_KILL)

    # A task that arrives while the abort is high ends at once
    env.task_queues[0].append(load_task(limb, 0, job=0, tag=3))
    await wait_dones(env, 3, 2000)
    check_done(env.dones[2], 3, 1, CAUSE_KILL)
    await wait_until(env, env.idle, 20000, "memory traffic after abort")
    env.abort = 0
    env.job_end = 0
    await wait_quiet(env)

    # The next job runs normally
    env.task_queues[0].append(load_task(limb, 0, job=0, tag=4))
    await wait_dones(env, 4)
    check_done(env.dones[3], 4)
    check_rows(env, limb, 0)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def job_end_drops_prefetch(dut):
    """Prefetched slots left unclaimed at the end of a job are freed by its job end."""
    env = await start(dut, 9, PF_ADAPTIVE)
    limbs = [Limb(env, 12, 0x100000 + i * 18 * BLOCK) for i in range(3)]
    for limb in limbs:
        limb.place(env)
    env.spad.expect(0, len(limbs[0].rows))
    env.task_queues[0].append(load_task(limbs[0], 0, oper_end=limbs[2].end, tag=1))
    await wait_dones(env, 1)
    await ClockCycles(dut.clk_i, 400)
    assert env.busy()[0] > 0, "no prefetched slot left to drop"
    env.job_end = 0
    await wait_quiet(env)


async def run_load_sequence(env, plan, seqs):
    """Each sequencer loads its list of (limb, oper_end) in order; returns read bursts."""
    start_reads = len(env.mem.reads)
    start_dones = len(env.dones)
    count = 0
    for seq in range(seqs):
        for index, (limb, oper_end) in enumerate(plan[seq]):
            env.task_queues[seq].append(load_task(limb, 1024 * seq + 256 * (index % 2),
                                                  job=seq, ctx=seq, oper_end=oper_end, tag=index))
            count += 1
    await wait_dones(env, start_dones + count, 400000)
    for done in env.dones[start_dones:]:
        check_done(done, done.tag)
    bursts = sum(1 for _, _, _, beats in env.mem.reads[start_reads:] if beats > 1)
    for seq in range(seqs):
        env.job_end = seq
        await ClockCycles(env.dut.clk_i, 1)
    await wait_quiet(env)
    return bursts


def short_stream_plan(env, seed):
    """Random limbs of three-limb polynomials at N = 2^12, several per sequencer."""
    rng = random.Random(seed)
    plan = []
    for seq in range(env.seqs):
        streams = []
        for poly in range(3):
            base = 0x100000 + (seq * 8 + poly) * 0x10000
            limbs = [Limb(env, 12, base + i * 18 * BLOCK, coefs=[0] * 4096) for i in range(3)]
            for index in rng.sample(range(3), 2):
                streams.append((limbs[index], limbs[2].end))
        plan.append(streams)
    return plan


@cocotb.test()
async def prefetch_traffic(dut):
    """Read traffic of degree-one and adaptive prefetching, and prefetch efficiency."""
    results = {}
    env = await start(dut, 10, PF_OFF)
    for mode in (PF_OFF, PF_DEGREE_ONE, PF_ADAPTIVE):
        await restart(env, mode)
        env.mem.reads.clear()
        plan = short_stream_plan(env, 77)
        demanded = sum(limb.blocks for streams in plan for limb, _ in streams)
        bursts = await run_load_sequence(env, plan, env.seqs)

        # One long polynomial, as key-switching streams read their keys
        long_limbs = [Limb(env, 12, 0x600000 + i * 18 * BLOCK, coefs=[0] * 4096)
                      for i in range(8)]
        issued_before = env.pf_issued
        claimed_before = env.pf_claimed
        long_plan = [[(limb, long_limbs[-1].end) for limb in long_limbs]]
        await run_load_sequence(env, long_plan, 1)
        issued = env.pf_issued - issued_before
        claimed = env.pf_claimed - claimed_before
        results[mode] = (bursts, demanded, issued, claimed)
        efficiency = claimed / issued if issued else 0.0
        dut._log.info(
            "PREFETCH mode=%d short_bursts=%d demanded=%d long_prefetches=%d claimed=%d "
            "efficiency=%.3f", mode, bursts, demanded, issued, claimed, efficiency)
    base = results[PF_DEGREE_ONE][0]
    added = results[PF_ADAPTIVE][0] / base - 1.0
    dut._log.info("PREFETCH_TRAFFIC adaptive_over_degree_one=%+.3f", added)
    assert results[PF_OFF][0] == results[PF_OFF][1], "traffic without prefetch differs from demand"
    assert added <= 0.10, f"adaptive adds {added:.1%} read traffic over degree one"
    bursts, demanded, issued, claimed = results[PF_ADAPTIVE]
    assert issued and claimed / issued >= 0.9, "adaptive prefetch efficiency below 90%"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with memory models reset alongside, then a LOAD in the first cycle after."""
    env = await start(dut, 11, PF_ADAPTIVE)
    limb = Limb(env, env.log_n_max, 0x100000)
    limb.place(env)
    src = Limb(env, env.log_n_max, 0)
    env.spad.place(2048, src.rows)
    env.spad.expect(0, len(limb.rows))
    env.task_queues[0].append(load_task(limb, 0, tag=1))
    env.task_queues[1 % env.seqs].append(store_task(src, 2048, 0x800000, tag=2))
    await ClockCycles(dut.clk_i, 250)
    await restart(env, PF_ADAPTIVE)
    env.task_queues[0].append(load_task(limb, 0, tag=3))
    await wait_dones(env, 1)
    check_done(env.dones[0], 3)
    check_rows(env, limb, 0)
    env.job_end = 0
    await wait_quiet(env)


@cocotb.test()
async def stream_rate(dut):
    """Beats per cycle of LOADs and STOREs at the largest N with 200-cycle memory latency."""
    env = await start(dut, 12, PF_ADAPTIVE)
    knobs = env.knobs
    knobs.read_latency = (200, 200)
    knobs.write_latency = (200, 200)
    knobs.r_gap = 0.0
    knobs.ar_ready = knobs.aw_ready = knobs.w_ready = 1.0
    knobs.spad_ready = knobs.done_ready = 1.0
    log_n = env.log_n_max
    streams = min(env.seqs, 2)
    rates = {}
    for op in ("load", "store"):
        begin = env.cycle
        count = len(env.dones)
        beats = 0
        for seq in range(streams):
            limb = Limb(env, log_n, 0x100000 + seq * 0x80000, coefs=[seq] * (1 << log_n))
            beats += limb.blocks * 16
            if op == "load":
                limb.place(env)
                env.task_queues[seq].append(load_task(limb, 1024 * seq, job=seq, tag=seq))
            else:
                env.spad.place(1024 * seq, limb.rows)
                env.task_queues[seq].append(
                    store_task(limb, 1024 * seq, 0x800000 + seq * 0x80000, job=seq, tag=seq))
        await wait_dones(env, count + streams)
        cycles = env.cycle - begin
        rates[op] = beats / cycles
        dut._log.info("STRM_RATE %s streams=%d beats=%d cycles=%d beats_per_cycle=%.2f ports=%d",
                      op, streams, beats, cycles, rates[op], env.ports)
        for seq in range(streams):
            env.job_end = seq
            await ClockCycles(dut.clk_i, 1)
        await wait_quiet(env)


@cocotb.test()
async def random_mix(dut):
    """Random LOADs, STOREs, fetches, write-backs, errors and aborts on every sequencer."""
    env = await start(dut, 13, PF_ADAPTIVE)
    rng = random.Random(1313)
    ring = 0x1F00000
    for round_index in range(4):
        await restart(env, rng.choice((PF_OFF, PF_DEGREE_ONE, PF_ADAPTIVE)))
        env.mem.read_errors.clear()
        env.mem.write_errors.clear()
        expected = {}
        aborted = set()
        for seq in range(env.seqs):
            region = 0x100000 + (round_index * env.seqs + seq) * 0x100000
            for index in range(3):
                log_n = rng.choice((12, 13))
                tag = 16 * seq + index
                rows = 128 * index + 512 * seq
                if rng.random() < 0.5:
                    limb = Limb(env, log_n, region + index * 0x20000)
                    limb.place(env)
                    env.spad.expect(rows, len(limb.rows))
                    bad = None
                    if rng.random() < 0.15:
                        bad = limb.addr + rng.randrange(limb.blocks) * BLOCK
                        env.mem.read_errors.add(bad >> 10)
                    oper_end = limb.end + rng.choice((0, 3 * BLOCK))
                    env.task_queues[seq].append(
                        load_task(limb, rows, job=seq, ctx=seq, oper_end=oper_end, tag=tag))
                    expected[(seq, tag)] = ("load", limb, rows, bad)
                else:
                    limb = Limb(env, log_n, 0)
                    env.spad.place(rows, limb.rows)
                    out = region + 0x80000 + index * 0x20000
                    bad = None
                    if rng.random() < 0.15:
                        bad = out + rng.randrange(limb.blocks) * BLOCK
                        env.mem.write_errors.add(bad >> 10)
                    env.task_queues[seq].append(store_task(limb, rows, out, job=seq, tag=tag))
                    expected[(seq, tag)] = ("store", limb, out, bad)
        for line in range(6):
            addr = ring + 64 * (7 * line + round_index)
            env.dfetch_queue.append((line, addr))
            env.swb_queue.append((line, ring + 0x8000 + 64 * line, line))

        victim = rng.randrange(env.seqs)
        await ClockCycles(dut.clk_i, rng.randrange(200, 900))
        env.abort = 1 << victim
        await wait_until(env, lambda: not env.task_queues[victim]
                         and env.task_offer[victim] is None, 20000, "aborted tasks")
        await wait_dones(env, len(expected), 300000)
        env.abort = 0
        aborted.add(victim)

        for done in env.dones:
            seq = done.job
            kind, limb, where, bad = expected[(seq, done.tag)]
            if seq in aborted and done.cause == CAUSE_KILL:
                continue
            if bad is not None and done.err:
                check_done(done, done.tag, 1, CAUSE_READ if kind == "load" else CAUSE_WRITE, bad)
                continue
            check_done(done, done.tag)
            if kind == "load":
                check_rows(env, limb, where)
            else:
                check_memory(env, where, limb.raw)
        await wait_until(env, lambda: len(env.swb_rsps) >= 6 * (round_index + 1), 20000, "swb")
        await wait_until(env, lambda: len(env.dfetch_rsps) >= 6 * (round_index + 1), 20000, "fetch")
        for seq in range(env.seqs):
            env.job_end = seq
            await ClockCycles(dut.clk_i, 1)
        await wait_quiet(env)


@cocotb.test()
async def eviction_under_pressure(dut):
    """Demand misses evict the oldest unclaimed prefetched slots when none is free."""
    env = await start(dut, 14, PF_ADAPTIVE)
    env.knobs.read_latency = (60, 120)
    env.knobs.spad_ready = 0.3
    poly = [Limb(env, 13, 0x100000 + i * 36 * BLOCK) for i in range(8)]
    for limb in poly:
        limb.place(env)
    others = [Limb(env, 13, 0x800000 + i * 0x40000) for i in range(3 * env.seqs)]
    for limb in others:
        limb.place(env)
    count = 0

    # Short jobs whose prefetch runs pass their limb ends leave unclaimed slots
    # behind until the final job end, so the ports run full once every stream
    # is at its slot limit
    short = [Limb(env, 12, 0x400000 + i * 64 * BLOCK) for i in range(6)]
    for index, limb in enumerate(short):
        limb.place(env)
        env.spad.expect(512, len(limb.rows))
        env.task_queues[0].append(load_task(limb, 512, oper_end=limb.addr + 64 * BLOCK,
                                            tag=50 + index))
        count += 1
    await wait_dones(env, count)
    await ClockCycles(dut.clk_i, 300)
    assert env.busy()[0] > 0, "no prefetched slot left over"

    for index, limb in enumerate(poly[:4]):
        env.spad.expect(256 * (index % 2), len(limb.rows))
        env.task_queues[0].append(load_task(limb, 256 * (index % 2), oper_end=poly[-1].end,
                                            tag=index))
        count += 1
    for index, limb in enumerate(others):
        seq = 1 + index % max(env.seqs - 1, 1) if env.seqs > 1 else 0
        rows = 1024 + 256 * seq
        env.spad.expect(rows, len(limb.rows))
        env.task_queues[seq].append(load_task(limb, rows, job=seq, ctx=seq, tag=100 + index))
        count += 1
    await wait_dones(env, count, 400000)
    for done in env.dones:
        check_done(done, done.tag)
    dut._log.info("EVICTIONS %d prefetches=%d claimed=%d", env.evictions, env.pf_issued,
                  env.pf_claimed)
    assert env.evictions > 0, "no eviction happened"
    for seq in range(env.seqs):
        env.job_end = seq
        await ClockCycles(dut.clk_i, 1)
    await wait_quiet(env)
