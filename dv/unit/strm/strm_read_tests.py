"""cocotb tests of the pass read streams against the memory format of the specification."""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from strm_model import BLOCK, COEF_W
from strm_pass_tests import GROUP_BLOCKS, PassDriver, Stream, ends_of
from strm_tests import (PF_ADAPTIVE, Limb, check_done, check_rows, load_task, start, wait_dones,
                        wait_quiet, wait_until)

PULL_PORTS = 2


def read_stream(env, job, sid, addr, groups, cap, ctx=1, epoch=1):
    """A read stream whose coefficients are placed in memory before it opens."""
    stream = Stream(env, job, sid, addr, GROUP_BLOCKS * groups)
    stream.write = 0
    stream.cap = cap
    stream.ctx = ctx
    stream.epoch = epoch
    env.mem.load(addr, stream.raw)
    return stream


def write_stream(env, job, sid, addr, groups):
    stream = Stream(env, job, sid, addr, GROUP_BLOCKS * groups)
    stream.write = 1
    return stream


class Pass:
    """One ALU pass that pulls one or two read streams in step."""

    def __init__(self, streams, result=None):
        self.streams = streams
        self.result = result
        self.count = len(streams[0].vectors)
        self.got = [[] for _ in streams]
        self.cycles = []
        self.taken = 0


class PullDriver(PassDriver):
    """Pulls read streams the way agt_alu does and feeds write streams from them.

    A pull port raises its request while its hold register is empty and keeps it
    until the vector arrives. A chunk goes once every stream of the pass has its
    vector in hold, and a pass with a write stream sends its first operand on."""

    def __init__(self, env):
        super().__init__(env)
        self.passes = deque()
        self.finished = []
        self.hold = [None] * PULL_PORTS
        self.take_rate = 1.0
        self.discards = deque()
        self.pulled_cycles = []
        cocotb.start_soon(self.pull_run())

    def run_pass(self, streams, result=None):
        work = Pass(streams, result)
        self.passes.append(work)
        if result is not None:
            result.vectors = []
        return work

    def discard(self, job, sids):
        self.discards.append((job, sum(1 << sid for sid in sids)))

    async def pull_run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.env.in_reset:
                dut.pull_valid.value = 0
                dut.discard_valid.value = 0
                self.hold = [None] * PULL_PORTS
                continue
            work = self.passes[0] if self.passes else None
            if work is not None and not all(stream.opened for stream in work.streams):
                work = None
            if work is not None and work.result is not None and not work.result.opened:
                work = None
            valid = [0] * PULL_PORTS
            jobs = [0] * PULL_PORTS
            sids = [0] * PULL_PORTS
            if work is not None:
                for port, stream in enumerate(work.streams):
                    if self.hold[port] is None and work.taken < work.count:
                        valid[port] = 1
                        jobs[port] = stream.job
                        sids[port] = stream.sid
            dut.pull_valid.value = sum(bit << port for port, bit in enumerate(valid))
            dut.pull_job.value = sum(job << (port * self.env.job_w) for port, job in enumerate(jobs))
            dut.pull_sid.value = sum(sid << (port * 3) for port, sid in enumerate(sids))
            discard = self.discards[0] if self.discards else None
            dut.discard_valid.value = int(discard is not None)
            if discard is not None:
                dut.discard_job.value = discard[0]
                dut.discard_sids.value = discard[1]
            await ReadOnly()
            cycle = self.env.cycle
            if discard is not None and int(dut.discard_ready.value):
                self.discards.popleft()
            arrived = int(dut.rvec_valid.value)
            bits = len(dut.rvec_data) // PULL_PORTS
            for port in range(PULL_PORTS):
                if not (arrived >> port) & 1:
                    continue
                assert valid[port], f"pull port {port}: vector without a pull"
                job = (int(dut.rvec_job.value) >> (port * self.env.job_w)) & ((1 << self.env.job_w) - 1)
                sid = (int(dut.rvec_sid.value) >> (port * 3)) & 7
                assert (job, sid) == (jobs[port], sids[port]), \
                    f"pull port {port}: vector of {job}/{sid} for a pull of {jobs[port]}/{sids[port]}"
                data = (int(dut.rvec_data.value) >> (port * bits)) & ((1 << bits) - 1)
                err = (int(dut.rvec_err.value) >> port) & 1
                self.hold[port] = (data, err)
            if work is None:
                continue
            ports = len(work.streams)
            if all(self.hold[port] is not None for port in range(ports)) and \
                    random.random() < self.take_rate:
                for port in range(ports):
                    work.got[port].append(self.hold[port])
                    self.hold[port] = None
                work.cycles.append(cycle)
                if work.result is not None:
                    data, err = work.got[0][-1]
                    work.result.vectors.append(data)
                    self.vectors.append((work.result, data, int(work.taken == work.count - 1), err))
                work.taken += 1
                if work.taken == work.count:
                    self.passes.popleft()
                    self.finished.append(work)


