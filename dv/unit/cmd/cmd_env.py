"""Models around agt_cmd: agt_csr pulses, agt_param, agt_strm, agt_ntt and a checker of the job rules."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

# Build figures, as the interface specification gives them
BUILDS = {
    "full": dict(contexts=64, jobs=4, butterflies=128, log_n_max=16, q_limbs=48, p_limbs=48, ports=4),
    "small": dict(contexts=16, jobs=2, butterflies=32, log_n_max=14, q_limbs=24, p_limbs=24, ports=1),
}
BANK_DEPTH = 7296
ROW_W = 13
PAGE_ROWS = 16
NBUF = 4
# Source limbs of a BCONV slice
BCONV_SLICE = 16

OP_NTT, OP_INTT, OP_ADD, OP_SUB, OP_MUL, OP_MAC = 0x01, 0x02, 0x03, 0x04, 0x05, 0x06
OP_AUTO, OP_RESCALE, OP_MODSWITCH, OP_BCONV, OP_KEYSWITCH = 0x07, 0x08, 0x09, 0x0A, 0x0B
CODE_DONE, CODE_FAULT, CODE_KILLED = 1, 2, 3
CAUSE = dict(NONE=0, OPCODE=1, FIELD=2, ALIGN=3, SLOT=4, CAPACITY=5, READ=6, WRITE=7, ECC=8,
             BOUNDS=9, FETCH=10, STATUS=11, KILL=12, DOORBELL=13)
EVENT_DONE, EVENT_FAULT, EVENT_KILLED = 0, 1, 2
TASK_LOAD, TASK_STORE, TASK_NTT, TASK_INTT, TASK_ALU, TASK_PERM, TASK_BCONV = 0, 1, 2, 3, 4, 5, 6
ALU = dict(ADD=0, SUB=1, NEG=2, MUL=3, MULC=4, MAC=5, ADDC=6, MULADDC=7, RED=8, RESCALE=9, MODSWITCH=10)
ALU_TABLE = {ALU[name] for name in ("MULC", "ADDC", "MULADDC", "RED", "RESCALE", "MODSWITCH")}
ALU_INPUTS = {ALU["ADD"]: 2, ALU["SUB"]: 2, ALU["NEG"]: 1, ALU["MUL"]: 2, ALU["MULC"]: 1, ALU["MAC"]: 3,
              ALU["ADDC"]: 1, ALU["MULADDC"]: 1, ALU["RED"]: 1, ALU["RESCALE"]: 2, ALU["MODSWITCH"]: 2}
UNITS = ("strm", "ntt", "alu", "perm", "bconv")
UNIT_OPS = dict(strm={TASK_LOAD, TASK_STORE}, ntt={TASK_NTT, TASK_INTT}, alu={TASK_ALU},
                perm={TASK_PERM}, bconv={TASK_BCONV})


def clog2(value):
    return max(0, (value - 1).bit_length())


class Struct:
    """A packed struct, fields listed from the most significant one."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        out = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            out[name] = (word >> shift) & ((1 << width) - 1)
        return out

    def element(self, word, index):
        return self.unpack((word >> (index * self.width)) & ((1 << self.width) - 1))


def pack_array(struct, items):
    word = 0
    for index, item in enumerate(items):
        word |= struct.pack(**item) << (index * struct.width)
    return word


def desc_word(opcode, limbs, addr0=0, addr2=0, alpha=0, flags=0, galois=0, addr1=0, status=0):
    """Descriptor words 0 to 7 as one integer."""
    words = [opcode | (limbs << 8) | (alpha << 16) | (flags << 24) | (galois << 32),
             addr0, addr1, addr2, 0, 0, 0, status]
    return sum((w & (2**64 - 1)) << (64 * k) for k, w in enumerate(words))


def limb_consts(slot, epoch, limb):
    """Constants the parameter model holds for a limb, distinct per slot, epoch and limb."""
    seed = (slot * 7919 + epoch * 104729 + limb * 1299709) & 0xFFFFFFFF
    return dict(q=(seed * 3 + 1) & (2**36 - 1), mu=(seed * 5 + 2) & (2**38 - 1),
                psi=(seed * 7 + 3) & (2**36 - 1), psi_inv=(seed * 11 + 4) & (2**36 - 1),
                n_inv=(seed * 13 + 5) & (2**36 - 1))


class Geometry:
    def __init__(self, build, spad_rows):
        fig = BUILDS[build]
        self.build = build
        self.contexts = fig["contexts"]
        self.jobs = fig["jobs"]
        self.row_coefs = 2 * fig["butterflies"]
        self.butterflies = fig["butterflies"]
        self.log_n_max = fig["log_n_max"]
        self.limbs_max = fig["q_limbs"] + fig["p_limbs"]
        self.ports = fig["ports"]
        self.spad_rows = spad_rows
        ctx_w = clog2(self.contexts)
        job_w = max(1, clog2(self.jobs))
        limb_w = clog2(self.limbs_max)
        self.ctx_cfg = Struct(("ring_base", 42), ("ring_log2", 4), ("enable", 1), ("slot", 4))
        self.doorbell = Struct(("ctx", ctx_w), ("tail", 16))
        self.ctx_state = Struct(("head", 16), ("busy", 1), ("faulted", 1), ("killing", 1))
        self.event = Struct(("ctx", ctx_w), ("kind", 2), ("cause", 8), ("addr", 48))
        self.slot_info = Struct(("valid", 1), ("pending", 1), ("log_n", 5), ("q_limbs", 8),
                                ("p_limbs", 8), ("plain_t", 64), ("epoch", 16))
        self.consts = Struct(("q", 36), ("mu", 38), ("psi", 36), ("psi_inv", 36), ("n_inv", 36))
        self.dfetch_req = Struct(("ctx", ctx_w), ("addr", 48))
        self.dfetch_rsp = Struct(("ctx", ctx_w), ("desc", 512), ("err", 1))
        self.swb_req = Struct(("ctx", ctx_w), ("addr", 48), ("status", 64))
        self.swb_rsp = Struct(("ctx", ctx_w), ("err", 1))
        self.task = Struct(("job", job_w), ("ctx", ctx_w), ("epoch", 16), ("tag", 8), ("op", 4),
                           ("subop", 8), ("log_n", 5), ("limb", limb_w),
                           ("consts", self.consts.width), ("src_row", ROW_W), ("src1_row", ROW_W),
                           ("src2_row", ROW_W), ("dst_row", ROW_W), ("table_row", ROW_W),
                           ("table_idx", 16), ("count", 8), ("galois", 32), ("mem_addr", 48),
                           ("oper_end", 48), ("src_sel", 4), ("src1_sel", 4), ("src2_sel", 4),
                           ("dst_sel", 4))
        self.done = Struct(("job", job_w), ("tag", 8), ("err", 1), ("cause", 8), ("err_addr", 48))
        self.part = Struct(("base", ROW_W), ("limit", ROW_W))
        self.spad_fault = Struct(("job", job_w), ("cause", 8))

    def rows(self, log_n):
        return (1 << log_n) // self.row_coefs


