"""Testbench pieces for agt_strm: AXI memory, scratchpad, task and request drivers."""

import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import FallingEdge, ReadOnly

from strm_model import WORD_W, row_skew

MEM_SIZE = 1 << 25
READ_SLOTS = 32
WRITE_SLOTS = 32
BURST_BEATS = 16
SPAD_LATENCY = 4
RESP_OKAY = 0
RESP_SLVERR = 2
TASK_LOAD = 0
TASK_STORE = 1
DEGREE_CAP = 16


def boosted_limit(env):
    """Blocks per port that the load stream holding the boost may claim.

    The boost leaves room for the base limits of the other streams and for one
    prefetch run of the largest degree, whichever is more."""
    base = READ_SLOTS // (2 * env.seqs)
    run = -(-DEGREE_CAP // env.ports)
    return min(READ_SLOTS - (env.seqs - 1) * base, READ_SLOTS - run)


def field_of(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    out = 0
    for index, value in enumerate(values):
        out |= value << (index * width)
    return out


class Knobs:
    """Random timing of the memory and the consumers."""

    def __init__(self):
        self.read_latency = (1, 40)
        self.write_latency = (1, 40)
        self.r_gap = 0.1
        # Serve the oldest due burst first rather than a random one
        self.r_oldest = False
        self.ar_ready = 0.8
        self.aw_ready = 0.8
        self.w_ready = 0.8
        self.spad_ready = 0.9
        self.done_ready = 0.8


@dataclass
class ReadBurst:
    rid: int
    addr: int
    beats: int
    due: int
    beat: int = 0


@dataclass
class WriteBurst:
    wid: int
    addr: int
    beats: int
    data: list = field(default_factory=list)


@dataclass
class PendingB:
    wid: int
    addr: int
    beats: list
    due: int
    resp: int


class Memory:
    """Byte memory shared by all ports, with error blocks and traffic counts."""

    def __init__(self):
        self.data = bytearray(MEM_SIZE)
        self.read_errors = set()
        self.write_errors = set()
        self.reads = []
        self.writes = []

    def read_beat(self, addr):
        return int.from_bytes(self.data[addr : addr + 64], "little")

    def write_beat(self, addr, value, strb):
        raw = value.to_bytes(64, "little")
        if strb == (1 << 64) - 1:
            self.data[addr : addr + 64] = raw
            return
        for byte in range(64):
            if (strb >> byte) & 1:
                self.data[addr + byte] = raw[byte]

    def load(self, addr, raw):
        self.data[addr : addr + len(raw)] = raw

    def block_of(self, addr):
        return addr >> 10


class AxiPort:
    """One AXI slave with random latency, reordering, interleaving and backpressure."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.reset()

    def reset(self):
        self.reads = []
        self.read_ids = set()
        self.aw_queue = deque()
        self.w_beats = []
        self.w_bursts = deque()
        self.b_pending = []
        self.write_ids = set()
        self.r_burst = None
        self.b_sel = None
        self.ar_ready = 0
        self.aw_ready = 0
        self.w_ready = 0
        self.last_ar = None
        self.last_aw = None
        self.last_w = None

    def drive(self, cycle, knobs):
        self.ar_ready = int(random.random() < knobs.ar_ready)
        self.aw_ready = int(random.random() < knobs.aw_ready)
        self.w_ready = int(random.random() < knobs.w_ready)
        self.r_burst = None
        due = [burst for burst in self.reads if burst.due <= cycle]
        if due and random.random() >= knobs.r_gap:
            self.r_burst = due[0] if knobs.r_oldest else random.choice(due)
        self.b_sel = None
        due_b = [pending for pending in self.b_pending if pending.due <= cycle]
        if due_b:
            self.b_sel = random.choice(due_b)

    def r_fields(self):
        burst = self.r_burst
        if burst is None:
            return 0, 0, 0, 0, 0
        addr = burst.addr + 64 * burst.beat
        mem = self.env.mem
        resp = RESP_SLVERR if mem.block_of(burst.addr) in mem.read_errors else RESP_OKAY
        last = int(burst.beat == burst.beats - 1)
        return 1, burst.rid, mem.read_beat(addr), resp, last

    def sample_ar(self, cycle, valid, rid, addr, length, size, burst):
        env = self.env
        if not valid:
            assert self.last_ar is None, f"port {self.port}: AR valid dropped"
            return
        payload = (rid, addr, length, size, burst)
        if self.last_ar is not None:
            assert payload == self.last_ar, f"port {self.port}: AR changed while stalled"
        else:
            env.ar_presented.append((cycle, self.port, addr))
        if not self.ar_ready:
            self.last_ar = payload
            return
        self.last_ar = None
        assert size == 6 and burst == 1, f"port {self.port}: AR size {size} burst {burst}"
        assert length in (0, BURST_BEATS - 1), f"port {self.port}: AR len {length}"
        if length == 0:
            assert addr % 64 == 0 and rid >= READ_SLOTS
        else:
            assert addr % 1024 == 0 and rid < READ_SLOTS
        assert rid not in self.read_ids, f"port {self.port}: ARID {rid} reused while outstanding"
        assert len(self.read_ids) < READ_SLOTS, f"port {self.port}: more than 32 reads outstanding"
        if env.ports > 1:
            assert (addr >> 10) % env.ports == self.port, f"AR {addr:#x} on port {self.port}"
        self.read_ids.add(rid)
        lat = random.randint(*env.knobs.read_latency)
        if env.read_delay is not None:
            lat += env.read_delay(self.port, addr, length + 1)
        self.reads.append(ReadBurst(rid, addr, length + 1, cycle + lat))
        env.mem.reads.append((cycle, self.port, addr, length + 1))
        env.ar_log.append((cycle, self.port, rid, addr, length + 1))

    def sample_r(self):
        burst = self.r_burst
        if burst is None:
            return
        burst.beat += 1
        if burst.beat == burst.beats:
            self.reads.remove(burst)
            self.read_ids.discard(burst.rid)
            self.env.r_done_log.append((self.env.cycle, self.port, burst.rid, burst.addr))

    def sample_aw(self, cycle, valid, wid, addr, length, size, burst):
        if not valid:
            assert self.last_aw is None, f"port {self.port}: AW valid dropped"
            return
        payload = (wid, addr, length, size, burst)
        if self.last_aw is not None:
            assert payload == self.last_aw, f"port {self.port}: AW changed while stalled"
        if not self.aw_ready:
            self.last_aw = payload
            return
        self.last_aw = None
        assert size == 6 and burst == 1
        assert length in (0, BURST_BEATS - 1)
        assert wid not in self.write_ids, f"port {self.port}: AWID {wid} reused"
        assert len(self.write_ids) < WRITE_SLOTS
        if self.env.ports > 1:
            assert (addr >> 10) % self.env.ports == self.port
        self.write_ids.add(wid)
        self.aw_queue.append(WriteBurst(wid, addr, length + 1))
        self.env.aw_log.append((cycle, self.port, addr, length + 1))
        self.match_writes(cycle)

    def sample_w(self, cycle, valid, data, strb, last):
        if not valid:
            assert self.last_w is None, f"port {self.port}: W valid dropped"
            return
        payload = (data, strb, last)
        if self.last_w is not None:
            assert payload == self.last_w, f"port {self.port}: W changed while stalled"
        if not self.w_ready:
            self.last_w = payload
            return
        self.last_w = None
        # Write data may run ahead of its address, as AXI allows
        self.w_beats.append((data, strb))
        if last:
            self.w_bursts.append(self.w_beats)
            self.w_beats = []
        self.match_writes(cycle)

    def match_writes(self, cycle):
        while self.aw_queue and self.w_bursts:
            burst = self.aw_queue.popleft()
            burst.data = self.w_bursts.popleft()
            assert len(burst.data) == burst.beats, f"port {self.port}: WLAST after {len(burst.data)}"
            mem = self.env.mem
            resp = RESP_SLVERR if mem.block_of(burst.addr) in mem.write_errors else RESP_OKAY
            lat = random.randint(*self.env.knobs.write_latency)
            self.b_pending.append(PendingB(burst.wid, burst.addr, burst.data, cycle + lat, resp))

    def writes_of(self, block):
        """Writes of a block on this port that are on AW or wait for their B."""
        waiting = [pending.addr for pending in list(self.aw_queue) + self.b_pending]
        if self.last_aw is not None:
            waiting.append(self.last_aw[1])
        return [addr for addr in waiting if addr >> 10 == block]

    def sample_b(self, cycle):
        pending = self.b_sel
        if pending is None:
            return
        # Writes reach memory only with their B, so an early read would see old data
        for beat, (data, strb) in enumerate(pending.beats):
            self.env.mem.write_beat(pending.addr + 64 * beat, data, strb)
        self.env.mem.writes.append((cycle, self.port, pending.addr, len(pending.beats)))
        self.env.b_log.append((cycle, self.port, pending.addr))
        self.b_pending.remove(pending)
        self.write_ids.discard(pending.wid)

    def idle(self):
        return not (self.reads or self.aw_queue or self.b_pending or self.w_bursts or self.w_beats)


class Spad:
    """Scratchpad rows by address, with fixed read latency and no response backpressure."""

    def __init__(self, env):
        self.env = env
        self.rows = {}
        self.expect_rot = {}
        self.reads = deque()
        self.rd_ready = 0
        self.wr_ready = 0
        self.rsp = None
        self.writes = 0

    def reset(self):
        self.reads.clear()
        self.rsp = None

    def drive(self, cycle, knobs):
        self.rd_ready = int(random.random() < knobs.spad_ready)
        self.wr_ready = int(random.random() < knobs.spad_ready)
        self.rsp = None
        if self.reads and self.reads[0][0] <= cycle:
            self.rsp = self.reads.popleft()[1]

    def sample_rd(self, cycle, valid, row, uniform, rot):
        if not (valid and self.rd_ready):
            return
        assert uniform, "scratchpad read with different bank addresses"
        if row in self.expect_rot:
            assert rot == self.expect_rot[row], f"read of row {row} with rot {rot}"
        assert row in self.rows, f"read of unwritten row {row}"
        self.reads.append((cycle + SPAD_LATENCY, self.rows[row]))

    def sample_wr(self, valid, row, uniform, rot, data):
        if not (valid and self.wr_ready):
            return
        assert uniform, "scratchpad write with different bank addresses"
        if row in self.expect_rot:
            assert rot == self.expect_rot[row], f"write of row {row} with rot {rot}"
        self.rows[row] = data
        self.writes += 1

    def place(self, base, rows):
        for index, value in enumerate(rows):
            self.rows[base + index] = value
        self.expect(base, len(rows))

    def expect(self, base, count):
        for index in range(count):
            self.expect_rot[base + index] = row_skew(index, self.env.banks)


@dataclass
class Task:
    op: int
    job: int
    ctx: int
    epoch: int
    tag: int
    log_n: int
    mem_addr: int
    oper_end: int
    src_row: int = 0
    dst_row: int = 0


@dataclass
class Done:
    job: int
    tag: int
    err: int
    cause: int
    err_addr: int
    cycle: int


class Env:
    """Drives every input of agt_strm_tb once per cycle and samples at ReadOnly."""

    def __init__(self, dut):
        self.dut = dut
        self.ports = len(dut.ar_valid)
        self.seqs = len(dut.task_valid)
        self.jobs = len(dut.job_abort)
        self.row_bits = len(dut.wr_req_data)
        self.banks = self.row_bits // WORD_W
        self.width = 4 * self.banks
        self.ctx_w = len(dut.task_ctx) // self.seqs
        self.job_w = len(dut.task_job) // self.seqs
        self.build = "full" if self.ports == 4 else "small"
        self.log_n_max = 16 if self.build == "full" else 14
        self.knobs = Knobs()
        self.mem = Memory()
        self.axi = [AxiPort(self, p) for p in range(self.ports)]
        self.spad = Spad(self)
        self.cycle = 0
        self.task_queues = [deque() for _ in range(self.seqs)]
        self.task_offer = [None] * self.seqs
        self.dones = []
        self.accept_log = []
        self.dfetch_queue = deque()
        self.dfetch_rsps = []
        self.swb_queue = deque()
        self.swb_rsps = []
        self.abort = 0
        self.job_end = None
        self.in_reset = False
        self.checks = []
        self.pf_issued = 0
        self.evictions = 0
        self.pf_claimed = 0
        self.aw_log = []
        self.ar_log = []
        self.ar_presented = []
        self.r_done_log = []
        self.read_delay = None
        self.b_log = []
        self.dfetch_driven = False
        self.swb_driven = False
        self.busy_trace = None

    # Drivers
    def reset_inputs(self):
        dut = self.dut
        self.dfetch_driven = False
        self.swb_driven = False
        for name in (
            "ar_ready", "r_valid", "r_id", "r_data", "r_resp", "r_last", "aw_ready",
            "w_ready", "b_valid", "b_id", "b_resp", "task_valid", "task_op", "task_job",
            "task_ctx", "task_epoch", "task_tag", "task_log_n", "task_src_row", "task_dst_row",
            "task_mem_addr", "task_oper_end", "done_ready", "dfetch_req_valid",
            "dfetch_req_ctx", "dfetch_req_addr", "dfetch_rsp_ready", "swb_req_valid",
            "swb_req_ctx", "swb_req_addr", "swb_req_status", "swb_rsp_ready", "job_abort",
            "job_end_valid", "job_end", "rd_req_ready", "rd_rsp_valid", "rd_rsp_data",
            "wr_req_ready", "pf_mode_i", "sopen_valid", "sopen_job", "sopen_sid", "sopen_write",
            "sopen_addr", "sopen_blocks", "wvec_valid", "wvec_job", "wvec_sid", "wvec_data",
            "wvec_last", "wvec_err", "sopen_ctx", "sopen_epoch", "sopen_cap", "pull_valid",
            "pull_job", "pull_sid", "discard_valid", "discard_job", "discard_sids",
        ):
            getattr(dut, name).value = 0

    def drive(self):
        dut = self.dut
        knobs = self.knobs
        cycle = self.cycle

        # AXI responses and readies
        r_fields = []
        for port in self.axi:
            port.drive(cycle, knobs)
            r_fields.append(port.r_fields())
        dut.ar_ready.value = pack([p.ar_ready for p in self.axi], 1)
        dut.aw_ready.value = pack([p.aw_ready for p in self.axi], 1)
        dut.w_ready.value = pack([p.w_ready for p in self.axi], 1)
        dut.r_valid.value = pack([f[0] for f in r_fields], 1)
        dut.r_id.value = pack([f[1] for f in r_fields], 6)
        dut.r_data.value = pack([f[2] for f in r_fields], 512)
        dut.r_resp.value = pack([f[3] for f in r_fields], 2)
        dut.r_last.value = pack([f[4] for f in r_fields], 1)
        b_sel = [p.b_sel for p in self.axi]
        dut.b_valid.value = pack([int(b is not None) for b in b_sel], 1)
        dut.b_id.value = pack([b.wid if b else 0 for b in b_sel], 6)
        dut.b_resp.value = pack([b.resp if b else 0 for b in b_sel], 2)

        # Scratchpad
        self.spad.drive(cycle, knobs)
        dut.rd_req_ready.value = self.spad.rd_ready
        dut.wr_req_ready.value = self.spad.wr_ready
        dut.rd_rsp_valid.value = int(self.spad.rsp is not None)
        if self.spad.rsp is not None:
            dut.rd_rsp_data.value = self.spad.rsp

        # Tasks, held until accepted
        fields = {name: [] for name in (
            "op", "job", "ctx", "epoch", "tag", "log_n", "src_row", "dst_row", "mem_addr",
            "oper_end")}
        valid = []
        for seq in range(self.seqs):
            if self.task_offer[seq] is None and self.task_queues[seq]:
                self.task_offer[seq] = self.task_queues[seq].popleft()
            task = self.task_offer[seq]
            valid.append(int(task is not None))
            for name in fields:
                fields[name].append(getattr(task, name) if task else 0)
        dut.task_valid.value = pack(valid, 1)
        dut.task_op.value = pack(fields["op"], 4)
        dut.task_job.value = pack(fields["job"], self.job_w)
        dut.task_ctx.value = pack(fields["ctx"], self.ctx_w)
        dut.task_epoch.value = pack(fields["epoch"], 16)
        dut.task_tag.value = pack(fields["tag"], 8)
        dut.task_log_n.value = pack(fields["log_n"], 5)
        dut.task_src_row.value = pack(fields["src_row"], 13)
        dut.task_dst_row.value = pack(fields["dst_row"], 13)
        dut.task_mem_addr.value = pack(fields["mem_addr"], 48)
        dut.task_oper_end.value = pack(fields["oper_end"], 48)
        dut.done_ready.value = int(random.random() < knobs.done_ready)

        # Descriptor fetch and status write-back
        self.dfetch_driven = bool(self.dfetch_queue)
        dut.dfetch_req_valid.value = int(self.dfetch_driven)
        if self.dfetch_queue:
            ctx, addr = self.dfetch_queue[0]
            dut.dfetch_req_ctx.value = ctx
            dut.dfetch_req_addr.value = addr
        dut.dfetch_rsp_ready.value = int(random.random() < knobs.done_ready)
        self.swb_driven = bool(self.swb_queue)
        dut.swb_req_valid.value = int(self.swb_driven)
        if self.swb_queue:
            ctx, addr, status = self.swb_queue[0]
            dut.swb_req_ctx.value = ctx
            dut.swb_req_addr.value = addr
            dut.swb_req_status.value = status
        dut.swb_rsp_ready.value = int(random.random() < knobs.done_ready)

        dut.job_abort.value = self.abort
        if self.job_end is not None:
            dut.job_end_valid.value = 1
            dut.job_end.value = self.job_end
            self.job_end = None
        else:
            dut.job_end_valid.value = 0

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        ports = self.ports

        if self.in_reset:
            if self.cycle < 3:
                return
            assert int(dut.ar_valid.value) == 0, "AR valid during reset"
            assert int(dut.aw_valid.value) == 0, "AW valid during reset"
            assert int(dut.w_valid.value) == 0, "W valid during reset"
            return

        ar_valid = int(dut.ar_valid.value)
        if ar_valid or any(p.last_ar for p in self.axi):
            ids = int(dut.ar_id.value)
            addrs = int(dut.ar_addr.value)
            lens = int(dut.ar_len.value)
            sizes = int(dut.ar_size.value)
            bursts = int(dut.ar_burst.value)
            for p in range(ports):
                self.axi[p].sample_ar(
                    cycle, (ar_valid >> p) & 1, field_of(ids, p, 6), field_of(addrs, p, 48),
                    field_of(lens, p, 8), field_of(sizes, p, 3), field_of(bursts, p, 2))
        for port in self.axi:
            port.sample_r()

        aw_valid = int(dut.aw_valid.value)
        if aw_valid or any(p.last_aw for p in self.axi):
            ids = int(dut.aw_id.value)
            addrs = int(dut.aw_addr.value)
            lens = int(dut.aw_len.value)
            sizes = int(dut.aw_size.value)
            bursts = int(dut.aw_burst.value)
            for p in range(ports):
                self.axi[p].sample_aw(
                    cycle, (aw_valid >> p) & 1, field_of(ids, p, 6), field_of(addrs, p, 48),
                    field_of(lens, p, 8), field_of(sizes, p, 3), field_of(bursts, p, 2))
        w_valid = int(dut.w_valid.value)
        if w_valid or any(p.last_w for p in self.axi):
            datas = int(dut.w_data.value)
            strbs = int(dut.w_strb.value)
            lasts = int(dut.w_last.value)
            for p in range(ports):
                self.axi[p].sample_w(
                    cycle, (w_valid >> p) & 1, field_of(datas, p, 512), field_of(strbs, p, 64),
                    field_of(lasts, p, 1))
        self.check_read_order()
        for port in self.axi:
            port.sample_b(cycle)

        # Scratchpad
        if int(dut.rd_req_valid.value):
            self.spad.sample_rd(
                cycle, 1, int(dut.rd_req_row.value), int(dut.rd_req_uniform.value),
                int(dut.rd_req_rot.value))
        if int(dut.wr_req_valid.value):
            self.spad.sample_wr(
                1, int(dut.wr_req_row.value), int(dut.wr_req_uniform.value),
                int(dut.wr_req_rot.value), int(dut.wr_req_data.value))

        # Tasks and completions
        ready = int(dut.task_ready.value)
        for seq in range(self.seqs):
            if self.task_offer[seq] is not None and (ready >> seq) & 1:
                self.accept_log.append((cycle, seq, self.task_offer[seq].tag))
                self.task_offer[seq] = None
        if int(dut.done_valid.value) and int(dut.done_ready.value):
            self.dones.append(Done(
                int(dut.done_job.value), int(dut.done_tag.value), int(dut.done_err.value),
                int(dut.done_cause.value), int(dut.done_err_addr.value), cycle))

        if self.dfetch_driven and int(dut.dfetch_req_ready.value):
            self.dfetch_queue.popleft()
        if int(dut.dfetch_rsp_valid.value) and int(dut.dfetch_rsp_ready.value):
            self.dfetch_rsps.append((int(dut.dfetch_rsp_ctx.value),
                                     int(dut.dfetch_rsp_desc.value),
                                     int(dut.dfetch_rsp_err.value)))
        if self.swb_driven and int(dut.swb_req_ready.value):
            self.swb_queue.popleft()
        if int(dut.swb_rsp_valid.value) and int(dut.swb_rsp_ready.value):
            self.swb_rsps.append((int(dut.swb_rsp_ctx.value), int(dut.swb_rsp_err.value)))

        evict = int(dut.evict.value)
        if evict:
            self.evictions += bin(evict).count("1")
        issue = int(dut.pf_issue.value)
        claim = int(dut.pf_claim.value)
        if issue or claim:
            self.pf_issued += bin(issue).count("1")
            self.pf_claimed += bin(claim).count("1")

        for check in self.checks:
            check(self)

    def check_read_order(self):
        """Fail an AR first presented while a write of its block waits for its B.

        This runs between the AW and B samples of the cycle, so a write whose AW
        appears or whose B returns in the AR's first cycle counts as waiting."""
        for cycle, port, addr in self.ar_presented:
            block = addr >> 10
            for other in self.axi:
                waiting = other.writes_of(block)
                assert not waiting, (
                    f"read of {addr:#x} on port {port} first presented at cycle {cycle} "
                    f"while a write of {waiting[0]:#x} on port {other.port} waits for its B")
        self.ar_presented.clear()

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            if not self.in_reset:
                self.drive()
            await ReadOnly()
            self.sample()

    def busy(self):
        return int(self.dut.slots_busy.value), int(self.dut.writes_busy.value)

    def idle(self):
        return all(port.idle() for port in self.axi)