def check_exact(work):
    for port, stream in enumerate(work.streams):
        got = work.got[port]
        assert len(got) == len(stream.vectors), f"stream {stream.sid}: {len(got)} vectors"
        for index, (data, err) in enumerate(got):
            assert not err, f"stream {stream.job}/{stream.sid}: err on vector {index}"
            assert data == stream.vectors[index], \
                f"stream {stream.job}/{stream.sid}: vector {index} differs from memory"


def check_err_suffix(work, port, last_good):
    """Vectors up to last_good may be exact, and from the first err on every vector is a
    zero vector with err set."""
    stream = work.streams[port]
    got = work.got[port]
    assert len(got) == len(stream.vectors)
    first_err = next((index for index, (_, err) in enumerate(got) if err), len(got))
    assert first_err <= last_good + 1, \
        f"stream {stream.sid}: first err vector {first_err}, expected by {last_good + 1}"
    for index, (data, err) in enumerate(got):
        if index < first_err:
            assert data == stream.vectors[index], f"stream {stream.sid}: vector {index} differs"
        else:
            assert err and data == 0, f"stream {stream.sid}: vector {index} after an err not zero"
    return first_err


def check_end(driver, stream, err=0, err_addr=0, after=None):
    ends = ends_of(driver, stream.job, stream.sid)
    assert len(ends) == 1, f"stream {stream.job}/{stream.sid}: {len(ends)} end records"
    index = driver.ends.index(ends[0])
    cycle, _, _, end_err = ends[0]
    assert end_err == err, f"stream {stream.job}/{stream.sid}: end err {end_err}, expected {err}"
    if err:
        assert driver.end_addrs[index] == err_addr, \
            f"stream {stream.sid}: err_addr {driver.end_addrs[index]:#x}, expected {err_addr:#x}"
    if after is not None:
        assert cycle > after, f"stream {stream.job}/{stream.sid}: end before its last vector"


async def drain(env):
    await wait_quiet(env)
    assert env.busy() == (0, 0), f"slots or write entries left: {env.busy()}"
    assert int(env.dut.read_claimed.value) == 0


def vector_block(stream, index):
    """Last block that vector index of a stream touches."""
    bits = (index + 1) * stream.lanes * COEF_W
    return (bits - 1) // (BLOCK * 8)


async def watch_caps(env, limit, log):
    """Record the most blocks any read stream holds on a port, in every cycle."""
    while True:
        await ReadOnly()
        value = int(env.dut.read_held_max.value)
        log.append(value)
        assert value <= limit, f"read stream holds {value} blocks on a port, cap {limit}"
        await FallingEdge(env.dut.clk_i)


@cocotb.test()
async def read_streams_exact(dut):
    """Read streams of both job slots, one pass after another with one or two streams,
    under random latency and AXI backpressure. Every vector equals memory, every stream
    ends once after its last vector, and no slot is left."""
    env = await start(dut, 81)
    driver = PullDriver(env)
    driver.take_rate = 0.9
    jobs = min(env.jobs, 2)
    base = 0x100000
    works = []
    for index, groups in enumerate((1, 2, 1, 4, 1, 2)):
        job = index % jobs
        first = read_stream(env, job, (2 * index) % 6, base, groups, 7)
        base += first.blocks * BLOCK + 0x3000
        streams = [first]
        if index % 2:
            second = read_stream(env, job, (2 * index + 1) % 6, base, groups, 7)
            base += second.blocks * BLOCK + 0x1000
            streams.append(second)
        for stream in streams:
            driver.open(stream)
        works.append(driver.run_pass(streams))
    await wait_until(env, lambda: len(driver.finished) == len(works), 400000, "passes")
    await ClockCycles(dut.clk_i, 20)
    for work in works:
        check_exact(work)
        for stream in work.streams:
            check_end(driver, stream, after=work.cycles[-1])
    await drain(env)