class Context:
    def __init__(self):
        self.ring_base = 0
        self.ring_log2 = 1
        self.enable = 0
        self.slot = 0
        self.tail = 0
        self.head = 0
        self.descs = {}
        self.run_slot = None


class Slot:
    def __init__(self):
        self.valid = 0
        self.pending = 0
        self.log_n = 0
        self.q_limbs = 0
        self.p_limbs = 0
        self.epoch = 0
        self.refcount = 0
        self.shadow = None
        self.commit_at = None


class Job:
    """What the checker knows of one job run by a job slot.

    The checker follows the job's data as symbols. A task reads the symbols of
    its input buffers when it is issued and writes its result symbol when it
    completes, and its inputs must not change in between. A job that ends done
    must have written exactly the symbols that the opcode's formula gives.
    """

    def __init__(self, ctx, index, desc, slot, epoch, log_n, memory, row_coefs):
        self.ctx = ctx
        self.index = index
        self.desc = desc
        self.slot = slot
        self.epoch = epoch
        self.log_n = log_n
        word0 = desc & (2**64 - 1)
        self.opcode = word0 & 0xFF
        self.limbs = (word0 >> 8) & 0xFF
        self.alpha = (word0 >> 16) & 0xFF
        self.flags = (word0 >> 24) & 0xFF
        self.galois = (word0 >> 32) & 0xFFFFFFFF
        self.addr = [(desc >> (64 * (k + 1))) & (2**64 - 1) for k in range(3)]
        n = 1 << log_n
        self.limb_bytes = 9 * n // 2
        self.rows = n // row_coefs
        self.memory = dict(memory)
        self.table_limbs = 0
        if self.opcode in (OP_RESCALE, OP_MODSWITCH):
            self.table_limbs = 1
        elif self.opcode == OP_BCONV:
            self.table_limbs = -(-64 * (self.alpha + 1) // n)
        self.buffers = {}
        self.written = {}
        self.load = {}
        self.load_done = {}
        self.load_ends = {}
        self.ntt = {}
        self.ntt_done = {}
        self.store = {}
        self.store_done = {}
        self.tasks = 0
        self.errors = []
        self.abort_seen = None
        self.late_tasks = 0

    def operand_counts(self):
        """Limb counts of ADDR0, ADDR1 and ADDR2 as the opcode uses them."""
        l = self.limbs
        if self.opcode in (OP_RESCALE, OP_MODSWITCH):
            return [l, 1, l - 1]
        if self.opcode == OP_BCONV:
            return [l, self.table_limbs, self.alpha]
        if self.opcode in (OP_ADD, OP_SUB, OP_MUL, OP_MAC):
            return [l, l, l]
        return [l, 0, l]

    def outputs(self):
        return self.operand_counts()[2]

    def operand(self, k, i):
        return self.memory.get(self.addr[k] + i * self.limb_bytes, ("mem", self.addr[k] + i * self.limb_bytes))

    def expected(self, i):
        """The symbol of destination limb i, from the job semantics."""
        op, l = self.opcode, self.limbs
        if op in (OP_NTT, OP_INTT):
            return ("ntt", TASK_NTT if op == OP_NTT else TASK_INTT, self.operand(0, i), i)
        if op in (OP_ADD, OP_SUB, OP_MUL):
            subop = {OP_ADD: ALU["ADD"], OP_SUB: ALU["SUB"], OP_MUL: ALU["MUL"]}[op]
            return alu_symbol(subop, (self.operand(0, i), self.operand(1, i)), None, i)
        if op == OP_MAC:
            return alu_symbol(ALU["MAC"], (self.operand(0, i), self.operand(1, i), self.operand(2, i)), None, i)
        if op == OP_AUTO:
            return ("perm", self.galois, self.flags & 1, self.operand(0, i), i)
        if op in (OP_RESCALE, OP_MODSWITCH):
            eval_ = self.flags & 1
            last = self.operand(0, l - 1)
            if eval_:
                last = ("ntt", TASK_INTT, last, l - 1)
            fold = ALU["ADDC"] if op == OP_RESCALE else ALU["MULADDC"]
            last = alu_symbol(fold, (last,), l - 1, l - 1)
            reduced = alu_symbol(ALU["RED"], (last,), i, i)
            if eval_:
                reduced = ("ntt", TASK_NTT, reduced, i)
            final = ALU["RESCALE"] if op == OP_RESCALE else ALU["MODSWITCH"]
            return alu_symbol(final, (self.operand(0, i), reduced), i, i)
        if op == OP_BCONV:
            # Each slice's partial sum is added to those of the slices before
            s, d = self.galois & 0xFF, (self.galois >> 8) & 0xFF
            scaled = tuple(alu_symbol(ALU["MULC"], (self.operand(0, k),), k, s + k) for k in range(l))
            result = None
            for base, count in bconv_slices(l):
                partial = ("bconv", scaled[base:base + count], 64 * (1 + i) + base, d + i)
                result = partial if result is None else alu_symbol(ALU["ADD"], (partial, result),
                                                                   None, d + i)
            return result
        raise ValueError(f"no semantics for opcode {op}")


def bconv_slices(limbs):
    """First source limb and count of each slice of a BCONV."""
    return [(base, min(BCONV_SLICE, limbs - base)) for base in range(0, limbs, BCONV_SLICE)]


def alu_symbol(subop, inputs, table_idx, limb):
    return ("alu", subop, tuple(inputs), table_idx if subop in ALU_TABLE else None, limb)


class CmdEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        build = os.environ.get("AGT_BUILD", "full")
        spad_rows = int(os.environ.get("CMD_SPAD_ROWS", str(BANK_DEPTH)))
        self.geo = Geometry(build, spad_rows)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.max_cycles = 400000
        self.failures = []
        g = self.geo
        self.ctx = [Context() for _ in range(g.contexts)]
        self.slots = [Slot() for _ in range(16)]

        # Memory behind agt_strm
        self.mem = {}
        self.fetch_err = set()
        self.swb_err = set()
        self.task_err = None
        self.ready_prob = 0.8
        self.fetch_delay = (3, 30)
        self.swb_delay = (3, 30)
        self.task_delay = (10, 60)
        self.ntt_delay = (20, 80)
        self.aux_delay = dict(alu=(20, 80), perm=(20, 80), bconv=(20, 80))
        self.rate_model = False
        self.const_latency = 3
        # Job slots that agt_strm reports with read bursts in flight, as a bit mask
        self.read_busy = 0

        # Pending work of the models
        self.fetch_q = []
        self.fetch_cur = None
        self.swb_q = []
        self.swb_cur = None
        self.strm_q = []
        self.strm_cur = None
        self.ntt_q = []
        self.ntt_cur = None
        self.aux_q = {unit: [] for unit in ("alu", "perm", "bconv")}
        self.aux_cur = {unit: None for unit in ("alu", "perm", "bconv")}
        self.aux_item = {unit: None for unit in ("alu", "perm", "bconv")}
        self.memory = {}
        self.ntt_free_at = 0
        self.load_stream = {}
        self.load_due = {}
        self.const_q = []
        self.pulses = dict(doorbell=[], kill=[], clear=[], spad=[])
        self.timed = {}
        self.on_fetch = None
        self.on_status = None

        # Observations
        self.clears = []
        self.events = []
        self.status_writes = []
        self.fetches = []
        self.tasks = []
        self.acquires = []
        self.dispatches = []
        self.releases = []
        self.job_ends = []
        self.jobs = [None] * g.jobs
        self.job_log = []
        self.max_live_jobs = 0
        self.ntt_busy = 0
        self.ntt_first = None
        self.ntt_last = None
        self.end_pending = []
        self.cfg_dirty = True
        self.written = {}

    # Stimulus

    def fail(self, text):
        self.failures.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(text)

    def set_ring(self, c, base, log2, slot, enable=1):
        ctx = self.ctx[c]
        ctx.ring_base, ctx.ring_log2, ctx.slot, ctx.enable = base, log2, slot, enable
        self.cfg_dirty = True

    def set_enable(self, c, enable):
        self.ctx[c].enable = enable
        self.cfg_dirty = True

    def bind(self, c, slot):
        self.ctx[c].slot = slot
        self.cfg_dirty = True

    def commit(self, slot, log_n, q_limbs, p_limbs=0, delay=4):
        s = self.slots[slot]
        if s.pending:
            return
        s.pending = 1
        s.shadow = (log_n, q_limbs, p_limbs)
        s.commit_delay = delay
        s.commit_at = None

    def desc_addr(self, c, index):
        ctx = self.ctx[c]
        return ctx.ring_base + 64 * (index % (1 << ctx.ring_log2))

    def put(self, c, desc, ring=True):
        """Write a descriptor at the context's tail without ringing."""
        ctx = self.ctx[c]
        self.mem[self.desc_addr(c, ctx.tail)] = desc
        ctx.descs[ctx.tail & 0xFFFF] = desc
        ctx.tail = (ctx.tail + 1) & 0xFFFF
        if ring:
            self.doorbell(c, ctx.tail)

    def doorbell(self, c, tail):
        self.pulses["doorbell"].append((c, tail & 0xFFFF))

    def kill(self, c):
        self.pulses["kill"].append(c)

    def clear(self, c):
        self.pulses["clear"].append(c)

    def at(self, cycle, kind, value):
        """A doorbell, kill or clear pulse in exactly the given cycle."""
        if cycle <= self.cycle:
            self.fail(f"{kind} pulse scheduled for cycle {cycle}, now {self.cycle}")
        self.timed.setdefault(cycle, []).append((kind, value))

    def spad_fault(self, job, cause):
        self.pulses["spad"].append((job, cause))

    # Cycle loop

    def start(self):
        cocotb.start_soon(self._loop())

    def _write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    async def _loop(self):
        dut = self.dut
        self.next = self._idle_inputs()
        while True:
            await RisingEdge(dut.clk_i)
            for name, value in self.next.items():
                self._write(name, value)
            self.cur = dict(self.next)
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle > self.max_cycles:
                self.fail("cycle watchdog expired")
                raise RuntimeError("cycle watchdog expired")
            if int(dut.rst_ni.value) == 1:
                self._step()

    def _idle_inputs(self):
        g = self.geo
        return dict(doorbell_valid_i=0, doorbell_i=0, kill_valid_i=0, kill_ctx_i=0,
                    clear_valid_i=0, clear_ctx_i=0, const_req_ready_i=0, const_rsp_valid_i=0,
                    const_rsp_i=0, dfetch_req_ready_i=0, dfetch_rsp_valid_i=0, dfetch_rsp_i=0,
                    swb_req_ready_i=0, swb_rsp_valid_i=0, swb_rsp_i=0, strm_task_ready_i=0,
                    strm_done_valid_i=0, strm_done_i=0, ntt_task_ready_i=0, ntt_done_valid_i=0,
                    ntt_done_i=0, spad_fault_valid_i=0, spad_fault_i=0,
                    alu_task_ready_i=0, alu_done_valid_i=0, alu_done_i=0,
                    perm_task_ready_i=0, perm_done_valid_i=0, perm_done_i=0,
                    bconv_task_ready_i=0, bconv_done_valid_i=0, bconv_done_i=0,
                    read_busy_i=0, ctx_cfg_i=self._cfg_word(), slot_info_i=self._slot_word())

    def _cfg_word(self):
        g = self.geo
        return pack_array(g.ctx_cfg, [dict(ring_base=c.ring_base >> 6, ring_log2=c.ring_log2,
                                           enable=c.enable, slot=c.slot) for c in self.ctx])

    def _slot_word(self):
        g = self.geo
        return pack_array(g.slot_info, [dict(valid=s.valid, pending=s.pending, log_n=s.log_n,
                                             q_limbs=s.q_limbs, p_limbs=s.p_limbs, plain_t=0,
                                             epoch=s.epoch) for s in self.slots])

    def _chance(self):
        return self.rng.random() < self.ready_prob

    def _step(self):
        dut, g, cur = self.dut, self.geo, self.cur
        nxt = {}

        # agt_csr: events
        if cur["clear_valid_i"]:
            self.clears.append((self.cycle, cur["clear_ctx_i"]))
        if int(dut.ctx_event_valid_o.value):
            ev = g.event.unpack(int(dut.ctx_event_o.value))
            self.events.append((self.cycle, ev["ctx"], ev["kind"], ev["cause"], ev["addr"]))
            # agt_csr shows a fault record only while the context state says faulted
            if ev["kind"] == EVENT_FAULT and not self.state(ev["ctx"])["faulted"]:
                self.fail(f"fault event of context {ev['ctx']} while its state is not faulted")
            if ev["kind"] == EVENT_KILLED:
                ctx = self.ctx[ev["ctx"]]
                ctx.enable = 0
                ctx.head = 0
                ctx.tail = 0
                ctx.descs = {}
                self.cfg_dirty = True

        # agt_param: references
        acquire = int(dut.acquire_valid_o.value)
        release = int(dut.release_valid_o.value)
        if acquire:
            slot = int(dut.acquire_slot_o.value)
            # Pending as the unit sees it, since a commit reaches the port a cycle after the model
            if g.slot_info.element(cur["slot_info_i"], slot)["pending"]:
                self.fail(f"acquire on pending slot {slot}")

            # The dispatcher's context is not on a port, so it is read inside the unit
            c = int(dut.u_cmd.u_disp.dispatch_ctx_o.value)
            bound = g.ctx_cfg.element(cur["ctx_cfg_i"], c)["slot"]
            if slot != bound:
                self.fail(f"context {c} dispatched on slot {slot} while bound to slot {bound}")
            self.ctx[c].run_slot = slot
            self.dispatches.append((self.cycle, c, slot))
            self.slots[slot].refcount += 1
            self.acquires.append((self.cycle, slot, self.slots[slot].epoch))
        if release:
            slot = int(dut.release_slot_o.value)
            self.slots[slot].refcount -= 1
            if self.slots[slot].refcount < 0:
                self.fail(f"release of slot {slot} without a reference")
            self.releases.append((self.cycle, slot))
        for index, s in enumerate(self.slots):
            if s.pending and s.refcount == 0:
                if s.commit_at is None:
                    s.commit_at = self.cycle + s.commit_delay
                elif self.cycle >= s.commit_at:
                    s.log_n, s.q_limbs, s.p_limbs = s.shadow
                    s.valid, s.pending, s.epoch = 1, 0, (s.epoch + 1) & 0xFFFF
                    s.commit_at = None
            elif s.pending:
                s.commit_at = None

        # agt_param: constants, answered in order after a fixed latency
        if int(dut.const_req_valid_o.value) and cur["const_req_ready_i"]:
            slot = int(dut.const_req_slot_o.value)
            limb = int(dut.const_req_limb_o.value)
            value = g.consts.pack(**limb_consts(slot, self.slots[slot].epoch, limb))
            self.const_q.append((self.cycle + self.const_latency, value))
        if self.const_q and self.const_q[0][0] <= self.cycle + 1:
            nxt["const_rsp_valid_i"] = 1
            nxt["const_rsp_i"] = self.const_q.pop(0)[1]
        else:
            nxt["const_rsp_valid_i"] = 0
        nxt["const_req_ready_i"] = int(self._chance())

        # agt_strm: descriptor fetch
        if int(dut.dfetch_req_valid_o.value) and cur["dfetch_req_ready_i"]:
            req = g.dfetch_req.unpack(int(dut.dfetch_req_o.value))
            self.fetches.append((self.cycle, req["ctx"], req["addr"]))
            err = req["addr"] in self.fetch_err
            if self.on_fetch is not None:
                self.on_fetch(self.cycle, req["ctx"], req["addr"])
            due = self.cycle + self.rng.randint(*self.fetch_delay)
            self.fetch_q.append((due, g.dfetch_rsp.pack(ctx=req["ctx"], desc=self.mem.get(req["addr"], 0),
                                                        err=int(err))))
        if cur["dfetch_rsp_valid_i"] and int(dut.dfetch_rsp_ready_o.value):
            self.fetch_cur = None
        self.fetch_cur = self._present(self.fetch_q, self.fetch_cur)
        nxt["dfetch_rsp_valid_i"] = int(self.fetch_cur is not None)
        nxt["dfetch_rsp_i"] = self.fetch_cur if self.fetch_cur is not None else cur["dfetch_rsp_i"]
        nxt["dfetch_req_ready_i"] = int(self._chance())

        # agt_strm: status write-back
        if int(dut.swb_req_valid_o.value) and cur["swb_req_ready_i"]:
            req = g.swb_req.unpack(int(dut.swb_req_o.value))
            self._status_write(req)
            if self.on_status is not None:
                self.on_status(self.cycle, req["ctx"])
            err = req["addr"] in self.swb_err
            due = self.cycle + self.rng.randint(*self.swb_delay)
            self.swb_q.append((due, g.swb_rsp.pack(ctx=req["ctx"], err=int(err))))
        if cur["swb_rsp_valid_i"] and int(dut.swb_rsp_ready_o.value):
            rsp = g.swb_rsp.unpack(cur["swb_rsp_i"])
            self.ctx[rsp["ctx"]].head = (self.ctx[rsp["ctx"]].head + 1) & 0xFFFF
            self.swb_cur = None
        self.swb_cur = self._present(self.swb_q, self.swb_cur)
        nxt["swb_rsp_valid_i"] = int(self.swb_cur is not None)
        nxt["swb_rsp_i"] = self.swb_cur if self.swb_cur is not None else cur["swb_rsp_i"]
        nxt["swb_req_ready_i"] = int(self._chance())
        nxt["read_busy_i"] = self.read_busy

        # Job lifecycle outputs
        abort = int(dut.job_abort_o.value)
        parts = int(dut.part_o.value)
        self._check_parts(parts)
        if int(dut.job_end_valid_o.value):
            job = int(dut.job_end_o.value)
            self.job_ends.append((self.cycle, job))
            self.end_pending.append((self.cycle + 1, job))
        for due, job in list(self.end_pending):
            if self.cycle > due:
                if g.part.element(parts, job)["base"] != g.part.element(parts, job)["limit"]:
                    self.fail(f"partition of job slot {job} kept after its end")
                self.end_pending.remove((due, job))

        # Tasks
        for unit in UNITS:
            valid = int(getattr(dut, f"{unit}_task_valid_o").value)
            taken = valid & cur[f"{unit}_task_ready_i"]
            if taken:
                word = int(getattr(dut, f"{unit}_task_o").value)
                for j in range(g.jobs):
                    if (taken >> j) & 1:
                        self._accept_task(g.task.element(word, j), j, parts, abort, unit=unit)

        # Aborted jobs: agt_strm completes their tasks at once with an error
        for j in range(g.jobs):
            if (abort >> j) & 1:
                job = self.jobs[j]
                if job is not None and job.abort_seen is None:
                    job.abort_seen = self.cycle
                for index, (due, done, task) in enumerate(self.strm_q):
                    if done["job"] == j and not done["err"]:
                        done.update(err=1, cause=CAUSE["KILL"], err_addr=0)
                        self.strm_q[index] = (min(due, self.cycle + 2), done, task)

        # Completions
        if cur["strm_done_valid_i"] and int(dut.strm_done_ready_o.value):
            self._completed(self.strm_cur_item)
            self.strm_cur = None
        if self.strm_cur is None:
            item = self._due(self.strm_q)
            if item is not None:
                self.strm_cur_item = item
                self.strm_cur = g.done.pack(**item[1])
        nxt["strm_done_valid_i"] = int(self.strm_cur is not None)
        nxt["strm_done_i"] = self.strm_cur if self.strm_cur is not None else cur["strm_done_i"]
        if cur["ntt_done_valid_i"] and int(dut.ntt_done_ready_o.value):
            self._completed(self.ntt_cur_item)
            self.ntt_cur = None
        if self.ntt_cur is None:
            item = self._due(self.ntt_q)
            if item is not None:
                self.ntt_cur_item = item
                self.ntt_cur = g.done.pack(**item[1])
        nxt["ntt_done_valid_i"] = int(self.ntt_cur is not None)
        nxt["ntt_done_i"] = self.ntt_cur if self.ntt_cur is not None else cur["ntt_done_i"]

        for unit in ("alu", "perm", "bconv"):
            if cur[f"{unit}_done_valid_i"] and int(getattr(dut, f"{unit}_done_ready_o").value):
                self._completed(self.aux_item[unit])
                self.aux_cur[unit] = None
            if self.aux_cur[unit] is None:
                item = self._due(self.aux_q[unit])
                if item is not None:
                    self.aux_item[unit] = item
                    self.aux_cur[unit] = g.done.pack(**item[1])
            nxt[f"{unit}_done_valid_i"] = int(self.aux_cur[unit] is not None)
            nxt[f"{unit}_done_i"] = (self.aux_cur[unit] if self.aux_cur[unit] is not None
                                     else cur[f"{unit}_done_i"])
            ready = 0
            for j in range(g.jobs):
                ready |= int(self._chance()) << j
            nxt[f"{unit}_task_ready_i"] = ready

        ready = 0
        for j in range(g.jobs):
            ready |= int(self._chance()) << j
        nxt["strm_task_ready_i"] = ready
        if self.rate_model:
            # One transform unit, taking the next task while the current one runs
            waiting = sum(1 for due, _, _ in self.ntt_q if due > self.cycle)
            nxt["ntt_task_ready_i"] = (1 << g.jobs) - 1 if waiting < 2 else 0
        else:
            ready = 0
            for j in range(g.jobs):
                ready |= int(self._chance()) << j
            nxt["ntt_task_ready_i"] = ready

        # agt_csr and agt_spad pulses
        nxt.update(doorbell_valid_i=0, kill_valid_i=0, clear_valid_i=0, spad_fault_valid_i=0)
        for kind, value in self.timed.pop(self.cycle + 1, []):
            self.pulses[kind].insert(0, value)
        if self.pulses["doorbell"]:
            c, tail = self.pulses["doorbell"].pop(0)
            nxt["doorbell_valid_i"] = 1
            nxt["doorbell_i"] = g.doorbell.pack(ctx=c, tail=tail)
        if self.pulses["kill"]:
            nxt["kill_valid_i"] = 1
            nxt["kill_ctx_i"] = self.pulses["kill"].pop(0)
        if self.pulses["clear"]:
            nxt["clear_valid_i"] = 1
            nxt["clear_ctx_i"] = self.pulses["clear"].pop(0)
        if self.pulses["spad"]:
            job, cause = self.pulses["spad"].pop(0)
            nxt["spad_fault_valid_i"] = 1
            nxt["spad_fault_i"] = g.spad_fault.pack(job=job, cause=cause)
        for name in ("doorbell_i", "kill_ctx_i", "clear_ctx_i", "spad_fault_i"):
            nxt.setdefault(name, cur[name])

        if self.cfg_dirty:
            nxt["ctx_cfg_i"] = self._cfg_word()
            self.cfg_dirty = False
        else:
            nxt["ctx_cfg_i"] = cur["ctx_cfg_i"]
        nxt["slot_info_i"] = self._slot_word()

        live = sum(1 for job in self.jobs if job is not None)
        self.max_live_jobs = max(self.max_live_jobs, live)
        self.next = nxt

    def _present(self, queue, current):
        if current is not None:
            return current
        due = [item for item in queue if item[0] <= self.cycle]
        if not due:
            return None
        item = self.rng.choice(due)
        queue.remove(item)
        return item[1]

    def _due(self, queue):
        due = [item for item in queue if item[0] <= self.cycle]
        if not due:
            return None
        item = min(due, key=lambda entry: entry[0])
        queue.remove(item)
        return item

    # Checker of the job rules

    def _check_parts(self, parts):
        g = self.geo
        ranges = [g.part.element(parts, j) for j in range(g.jobs)]
        live = [(r["base"], r["limit"]) for r in ranges if r["base"] < r["limit"]]
        for a in range(len(live)):
            for b in range(a + 1, len(live)):
                if live[a][0] < live[b][1] and live[b][0] < live[a][1]:
                    self.fail(f"partitions overlap: {live}")
        for base, limit in live:
            if limit > g.spad_rows or base % PAGE_ROWS or limit % PAGE_ROWS:
                self.fail(f"partition {base}..{limit} off the page grid or past the scratchpad")

    def _job_for(self, task, j):
        job = self.jobs[j]
        if job is None:
            ctx = self.ctx[task["ctx"]]
            index = ctx.head
            desc = ctx.descs.get(index)
            if desc is None:
                self.fail(f"task for context {task['ctx']} with no descriptor at {index}")
                desc = 0
            # The binding at dispatch, which a later BIND write does not change
            bound = ctx.slot if ctx.run_slot is None else ctx.run_slot
            slot = self.slots[bound]
            job = Job(task["ctx"], index, desc, bound, slot.epoch, slot.log_n, self.memory,
                      self.geo.row_coefs)
            if task["epoch"] != slot.epoch:
                self.fail(f"job epoch {task['epoch']} is not the slot epoch {slot.epoch}")
            self.jobs[j] = job
            self.job_log.append(job)
        elif job.ctx != task["ctx"]:
            self.fail(f"job slot {j} task of context {task['ctx']} while it runs context {job.ctx}")
        return job

    def _const_limb(self, job, consts):
        for limb in range(self.geo.limbs_max):
            if self.geo.consts.pack(**limb_consts(job.slot, job.epoch, limb)) == consts:
                return limb
        return None

    def _buffer(self, job, part, row, what):
        """The symbol held by the buffer at row, which must be a buffer of the job's partition."""
        if not (part["base"] <= row and row + job.rows <= part["limit"]) or (row - part["base"]) % job.rows:
            self.fail(f"{what} buffer at row {row} is not a buffer of partition {part}")
        return job.buffers.get(row, ("empty", row))

    def _operand_of(self, job, addr):
        """Operand and limb of a memory address, and whether it is a limb of a used operand."""
        counts = job.operand_counts()
        hits = []
        for k in range(3):
            offset = addr - job.addr[k]
            if counts[k] and 0 <= offset < counts[k] * job.limb_bytes and offset % job.limb_bytes == 0:
                hits.append((k, offset // job.limb_bytes))
        return hits

    def _accept_task(self, task, j, parts, abort, unit):
        g = self.geo
        job = self._job_for(task, j)
        job.tasks += 1
        self.tasks.append((self.cycle, j, unit, task))
        if job.abort_seen is not None and self.cycle > job.abort_seen + 1:
            job.late_tasks += 1
            if job.late_tasks > 2:
                self.fail(f"job slot {j} keeps issuing after its abort")
        part = g.part.element(parts, j)
        expect = dict(job=j, epoch=job.epoch, log_n=job.log_n)
        for name, value in expect.items():
            if task[name] != value:
                self.fail(f"{unit} task field {name} is {task[name]}, expected {value}")
        op = task["op"]
        if op not in UNIT_OPS[unit]:
            self.fail(f"op {op} on the {unit} port")
            return
        reads = []
        effect = None
        climb = None
        if op not in (TASK_LOAD, TASK_STORE):
            climb = self._const_limb(job, task["consts"])
            if climb is None:
                self.fail(f"{unit} task constants are those of no limb")
            elif task["limb"] != climb:
                self.fail(f"{unit} task limb {task['limb']} with the constants of limb {climb}")

        def read(row, what):
            value = self._buffer(job, part, row, what)
            reads.append((row, value))
            return value

        def table_check():
            for t in range(job.table_limbs):
                row = task["table_row"] + t * job.rows
                if self._buffer(job, part, row, "table") != job.operand(1, t):
                    self.fail(f"{unit} task reads table limb {t} before it is loaded")

        if op == TASK_LOAD:
            hits = self._operand_of(job, task["mem_addr"])
            if not hits:
                self.fail(f"LOAD of {task['mem_addr']:#x}, no limb of an operand")
            else:
                ends = [job.addr[k] + job.operand_counts()[k] * job.limb_bytes - 1024 for k, _ in hits]
                if task["oper_end"] not in ends:
                    self.fail(f"LOAD of {task['mem_addr']:#x} with operand end {task['oper_end']:#x}")
                if hits[0][0] == 0:
                    job.load[hits[0][1]] = task["dst_row"]
            self._buffer(job, part, task["dst_row"], "LOAD")
            value = self.memory.get(task["mem_addr"], ("mem", task["mem_addr"]))
            effect = ("buffer", task["dst_row"], value)
        elif op == TASK_STORE:
            hits = [h for h in self._operand_of(job, task["mem_addr"]) if h[0] == 2]
            if not hits:
                self.fail(f"STORE to {task['mem_addr']:#x}, no limb of the destination")
            else:
                end = job.addr[2] + job.outputs() * job.limb_bytes - 1024
                if task["oper_end"] != end:
                    self.fail(f"STORE to {task['mem_addr']:#x} with operand end {task['oper_end']:#x}")
                job.store[hits[0][1]] = self.cycle
            value = read(task["src_row"], "STORE")
            effect = ("memory", task["mem_addr"], value)
        elif op in (TASK_NTT, TASK_INTT):
            value = ("ntt", op, read(task["src_row"], "transform"), climb)
            self._buffer(job, part, task["dst_row"], "transform")
            job.ntt[task["limb"]] = self.cycle
            effect = ("buffer", task["dst_row"], value)
        elif op == TASK_ALU:
            subop = task["subop"]
            if subop not in ALU_INPUTS:
                self.fail(f"ALU subop {subop}")
                return
            rows = (task["src_row"], task["src1_row"], task["src2_row"])[:ALU_INPUTS[subop]]
            inputs = tuple(read(row, "ALU") for row in rows)
            if subop in ALU_TABLE:
                table_check()
            self._buffer(job, part, task["dst_row"], "ALU")
            effect = ("buffer", task["dst_row"], alu_symbol(subop, inputs, task["table_idx"], climb))
        elif op == TASK_PERM:
            if task["src_row"] == task["dst_row"]:
                self.fail("PERM in place")
            value = ("perm", task["galois"], task["subop"] & 1, read(task["src_row"], "PERM"), climb)
            self._buffer(job, part, task["dst_row"], "PERM")
            effect = ("buffer", task["dst_row"], value)
        elif op == TASK_BCONV:
            output = task["table_idx"] // 64 - 1
            last = output % 4 == 3 or output == job.alpha - 1
            if ((task["table_idx"] % 64, task["count"]) not in bconv_slices(job.limbs)
                    or (task["subop"] & 1) != int(last)):
                self.fail(f"BCONV task index {task['table_idx']} subop {task['subop']} count {task['count']}")
            inputs = tuple(read(task["src_row"] + k * job.rows, "BCONV") for k in range(task["count"]))
            table_check()
            self._buffer(job, part, task["dst_row"], "BCONV")
            effect = ("buffer", task["dst_row"], ("bconv", inputs, task["table_idx"], climb))

        # Completion of the task
        done = dict(job=j, tag=task["tag"], err=0, cause=0, err_addr=0)
        n = 1 << job.log_n
        item_task = dict(task, reads=reads, effect=effect)
        if unit == "strm":
            blocks = job.limb_bytes // 1024
            if self.rate_model:
                # One load stream per job slot, whose latency the prefetcher hides on a contiguous stream
                share = max(1, g.ports * 64)
                start = self.cycle
                latency = 200
                if op == TASK_LOAD:
                    free_at, next_addr = self.load_stream.get(j, (0, None))
                    start = max(start, free_at)
                    latency = 20 if task["mem_addr"] == next_addr else 200
                delay = start - self.cycle + latency + blocks * 1024 // share
                if op == TASK_LOAD:
                    self.load_stream[j] = (self.cycle + delay, task["mem_addr"] + job.limb_bytes)
            else:
                delay = self.rng.randint(*self.task_delay)
            if (abort >> j) & 1:
                done.update(err=1, cause=CAUSE["KILL"])
                delay = 2
            elif self.task_err is not None:
                hit = self.task_err(job, task)
                if hit:
                    done.update(err=1, cause=hit[0], err_addr=hit[1])
                    job.errors.append(hit)
            due = self.cycle + delay
            if op == TASK_LOAD:
                # agt_strm completes the loads of a job slot in task order
                due = max(due, self.load_due.get(j, 0))
                self.load_due[j] = due
            self.strm_q.append((due, done, item_task))
        elif unit == "ntt":
            if self.rate_model:
                butterfly_cycles = (n // 2) * job.log_n // g.butterflies
                start = max(self.cycle + 1, self.ntt_free_at)
                self.ntt_free_at = start + butterfly_cycles
                self.ntt_busy += butterfly_cycles
                if self.ntt_first is None:
                    self.ntt_first = self.cycle
                due = self.ntt_free_at
            else:
                due = self.cycle + self.rng.randint(*self.ntt_delay)
            self.ntt_q.append((due, done, item_task))
        else:
            self.aux_q[unit].append((self.cycle + self.rng.randint(*self.aux_delay[unit]), done, item_task))

    def _completed(self, item):
        _, done, task = item
        job = self.jobs[done["job"]]
        if job is None:
            return
        for row, value in task["reads"]:
            if job.buffers.get(row, ("empty", row)) != value:
                self.fail(f"buffer at row {row} changed while op {task['op']} of limb {task['limb']} read it")
        if not done["err"] and task["effect"] is not None:
            kind, where, value = task["effect"]
            if kind == "buffer":
                job.buffers[where] = value
            else:
                self.memory[where] = value
                job.written[where] = value
        limb = task["limb"]
        if task["op"] == TASK_LOAD:
            job.load_done[limb] = self.cycle
            job.load_ends[task["mem_addr"]] = self.cycle
        elif task["op"] == TASK_STORE:
            job.store_done[limb] = self.cycle
        elif task["op"] in (TASK_NTT, TASK_INTT):
            job.ntt_done[limb] = self.cycle
            self.ntt_last = self.cycle

    def _check_result(self, job):
        outputs = job.outputs()
        expected = {job.addr[2] + i * job.limb_bytes: job.expected(i) for i in range(outputs)}
        if job.errors:
            self.fail(f"job of context {job.ctx} done after errors {job.errors}")
        if set(job.written) != set(expected):
            self.fail(f"job of context {job.ctx} opcode {job.opcode} wrote {len(job.written)} limbs, "
                      f"expected {outputs}")
        for addr, value in expected.items():
            if job.written.get(addr) != value:
                self.fail(f"job of context {job.ctx} opcode {job.opcode} limb at {addr:#x} "
                          f"is {job.written.get(addr)}, expected {value}")
                break

    def _status_write(self, req):
        g = self.geo
        status = req["status"]
        code, cause, epoch = status & 0xFF, (status >> 8) & 0xFF, (status >> 16) & 0xFFFF
        if status >> 32:
            self.fail("status word with reserved bits set")
        c = req["ctx"]
        ctx = self.ctx[c]
        index = ctx.head
        if req["addr"] != self.desc_addr(c, index):
            self.fail(f"status of context {c} at {req['addr']:#x}, expected {self.desc_addr(c, index):#x}")
        job = None
        for j in range(g.jobs):
            if self.jobs[j] is not None and self.jobs[j].ctx == c:
                job = self.jobs[j]
                self.jobs[j] = None
        if job is not None:
            if epoch != job.epoch:
                self.fail(f"status epoch {epoch}, job ran under {job.epoch}")
            if code == CODE_DONE:
                self._check_result(job)
        self.mem[req["addr"]] = (self.mem.get(req["addr"], 0) & ((1 << 448) - 1)) | (status << 448)
        self.status_writes.append(dict(cycle=self.cycle, ctx=c, index=index, code=code, cause=cause,
                                       epoch=epoch, ran=job is not None,
                                       stored=len(job.store_done) if job else 0))

    # Helpers for tests

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name, value in self._idle_inputs().items():
            getattr(dut, name).value = value
            self.written[name] = value
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.start()
        await RisingEdge(dut.clk_i)

    async def reset_in_traffic(self, low_cycles, first_cycle):
        """Reset the unit and every model around it, then call first_cycle for the first cycle after."""
        dut, g = self.dut, self.geo
        # Transfers decided before this edge have happened, and no later one is stepped
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.ctx = [Context() for _ in range(g.contexts)]
        self.slots = [Slot() for _ in range(16)]
        self.fetch_q, self.swb_q, self.strm_q, self.ntt_q, self.const_q = [], [], [], [], []
        self.fetch_cur = self.swb_cur = self.strm_cur = self.ntt_cur = None
        self.aux_q = {unit: [] for unit in ("alu", "perm", "bconv")}
        self.aux_cur = {unit: None for unit in ("alu", "perm", "bconv")}
        self.pulses = dict(doorbell=[], kill=[], clear=[], spad=[])
        self.timed = {}
        self.jobs = [None] * g.jobs
        self.end_pending = []
        self.ntt_free_at = 0
        self.load_due = {}
        self.cfg_dirty = True
        self.next = self._idle_inputs()
        for _ in range(low_cycles):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        first_cycle()
        self.cur = dict(self.next)
        self._step()

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk_i)
        self.fail(f"timed out waiting for {what}")
        self.describe()
        raise AssertionError(f"timed out waiting for {what}")

    def describe(self):
        log = self.dut._log
        for c in range(self.geo.contexts):
            ctx = self.ctx[c]
            if ctx.tail or ctx.head:
                log.info(f"context {c}: model head {ctx.head} tail {ctx.tail} enable {ctx.enable} "
                         f"slot {ctx.slot} state {self.state(c)} statuses {len(self.statuses(c))}")
        for j, job in enumerate(self.jobs):
            if job is not None:
                log.info(f"job slot {j}: context {job.ctx} loads {len(job.load)} done {len(job.load_done)} "
                         f"transforms {len(job.ntt)} stores {len(job.store)} stored {len(job.store_done)}")
        log.info(f"queues: fetch {len(self.fetch_q)} swb {len(self.swb_q)} strm {len(self.strm_q)} "
                 f"ntt {len(self.ntt_q)}; slots {[(s.valid, s.pending, s.refcount) for s in self.slots[:4]]}")

    def statuses(self, c):
        return [s for s in self.status_writes if s["ctx"] == c]

    def ctx_events(self, c):
        return [e[2:] for e in self.events if e[1] == c]

    def state(self, c):
        return self.geo.ctx_state.element(int(self.dut.ctx_state_o.value), c)

    def tail(self, c):
        return (int(self.dut.ctx_tail_o.value) >> (16 * c)) & 0xFFFF

    def idle(self):
        return (all(job is None for job in self.jobs) and not self.strm_q and not self.ntt_q
                and not any(self.aux_q.values()) and all(v is None for v in self.aux_cur.values())
                and not self.swb_q and self.swb_cur is None and not self.fetch_q
                and self.fetch_cur is None)

    def check(self):
        for index, s in enumerate(self.slots):
            if s.refcount < 0:
                self.fail(f"slot {index} reference count {s.refcount}")
        assert not self.failures, "\n".join(self.failures[:20])
