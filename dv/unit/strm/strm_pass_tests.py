"""cocotb tests of the pass write streams against the memory format of the specification."""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from strm_model import BLOCK, COEF_W, limb_bytes
from strm_tests import (CAUSE_NONE, PF_DEGREE_ONE, Limb, check_done, check_memory, restart, start,
                        store_task, wait_dones, wait_quiet, wait_until)

GROUP_BLOCKS = 9


class Stream:
    """One write stream: its opening, its vectors and the bytes memory must hold after it."""

    def __init__(self, env, job, sid, addr, blocks):
        self.job = job
        self.sid = sid
        self.addr = addr
        self.blocks = blocks
        self.lanes = len(env.dut.wvec_data) // COEF_W
        count = blocks * BLOCK * 8 // COEF_W
        self.coefs = [random.getrandbits(COEF_W) for _ in range(count)]
        self.raw = limb_bytes(self.coefs)
        self.vectors = []
        self.opened = False
        for first in range(0, count, self.lanes):
            value = 0
            for lane in range(self.lanes):
                value |= self.coefs[first + lane] << (COEF_W * lane)
            self.vectors.append(value)

    def block_addrs(self):
        return [self.addr + BLOCK * index for index in range(self.blocks)]


class PassDriver:
    """Drives openings and result vectors the way agt_alu and the sequencer would."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.opens = deque()
        self.vectors = deque()
        self.ends = []
        self.taken = 0
        self.offered = 0
        self.stalls_closed = 0
        self.vec_rate = 0.9
        self.holding = False
        self.expect_ready = False
        self.refused = 0
        self.open_log = []
        self.end_addrs = []
        cocotb.start_soon(self.run())

    def reset(self):
        self.opens.clear()
        self.vectors.clear()
        self.ends.clear()
        self.end_addrs.clear()
        self.holding = False

    def open(self, stream):
        self.opens.append(stream)

    def send(self, stream, err_at=None):
        """Queue a stream's vectors. Like a pass, they are offered only once it is open."""
        for index, value in enumerate(stream.vectors):
            last = int(index == len(stream.vectors) - 1)
            self.vectors.append((stream, value, last, int(index == err_at)))

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.env.in_reset:
                dut.sopen_valid.value = 0
                dut.wvec_valid.value = 0
                self.holding = False
                continue
            opening = self.opens[0] if self.opens else None
            dut.sopen_valid.value = int(opening is not None)
            if opening is not None:
                dut.sopen_job.value = opening.job
                dut.sopen_sid.value = opening.sid
                dut.sopen_write.value = getattr(opening, "write", 1)
                dut.sopen_addr.value = opening.addr
                dut.sopen_blocks.value = opening.blocks
                dut.sopen_ctx.value = getattr(opening, "ctx", 0)
                dut.sopen_epoch.value = getattr(opening, "epoch", 0)
                dut.sopen_cap.value = getattr(opening, "cap", 0)
            # An offered vector is held until taken
            offer = self.holding or (bool(self.vectors) and self.vectors[0][0].opened and
                                     random.random() < self.vec_rate)
            dut.wvec_valid.value = int(offer)
            if offer:
                stream, value, last, err = self.vectors[0]
                dut.wvec_job.value = stream.job
                dut.wvec_sid.value = stream.sid
                dut.wvec_data.value = value
                dut.wvec_last.value = last
                dut.wvec_err.value = err
            await ReadOnly()
            cycle = self.env.cycle
            if opening is not None and int(dut.sopen_ready.value):
                self.opens.popleft()
                opening.opened = True
                self.open_log.append((cycle, opening.job, opening.sid))
            if offer:
                self.offered += 1
                self.holding = not int(dut.wvec_ready.value)
                if self.holding and self.expect_ready:
                    self.refused += 1
                if not self.holding:
                    self.vectors.popleft()
                    self.taken += 1
            if int(dut.send_valid.value):
                self.ends.append((cycle, int(dut.send_job.value), int(dut.send_sid.value),
                                  int(dut.send_err.value)))
                self.end_addrs.append(int(dut.send_err_addr.value))


def ends_of(driver, job, sid):
    return [end for end in driver.ends if end[1] == job and end[2] == sid]


def last_b_cycle(env, stream):
    addrs = set(stream.block_addrs())
    cycles = [cycle for cycle, _, addr in env.b_log if addr in addrs]
    return max(cycles) if cycles else None


def check_stream(env, driver, stream, err=0, exact=True):
    ends = ends_of(driver, stream.job, stream.sid)
    assert len(ends) == 1, f"stream {stream.job}/{stream.sid}: {len(ends)} end events"
    cycle, _, _, end_err = ends[0]
    assert end_err == err, f"stream {stream.job}/{stream.sid}: end err {end_err}, expected {err}"
    last = last_b_cycle(env, stream)
    if last is not None:
        assert cycle > last, f"stream {stream.job}/{stream.sid}: end before its last B response"
    if exact:
        check_memory(env, stream.addr, stream.raw)