@cocotb.test()
async def read_streams_in_step(dut):
    """A key and an accumulator stream pulled in step at the largest N with adaptive prefetch,
    as a MAC pass does, with caps of 7 blocks per port each. Both are exact and no stream
    ever holds more than its cap."""
    env = await start(dut, 82, PF_ADAPTIVE)
    caps = []
    cocotb.start_soon(watch_caps(env, 7, caps))
    driver = PullDriver(env)
    groups = 1 << (env.log_n_max - 12)
    key = read_stream(env, 0, 0, 0x400000, groups * 2, 7)
    acc = read_stream(env, 0, 1, 0x900000, groups * 2, 7)
    driver.open(key)
    driver.open(acc)
    work = driver.run_pass([key, acc])
    await wait_until(env, lambda: work in driver.finished, 400000, "pass")
    await ClockCycles(dut.clk_i, 20)
    check_exact(work)
    check_end(driver, key, after=work.cycles[-1])
    check_end(driver, acc, after=work.cycles[-1])
    assert max(caps) == 7, f"streams held at most {max(caps)} blocks on a port"
    await drain(env)


@cocotb.test()
async def read_stream_slverr(dut):
    """SLVERR on a block in the middle of one of two streams of a pass. That stream delivers
    exact vectors up to the failed block and zero vectors with err from then on, all of
    them, and ends with err and the block's address. The other stream is exact."""
    env = await start(dut, 83)
    driver = PullDriver(env)
    good = read_stream(env, 0, 2, 0x200000, 2, 7)
    bad = read_stream(env, 0, 3, 0x300000, 2, 7)
    failed = 7
    env.mem.read_errors.add((bad.addr >> 10) + failed)
    driver.open(good)
    driver.open(bad)
    work = driver.run_pass([good, bad])
    await wait_until(env, lambda: work in driver.finished, 200000, "pass")
    await ClockCycles(dut.clk_i, 20)
    env.mem.read_errors.clear()
    last_good = next(index for index in range(bad.blocks * 64)
                     if vector_block(bad, index) >= failed) - 1
    check_err_suffix(work, 1, last_good)
    assert work.got[1][-1][1], "no err vector after the failed block"
    for index, (data, err) in enumerate(work.got[0]):
        assert not err and data == good.vectors[index], f"good stream vector {index}"
    check_end(driver, good, after=work.cycles[-1])
    check_end(driver, bad, err=1, err_addr=bad.addr + failed * BLOCK)
    await drain(env)