async def wait_ends(env, driver, count, limit=200000):
    await wait_until(env, lambda: len(driver.ends) >= count, limit, f"{count} stream ends")


def group_blocks(env, groups):
    return GROUP_BLOCKS * groups


@cocotb.test()
async def write_streams_exact(dut):
    """Write streams of both job slots, one after another as passes run, with AXI backpressure
    and B responses in random order. Every block is written exactly and every stream ends
    once, after its last B response."""
    env = await start(dut, 61)
    driver = PassDriver(env)
    jobs = min(env.jobs, 2)
    base = 0x200000
    streams = []
    for index, groups in enumerate((1, 2, 8, 1, 3, 2)):
        job = index % jobs
        sid = (index // jobs) % 6
        stream = Stream(env, job, sid, base, group_blocks(env, groups))
        base += stream.blocks * BLOCK + 0x4000
        streams.append(stream)
    for stream in streams:
        driver.open(stream)
    for stream in streams:
        driver.send(stream)
    await wait_ends(env, driver, len(streams))
    for stream in streams:
        check_stream(env, driver, stream)
    await wait_quiet(env)
    assert env.busy() == (0, 0), f"slots or write entries left: {env.busy()}"


@cocotb.test()
async def write_stream_beside_stores(dut):
    """Store tasks of another job slot share the packer with a long write stream; both are
    exact and the stream ends once."""
    env = await start(dut, 62)
    driver = PassDriver(env)
    driver.vec_rate = 0.5
    log_n = 12
    stream = Stream(env, 0, 3, 0x400000, group_blocks(env, 16))
    driver.open(stream)
    driver.send(stream)
    seq = 1 if env.seqs > 1 else 0
    job = 1 if env.jobs > 1 else 0
    limbs = []
    for index in range(3):
        limb = Limb(env, log_n, 0)
        env.spad.place(512 * index, limb.rows)
        out = 0x800000 + index * 0x10000
        env.task_queues[seq].append(store_task(limb, 512 * index, out, job=job, tag=index))
        limbs.append((limb, out))
    await wait_dones(env, 3)
    for done in env.dones:
        check_done(done, done.tag)
    for limb, out in limbs:
        check_memory(env, out, limb.raw)
    await wait_ends(env, driver, 1)
    check_stream(env, driver, stream)
    await wait_quiet(env)


@cocotb.test()
async def write_stream_slverr(dut):
    """SLVERR on one block of a stream ends that stream with err and the block's address,
    after all its B responses, while its other blocks and another stream are written
    exactly."""
    env = await start(dut, 63)
    driver = PassDriver(env)
    bad = Stream(env, 0, 1, 0x300000, group_blocks(env, 2))
    good = Stream(env, env.jobs - 1, 2, 0x340000, group_blocks(env, 2))
    failing = bad.addr + 5 * BLOCK
    env.mem.write_errors.add(failing >> 10)
    for stream in (bad, good):
        driver.open(stream)
        driver.send(stream)
    await wait_ends(env, driver, 2)
    check_stream(env, driver, good)
    check_stream(env, driver, bad, err=1, exact=False)
    index = driver.ends.index(ends_of(driver, bad.job, bad.sid)[0])
    assert driver.end_addrs[index] == failing, \
        f"end record err_addr {driver.end_addrs[index]:#x}, expected {failing:#x}"
    env.mem.write_errors.clear()
    written = bytes(env.mem.data[bad.addr : bad.addr + len(bad.raw)])
    for index in range(bad.blocks):
        if bad.addr + index * BLOCK == failing:
            continue
        span = slice(index * BLOCK, (index + 1) * BLOCK)
        assert written[span] == bad.raw[span], f"block {index} of the failing stream differs"
    await wait_quiet(env)


async def close_mid_stream(env, driver, how):
    """Open a long stream on job 0, close it part way by kill or job end, and check the drop."""
    dut = env.dut
    stream = Stream(env, 0, 4, 0x500000, group_blocks(env, 8))
    driver.open(stream)
    driver.send(stream)
    await wait_until(env, lambda: driver.taken > len(stream.vectors) // 3, 100000, "a third")
    if how == "kill":
        env.abort = 1
    else:
        env.job_end = 0
    await ClockCycles(dut.clk_i, 2)
    # The closed stream takes every vector in the cycle it is offered
    driver.vec_rate = 1.0
    driver.expect_ready = True
    before = driver.taken
    left = len(driver.vectors)
    start_cycle = env.cycle
    await wait_until(env, lambda: not driver.vectors, 100000, "drop of the rest")
    driver.expect_ready = False
    assert driver.refused == 0, f"closed stream refused {driver.refused} vectors"
    assert driver.taken - before == left
    assert env.cycle - start_cycle <= left + 2, "closed stream did not drop at full rate"
    await wait_ends(env, driver, 1)
    end = ends_of(driver, 0, 4)
    assert len(end) == 1 and end[0][3] == 1, f"closed stream ends {end}"
    if how == "kill":
        await wait_until(env, lambda: env.idle(), 20000, "drain")
        last_write = max((c for c, _, a, _ in env.aw_log
                          if stream.addr <= a < stream.addr + stream.blocks * BLOCK),
                         default=0)
        assert last_write <= end[0][0], "write of the killed stream after its end"
        env.abort = 0
    await FallingEdge(dut.clk_i)
    await wait_quiet(env)
    assert env.busy() == (0, 0), f"slots or write entries left: {env.busy()}"
    # The same stream id works again once it has ended
    again = Stream(env, 0, 4, 0x600000, group_blocks(env, 1))
    driver.vec_rate = 0.9
    driver.open(again)
    driver.send(again)
    await wait_ends(env, driver, 2)
    assert ends_of(driver, 0, 4)[-1][3] == 0
    check_memory(env, again.addr, again.raw)


@cocotb.test()
async def write_stream_kill(dut):
    """A kill in mid-stream: the stream drops the rest of its vectors at full rate, ends with
    err after its blocks in flight, and the stream id is reused exactly."""
    env = await start(dut, 64)
    driver = PassDriver(env)
    await close_mid_stream(env, driver, "kill")


@cocotb.test()
async def write_stream_job_end(dut):
    """A job end in mid-stream closes the stream the same way."""
    env = await start(dut, 65)
    driver = PassDriver(env)
    await close_mid_stream(env, driver, "end")


@cocotb.test()
async def write_stream_err_vector(dut):
    """A vector with err closes its stream, which then drops the rest and ends with err, while
    the stream of the other pass is exact."""
    env = await start(dut, 66)
    driver = PassDriver(env)
    failing = Stream(env, 0, 0, 0x700000, group_blocks(env, 2))
    other = Stream(env, 0, 5, 0x740000, group_blocks(env, 1))
    driver.open(failing)
    driver.open(other)
    driver.send(failing, err_at=len(failing.vectors) // 2)
    driver.send(other)
    await wait_ends(env, driver, 2)
    assert ends_of(driver, 0, 0)[0][3] == 1
    check_stream(env, driver, other)
    assert not driver.vectors
    await wait_quiet(env)


@cocotb.test()
async def write_streams_random(dut):
    """Random stream lengths, job slots, stream ids, vector gaps, memory timing and stores
    beside them, on fixed seeds, each checked exactly against memory."""
    env = await start(dut, 70)
    driver = PassDriver(env)
    for seed in (71, 72, 73):
        random.seed(seed)
        await restart(env, PF_DEGREE_ONE)
        driver.reset()
        env.knobs = type(env.knobs)()
        env.mem.reads.clear()
        env.b_log.clear()
        driver.vec_rate = random.choice((0.3, 0.8, 1.0))
        env.knobs.read_latency = (1, random.choice((20, 120)))
        env.knobs.write_latency = (1, random.choice((20, 200)))
        env.knobs.aw_ready = env.knobs.w_ready = random.choice((0.5, 1.0))
        base = 0x200000
        streams = []
        used = set()
        for _ in range(8):
            job = random.randrange(env.jobs)
            sid = random.randrange(6)
            stream = Stream(env, job, sid, base, group_blocks(env, random.choice((1, 1, 2, 4))))
            base += stream.blocks * BLOCK + BLOCK * random.randrange(0, 8)
            streams.append(stream)
            driver.open(stream)
            driver.send(stream)
            used.add((job, sid))
        seq = random.randrange(env.seqs)
        limb = Limb(env, 12, 0)
        env.spad.place(1024, limb.rows)
        env.task_queues[seq].append(store_task(limb, 1024, 0x1000000, job=seq, tag=9))
        await wait_ends(env, driver, len(streams), 400000)
        await wait_dones(env, 1)
        check_done(env.dones[0], 9, cause=CAUSE_NONE)
        check_memory(env, 0x1000000, limb.raw)
        for stream in streams:
            assert ends_of(driver, stream.job, stream.sid), f"{stream.job}/{stream.sid} no end"
            check_memory(env, stream.addr, stream.raw)
        assert len(driver.ends) == len(streams)
        assert all(end[3] == 0 for end in driver.ends), f"ends {driver.ends}"
        await wait_quiet(env)


def group_vectors(stream):
    return GROUP_BLOCKS * BLOCK * 8 // (stream.lanes * COEF_W)


def aws_in(env, addrs):
    return sorted(cycle for cycle, _, addr, _ in env.aw_log if addr in addrs)


# Cycles a store may wait beyond one group of the stream: the rows already in the
# packer, the store's first scratchpad reads and its first block on the port
STORE_WAIT_SLACK = 96


@cocotb.test()
async def store_behind_write_stream(dut):
    """A store of another job slot arrives while a long write stream runs at the full
    vector rate. The packer parks the stream at the end of its group of nine blocks, so
    the store's first AW follows its acceptance within one group of the stream, and the
    store completes while the stream still has blocks to write. Both are exact."""
    env = await start(dut, 66)
    driver = PassDriver(env)
    driver.vec_rate = 1.0
    env.knobs.aw_ready = env.knobs.w_ready = 1.0
    env.knobs.write_latency = (20, 60)
    stream = Stream(env, 0, 2, 0x400000, group_blocks(env, 24))
    stream_blocks = set(stream.block_addrs())
    driver.open(stream)
    driver.send(stream)
    await wait_until(env, lambda: len(aws_in(env, stream_blocks)) >= 2 * GROUP_BLOCKS + 3,
                     100000, "the stream's first groups")
    seq = 1 if env.seqs > 1 else 0
    job = 1 if env.jobs > 1 else 0
    limb = Limb(env, 12, 0)
    env.spad.place(512, limb.rows)
    out = 0x800000
    env.task_queues[seq].append(store_task(limb, 512, out, job=job, tag=5))
    await wait_dones(env, 1)
    check_done(env.dones[0], 5)
    accepted = next(cycle for cycle, s, tag in env.accept_log if s == seq and tag == 5)
    store_aws = aws_in(env, {out + BLOCK * index for index in range(limb.blocks)})
    wait = store_aws[0] - accepted
    bound = group_vectors(stream) + STORE_WAIT_SLACK
    await wait_ends(env, driver, 1)
    later = [cycle for cycle in aws_in(env, stream_blocks) if cycle > env.dones[0].cycle]
    print(f"STRM_STORE_WAIT build={env.build} wait={wait} bound={bound} "
          f"group_vectors={group_vectors(stream)} stream_blocks_after_store={len(later)} "
          f"stream_blocks={stream.blocks}")
    assert wait <= bound, f"store waited {wait} cycles for the packer, bound {bound}"
    assert later, "the store completed only after the whole write stream"
    check_stream(env, driver, stream)
    check_memory(env, out, limb.raw)
    await wait_quiet(env)
    assert env.busy() == (0, 0), f"slots or write entries left: {env.busy()}"


@cocotb.test()
async def kill_parked_write_stream(dut):
    """A kill of the write stream's job while the packer has parked the stream for a slow
    store of another job slot. The store is exact, the stream ends once with err after its
    blocks in flight and writes nothing after its end, and its stream id works again."""
    env = await start(dut, 67)
    driver = PassDriver(env)
    driver.vec_rate = 1.0
    env.knobs.aw_ready = env.knobs.w_ready = 1.0
    stream = Stream(env, 0, 4, 0x500000, group_blocks(env, 16))
    stream_blocks = set(stream.block_addrs())
    driver.open(stream)
    driver.send(stream)
    await wait_until(env, lambda: len(aws_in(env, stream_blocks)) >= GROUP_BLOCKS + 2,
                     100000, "the stream's first group")
    seq = 1 if env.seqs > 1 else 0
    job = 1 if env.jobs > 1 else 0
    limb = Limb(env, 12, 0)
    env.spad.place(512, limb.rows)
    out = 0x800000
    store_blocks = {out + BLOCK * index for index in range(limb.blocks)}
    env.knobs.spad_ready = 0.2
    env.task_queues[seq].append(store_task(limb, 512, out, job=job, tag=6))
    await wait_until(env, lambda: aws_in(env, store_blocks), 100000, "the store's first AW")
    env.abort = 1
    await wait_dones(env, 1)
    check_done(env.dones[0], 6)
    check_memory(env, out, limb.raw)
    await wait_ends(env, driver, 1)
    end = ends_of(driver, 0, 4)
    assert len(end) == 1 and end[0][3] == 1, f"killed stream ends {end}"
    await wait_until(env, lambda: not driver.vectors, 100000, "drop of the rest")
    await wait_until(env, lambda: env.idle(), 20000, "drain")
    last_write = max(aws_in(env, stream_blocks), default=0)
    assert last_write <= end[0][0], "write of the killed stream after its end"
    env.abort = 0
    env.knobs.spad_ready = 0.9
    await FallingEdge(dut.clk_i)
    await wait_quiet(env)
    assert env.busy() == (0, 0), f"slots or write entries left: {env.busy()}"
    again = Stream(env, 0, 4, 0x600000, group_blocks(env, 1))
    driver.open(again)
    driver.send(again)
    await wait_ends(env, driver, 2)
    assert ends_of(driver, 0, 4)[-1][3] == 0
    check_memory(env, again.addr, again.raw)