async def abort_mid_stream(env, how):
    dut = env.dut
    driver = PullDriver(env)
    groups = 1 << (env.log_n_max - 12)
    first = read_stream(env, 0, 4, 0x500000, groups, 7)
    second = read_stream(env, 0, 5, 0x700000, groups, 7)
    driver.open(first)
    driver.open(second)
    work = driver.run_pass([first, second])
    await wait_until(env, lambda: work.taken >= work.count // 3, 200000, "a third of the pass")
    if how == "kill":
        env.abort = 1
        await ClockCycles(dut.clk_i, 2)
        env.abort = 0
    else:
        env.job_end = 0
    at = env.cycle
    await wait_until(env, lambda: work in driver.finished, 200000, "pass")
    for port in range(2):
        check_err_suffix(work, port, work.count)
    errors = sum(1 for _, err in work.got[0] if err)
    assert errors > 0, "no err vector after the close"
    first_err = next(index for index, (_, err) in enumerate(work.got[0]) if err)
    span = work.cycles[-1] - work.cycles[first_err]
    assert span <= (work.count - first_err) + 8, \
        f"{work.count - first_err} err vectors took {span} cycles"
    assert work.cycles[first_err] - at < 200, "err vectors started late"
    await ClockCycles(dut.clk_i, 20)
    check_end(driver, first, err=1, err_addr=0)
    check_end(driver, second, err=1, err_addr=0)
    await drain(env)

    # The stream ids are free again and read exactly
    driver.ends.clear()
    driver.end_addrs.clear()
    again = read_stream(env, 0, 4, 0xA00000, 1, 7)
    driver.open(again)
    work = driver.run_pass([again])
    await wait_until(env, lambda: work in driver.finished, 100000, "pass after the close")
    await ClockCycles(dut.clk_i, 20)
    check_exact(work)
    check_end(driver, again, after=work.cycles[-1])
    await drain(env)


@cocotb.test()
async def read_stream_kill(dut):
    """A kill a third into a pass of two streams. The rest of both streams arrives as zero
    vectors with err at one per cycle, both end with err, no slot is left, and the stream
    ids then read a new stream exactly."""
    env = await start(dut, 84)
    await abort_mid_stream(env, "kill")


@cocotb.test()
async def read_stream_job_end(dut):
    """The same with a job end instead of the kill."""
    env = await start(dut, 85)
    await abort_mid_stream(env, "job end")


@cocotb.test()
async def read_stream_discard(dut):
    """Two passes open with no pull, whose streams have landed all their caps allow. A
    discard of three streams ends them at once with err and without a vector, the fourth
    stream stays open and then reads exactly, and the job end leaves no slot."""
    env = await start(dut, 86)
    driver = PullDriver(env)
    streams = [read_stream(env, 0, sid, 0x100000 * (sid + 1), 2, 7) for sid in range(4)]
    for stream in streams:
        driver.open(stream)
    await wait_until(env, lambda: all(stream.opened for stream in streams), 2000, "openings")
    await ClockCycles(dut.clk_i, 300)
    driver.discard(0, [0, 1, 2])
    await wait_until(env, lambda: len(driver.ends) >= 3, 2000, "discard ends")
    for stream in streams[:3]:
        check_end(driver, stream, err=1, err_addr=0)
    assert not ends_of(driver, 0, 3)
    work = driver.run_pass([streams[3]])
    await wait_until(env, lambda: work in driver.finished, 100000, "pass")
    await ClockCycles(dut.clk_i, 20)
    check_exact(work)
    check_end(driver, streams[3], after=work.cycles[-1])

    # Prefetched blocks of the discarded streams stay unclaimed until the job end
    env.job_end = 0
    await drain(env)


@cocotb.test()
async def read_caps_beside_load(dut):
    """A KEYSWITCH job slot runs a limb load and two passes with caps that leave no room, and
    another job slot's load gets its first task meanwhile. The other load waits, is reported
    busy, starts once a pass has ended, and everything is exact."""
    env = await start(dut, 87)
    if env.seqs < 2:
        return
    caps = []
    cocotb.start_soon(watch_caps(env, 7, caps))
    driver = PullDriver(env)
    log_n = env.log_n_max
    own = Limb(env, log_n, 0x1000000)
    own.place(env)
    env.spad.expect(0, len(own.rows))
    env.task_queues[0].append(load_task(own, 0, job=0, tag=1))
    await wait_until(env, lambda: int(dut.load_busy.value) & 1, 100, "own load busy")
    streams = [read_stream(env, 0, sid, 0x200000 + 0x100000 * sid, 2, 7) for sid in range(4)]
    for stream in streams:
        driver.open(stream)
    await wait_until(env, lambda: all(stream.opened for stream in streams), 4000, "openings")
    other = Limb(env, 12, 0x2000000)
    other.place(env)
    env.spad.expect(1024, len(other.rows))
    env.task_queues[1].append(load_task(other, 1024, job=1, tag=2))
    await wait_until(env, lambda: int(dut.load_busy.value) & 2, 100, "other load busy")
    asked = env.cycle
    await ClockCycles(dut.clk_i, 200)
    other_blocks = {(other.addr >> 10) + index for index in range(other.blocks)}
    first = driver.run_pass(streams[:2])
    second = driver.run_pass(streams[2:])
    await wait_until(env, lambda: second in driver.finished, 400000, "passes")
    await wait_dones(env, 2)
    for work in (first, second):
        check_exact(work)
    room = min([end[0] for end in driver.ends] + [done.cycle for done in env.dones if done.tag == 1])
    reads = [entry[0] for entry in env.ar_log if entry[3] >> 10 in other_blocks]
    assert reads and min(reads) > room, "the other load read while the passes held the slots"
    assert min(reads) > asked
    for done in env.dones:
        check_done(done, done.tag)
    check_rows(env, own, 0)
    check_rows(env, other, 1024)
    await drain(env)


@cocotb.test()
async def read_write_one_pass(dut):
    """A pass with two read streams and a write stream, as an accumulating MAC sends its
    result back to memory. The read streams are exact, the write stream writes what the
    pass sends, and all three end once."""
    env = await start(dut, 88)
    driver = PullDriver(env)
    key = read_stream(env, 0, 0, 0x300000, 2, 7)
    acc = read_stream(env, 0, 1, 0x500000, 2, 7)
    out = write_stream(env, 0, 2, 0x800000, 2)
    for stream in (key, acc, out):
        driver.open(stream)
    work = driver.run_pass([key, acc], result=out)
    await wait_until(env, lambda: work in driver.finished, 200000, "pass")
    await wait_until(env, lambda: len(driver.ends) >= 3, 20000, "ends")
    check_exact(work)
    check_end(driver, key, after=work.cycles[-1])
    check_end(driver, acc, after=work.cycles[-1])
    check_end(driver, out)
    got = bytes(env.mem.data[out.addr:out.addr + len(key.raw)])
    assert got == key.raw, "write stream differs from what the pass sent"
    await drain(env)
