"""Transaction-level model of the block: registers, rings, slots and jobs."""

from dataclasses import dataclass, field

import numpy as np

from . import desc as d
from . import ops
from .ksw import keyswitch
from .memory import BLOCK_BYTES, Memory, limb_bytes
from .ring import intt, ntt


@dataclass(frozen=True)
class Build:
    name: str
    contexts: int
    job_slots: int
    axi_ports: int
    butterflies: int
    log_n_max: int
    q_limbs: int
    p_limbs: int
    log_n_min: int = 12
    param_slots: int = 16

    @property
    def limbs_max(self):
        return self.q_limbs + self.p_limbs

    @property
    def row_width(self):
        return 2 * self.butterflies

    @property
    def build0(self):
        return self.contexts | self.job_slots << 8 | self.axi_ports << 16 | self.log_n_max << 24

    @property
    def build1(self):
        return self.butterflies | self.q_limbs << 16 | self.p_limbs << 24


FULL = Build("full", contexts=64, job_slots=4, axi_ports=4, butterflies=128, log_n_max=16,
             q_limbs=48, p_limbs=48)
SMALL = Build("small", contexts=16, job_slots=2, axi_ports=1, butterflies=32, log_n_max=14,
              q_limbs=24, p_limbs=24)
# Verification only: the netlist checks simulate the synthesized top level of this one
REDUCED = Build("reduced", contexts=2, job_slots=1, axi_ports=1, butterflies=32, log_n_max=12,
                q_limbs=2, p_limbs=2, param_slots=2)
BUILDS = {"full": FULL, "small": SMALL, "reduced": REDUCED}

# Register map
ID_VALUE = 0x41475446
VERSION_VALUE = 0x00010000

REG_ID = 0x000
REG_VERSION = 0x004
REG_BUILD0 = 0x008
REG_BUILD1 = 0x00C
REG_PF_MODE = 0x010
REG_GLOBAL_IRQ_STATUS = 0x014
REG_GLOBAL_IRQ_ENABLE = 0x018
REG_COMMIT_DONE = 0x01C
REG_ECC_CORRECTED = 0x020
REG_ECC_UNCORRECTABLE = 0x024

CTX_BASE = 0x1000
CTX_STRIDE = 0x40
CTX_RING_BASE_LO = 0x00
CTX_RING_BASE_HI = 0x04
CTX_RING_LOG2 = 0x08
CTX_TAIL = 0x0C
CTX_HEAD = 0x10
CTX_BIND = 0x14
CTX_CTRL = 0x18
CTX_STATUS = 0x1C
CTX_FAULT_ADDR_LO = 0x20
CTX_FAULT_ADDR_HI = 0x24
CTX_COMPLETIONS = 0x28
CTX_IRQ_ENABLE = 0x2C
CTX_IRQ_STATUS = 0x30

SLOT_BASE = 0x4000
SLOT_STRIDE = 0x40
SLOT_LOG_N = 0x00
SLOT_LIMBS = 0x04
SLOT_PLAIN_T_LO = 0x08
SLOT_PLAIN_T_HI = 0x0C
SLOT_WIN_INDEX = 0x10
SLOT_WIN_DATA_LO = 0x14
SLOT_WIN_DATA_HI = 0x18
SLOT_COMMIT = 0x1C
SLOT_EPOCH = 0x20
SLOT_REFCOUNT = 0x24
SLOT_ACTIVE_LOG_N = 0x28
SLOT_ACTIVE_LIMBS = 0x2C

CTRL_ENABLE = 1 << 0
CTRL_KILL = 1 << 1
CTRL_CLEAR_FAULT = 1 << 2

IRQ_DONE = 1 << 0
IRQ_FAULT = 1 << 1
IRQ_KILLED = 1 << 2

GLOBAL_IRQ_COMMIT = 1 << 0
GLOBAL_IRQ_ECC_CORRECTED = 1 << 1
GLOBAL_IRQ_ECC_UNCORRECTABLE = 1 << 2

FIELDS = ("q", "mu", "psi", "psi_inv", "n_inv")
FIELD_BITS = {"q": 36, "mu": 38, "psi": 36, "psi_inv": 36, "n_inv": 36}

ADDRESS_LIMIT = 1 << 48
WORD_MASK = 0xFFFFFFFF

# Scratchpad rows, the BCONV source limit of the job checks and its slice
SPAD_ROWS = 7296
BCONV_LIMBS_MAX = 48
BCONV_SLICE = 16
TABLE_RECORD = 64

# Opcodes this build runs
SUPPORTED_OPCODES = d.SUPPORTED_OPCODES + (d.OP_KEYSWITCH,)
KEYSWITCH_DIGITS_MAX = 4


def ctx_reg(ctx, offset):
    return CTX_BASE + CTX_STRIDE * ctx + offset


def slot_reg(slot, offset):
    return SLOT_BASE + SLOT_STRIDE * slot + offset


@dataclass
class ParamSet:
    limbs_max: int
    log_n: int = 0
    q_limbs: int = 0
    p_limbs: int = 0
    plain_t: int = 0
    consts: list = None

    def __post_init__(self):
        if self.consts is None:
            # Limb constants are not reset, so they read as unknown until written
            self.consts = [dict.fromkeys(FIELDS) for _ in range(self.limbs_max)]

    def copy(self):
        return ParamSet(self.limbs_max, self.log_n, self.q_limbs, self.p_limbs, self.plain_t,
                        [dict(limb) for limb in self.consts])


@dataclass
class Slot:
    active: ParamSet
    shadow: ParamSet
    valid: bool = False
    pending: bool = False
    epoch: int = 0
    refcount: int = 0
    win_limb: int = 0
    win_field: int = 0
    win_staged: int = 0


@dataclass
class Job:
    entry: int
    address: int
    descriptor: d.Descriptor
    slot: int
    epoch: int
    params: ParamSet
    cause: int
    fault_addr: int
    released: bool = False


@dataclass
class Context:
    ring_base: int = 0
    ring_log2: int = 1
    tail: int = 0
    head: int = 0
    bind: int = 0
    enable: bool = False
    faulted: bool = False
    fault_cause: int = 0
    fault_addr: int = 0
    killing: bool = False
    completions: int = 0
    irq_enable: int = 0
    irq_status: int = 0
    job: Job = None

    def entry_address(self, index):
        return self.ring_base + 64 * (index % (1 << self.ring_log2))


@dataclass
class JobEnd:
    """What the model expects when a job ends: its status word and where it goes."""
    ctx: int
    entry: int
    status_address: int
    status: int
    ignore: list = field(default_factory=list)


class BlockModel:
    def __init__(self, build, memory=None):
        self.build = build
        self.memory = memory if memory is not None else Memory()
        self.ignore = []
        # Error responses of the memory, (start, end, "read" or "write")
        self.data_errors = []
        self.reset()

    # Reset
    def reset(self):
        build = self.build
        self.pf_mode = 2
        self.global_irq_status = 0
        self.global_irq_enable = 0
        self.commit_done = 0
        self.ecc_corrected = 0
        self.ecc_uncorrectable = 0
        self.contexts = [Context() for _ in range(build.contexts)]
        self.slots = [Slot(ParamSet(build.limbs_max), ParamSet(build.limbs_max))
                      for _ in range(build.param_slots)]
        self.dispatch_start = 0

    # Interrupt outputs
    def ctx_irq(self, ctx):
        context = self.contexts[ctx]
        return bool(context.irq_status & context.irq_enable)

    def ctx_irq_vector(self):
        return sum(1 << ctx for ctx in range(self.build.contexts) if self.ctx_irq(ctx))

    def global_irq(self):
        return bool(self.global_irq_status & self.global_irq_enable)

    def jobs_in_flight(self):
        return sum(context.job is not None for context in self.contexts)

    # Register decode
    def _decode(self, address):
        if address % 4:
            return None
        if address < 0x100:
            return ("global", None, address)
        if CTX_BASE <= address < CTX_BASE + CTX_STRIDE * self.build.contexts:
            ctx, offset = divmod(address - CTX_BASE, CTX_STRIDE)
            if offset <= CTX_IRQ_STATUS:
                return ("ctx", ctx, offset)
        if SLOT_BASE <= address < SLOT_BASE + SLOT_STRIDE * self.build.param_slots:
            slot, offset = divmod(address - SLOT_BASE, SLOT_STRIDE)
            if offset <= SLOT_ACTIVE_LIMBS:
                return ("slot", slot, offset)
        return None

    def apb_read(self, address):
        """Returns (data, pslverr); data is None where the specification leaves it undefined."""
        decoded = self._decode(address)
        if decoded is None:
            return 0, True
        kind, index, offset = decoded
        if kind == "global":
            value = {
                REG_ID: ID_VALUE,
                REG_VERSION: VERSION_VALUE,
                REG_BUILD0: self.build.build0,
                REG_BUILD1: self.build.build1,
                REG_PF_MODE: self.pf_mode,
                REG_GLOBAL_IRQ_STATUS: self.global_irq_status,
                REG_GLOBAL_IRQ_ENABLE: self.global_irq_enable,
                REG_COMMIT_DONE: self.commit_done,
                REG_ECC_CORRECTED: self.ecc_corrected,
                REG_ECC_UNCORRECTABLE: self.ecc_uncorrectable,
            }.get(offset)
            return (0, True) if value is None else (value, False)
        if kind == "ctx":
            context = self.contexts[index]
            status = (int(context.job is not None) | int(context.faulted) << 1
                      | int(context.killing) << 2 | context.fault_cause << 8)
            value = {
                CTX_RING_BASE_LO: context.ring_base & 0xFFFFFFC0,
                CTX_RING_BASE_HI: (context.ring_base >> 32) & 0xFFFF,
                CTX_RING_LOG2: context.ring_log2,
                CTX_TAIL: context.tail,
                CTX_HEAD: context.head,
                CTX_BIND: context.bind,
                CTX_CTRL: int(context.enable),
                CTX_STATUS: status,
                CTX_FAULT_ADDR_LO: context.fault_addr & WORD_MASK,
                CTX_FAULT_ADDR_HI: (context.fault_addr >> 32) & 0xFFFF,
                CTX_COMPLETIONS: context.completions,
                CTX_IRQ_ENABLE: context.irq_enable,
                CTX_IRQ_STATUS: context.irq_status,
            }[offset]
            return value, False
        slot = self.slots[index]
        shadow = slot.shadow
        constant = shadow.consts[slot.win_limb][FIELDS[slot.win_field]]
        if offset in (SLOT_WIN_DATA_LO, SLOT_WIN_DATA_HI) and constant is None:
            return None, False
        constant = constant or 0
        value = {
            SLOT_LOG_N: shadow.log_n,
            SLOT_LIMBS: shadow.q_limbs | shadow.p_limbs << 8,
            SLOT_PLAIN_T_LO: shadow.plain_t & WORD_MASK,
            SLOT_PLAIN_T_HI: shadow.plain_t >> 32,
            SLOT_WIN_INDEX: slot.win_limb | slot.win_field << 8,
            SLOT_WIN_DATA_LO: constant & WORD_MASK,
            SLOT_WIN_DATA_HI: constant >> 32,
            SLOT_COMMIT: int(slot.pending) | int(slot.valid) << 1,
            SLOT_EPOCH: slot.epoch,
            SLOT_REFCOUNT: slot.refcount,
            SLOT_ACTIVE_LOG_N: slot.active.log_n,
            SLOT_ACTIVE_LIMBS: slot.active.q_limbs | slot.active.p_limbs << 8,
        }[offset]
        return value, False

    def apb_write(self, address, data, strb=0xF):
        """Applies a register write and returns the expected PSLVERR."""
        decoded = self._decode(address)
        if decoded is None or strb != 0xF:
            return True
        kind, index, offset = decoded
        data &= WORD_MASK
        if kind == "global":
            return self._write_global(offset, data)
        if kind == "ctx":
            return self._write_ctx(index, offset, data)
        return self._write_slot(index, offset, data)

    def _write_global(self, offset, data):
        if offset == REG_PF_MODE:
            if data & 3 == 3:
                return True
            self.pf_mode = data & 3
        elif offset == REG_GLOBAL_IRQ_STATUS:
            self.global_irq_status &= ~data & 0x7
        elif offset == REG_GLOBAL_IRQ_ENABLE:
            self.global_irq_enable = data & 0x7
        elif offset == REG_COMMIT_DONE:
            self.commit_done &= ~data & 0xFFFF
        elif offset == REG_ECC_CORRECTED:
            self.ecc_corrected = 0
        elif offset == REG_ECC_UNCORRECTABLE:
            self.ecc_uncorrectable = 0
        else:
            return True
        return False

    def _write_ctx(self, ctx, offset, data):
        context = self.contexts[ctx]
        ring_locked = context.enable or context.job is not None
        if offset == CTX_RING_BASE_LO:
            if ring_locked:
                return True
            context.ring_base = (context.ring_base & ~WORD_MASK) | (data & 0xFFFFFFC0)
        elif offset == CTX_RING_BASE_HI:
            if ring_locked:
                return True
            context.ring_base = (context.ring_base & WORD_MASK) | (data & 0xFFFF) << 32
        elif offset == CTX_RING_LOG2:
            if ring_locked or not 1 <= data & 0xF <= 12:
                return True
            context.ring_log2 = data & 0xF
        elif offset == CTX_TAIL:
            if context.killing:
                return True
            tail = data & 0xFFFF
            if (tail - context.head) % (1 << 16) > 1 << context.ring_log2:
                self._context_fault(ctx, d.CAUSE_DOORBELL, 0)
            else:
                context.tail = tail
            self.dispatch()
        elif offset == CTX_BIND:
            context.bind = data & 0xF
        elif offset == CTX_CTRL:
            context.enable = bool(data & CTRL_ENABLE)
            if data & CTRL_CLEAR_FAULT:
                context.faulted = False
                context.fault_cause = 0
                context.fault_addr = 0
            if data & CTRL_KILL:
                self._kill(ctx)
            self.dispatch()
        elif offset == CTX_IRQ_ENABLE:
            context.irq_enable = data & 0x7
        elif offset == CTX_IRQ_STATUS:
            context.irq_status &= ~data & 0x7
        else:
            return True
        return False

    def _write_slot(self, index, offset, data):
        slot = self.slots[index]
        shadow = slot.shadow
        build = self.build
        if offset in (SLOT_LOG_N, SLOT_LIMBS, SLOT_PLAIN_T_LO, SLOT_PLAIN_T_HI,
                      SLOT_WIN_DATA_LO, SLOT_WIN_DATA_HI) and slot.pending:
            return True
        if offset == SLOT_LOG_N:
            if not build.log_n_min <= data & 0x1F <= build.log_n_max:
                return True
            shadow.log_n = data & 0x1F
        elif offset == SLOT_LIMBS:
            q_limbs, p_limbs = data & 0xFF, (data >> 8) & 0xFF
            if not 1 <= q_limbs <= build.q_limbs or p_limbs > build.p_limbs:
                return True
            shadow.q_limbs, shadow.p_limbs = q_limbs, p_limbs
        elif offset == SLOT_PLAIN_T_LO:
            shadow.plain_t = (shadow.plain_t & ~WORD_MASK) | data
        elif offset == SLOT_PLAIN_T_HI:
            shadow.plain_t = (shadow.plain_t & WORD_MASK) | data << 32
        elif offset == SLOT_WIN_INDEX:
            limb, field_index = data & 0x7F, (data >> 8) & 0x7
            if limb >= build.limbs_max or field_index > 4:
                return True
            slot.win_limb, slot.win_field = limb, field_index
        elif offset == SLOT_WIN_DATA_LO:
            slot.win_staged = data
        elif offset == SLOT_WIN_DATA_HI:
            name = FIELDS[slot.win_field]
            value = (slot.win_staged | data << 32) & ((1 << FIELD_BITS[name]) - 1)
            shadow.consts[slot.win_limb][name] = value
        elif offset == SLOT_COMMIT:
            if data & 1 and not slot.pending:
                slot.pending = True
                self._try_commit(index)
                self.dispatch()
        else:
            return True
        return False

    # Slots
    def _try_commit(self, index):
        slot = self.slots[index]
        if not slot.pending or slot.refcount:
            return
        slot.active, slot.shadow = slot.shadow, slot.active
        slot.epoch = (slot.epoch + 1) & 0xFFFF
        slot.valid = True
        slot.pending = False
        self.commit_done |= 1 << index
        self.global_irq_status |= GLOBAL_IRQ_COMMIT

    # Scratchpad errors
    def ecc_words(self, count, corrected):
        """Scratchpad words read with a corrected or an uncorrectable error.

        The counters saturate. An uncorrectable word faults the job that read it,
        which the caller gives the job, since the model cannot foresee the read.
        """
        if corrected:
            self.ecc_corrected = min(self.ecc_corrected + count, WORD_MASK)
            self.global_irq_status |= GLOBAL_IRQ_ECC_CORRECTED
        else:
            self.ecc_uncorrectable = min(self.ecc_uncorrectable + count, WORD_MASK)
            self.global_irq_status |= GLOBAL_IRQ_ECC_UNCORRECTABLE

    # Contexts
    def _context_fault(self, ctx, cause, address):
        context = self.contexts[ctx]
        context.faulted = True
        context.fault_cause = cause
        context.fault_addr = address & (ADDRESS_LIMIT - 1)
        context.irq_status |= IRQ_FAULT

    def _kill(self, ctx):
        context = self.contexts[ctx]
        if context.job is not None:
            context.killing = True
        else:
            self._kill_done(ctx)

    def _kill_done(self, ctx):
        context = self.contexts[ctx]
        context.head = 0
        context.tail = 0
        context.faulted = False
        context.fault_cause = 0
        context.fault_addr = 0
        context.enable = False
        context.killing = False
        context.irq_status |= IRQ_KILLED

    def _check(self, descriptor, slot):
        """Dispatch checks in order of precedence; returns (cause, address)."""
        opcode = descriptor.opcode
        if opcode not in SUPPORTED_OPCODES:
            return d.CAUSE_OPCODE, 0
        if not slot.valid:
            return d.CAUSE_SLOT, 0
        params = slot.active
        if not field_ok(descriptor, params):
            return d.CAUSE_FIELD, 0
        for index in checked_addresses(opcode):
            address = descriptor.addr[index]
            if address % BLOCK_BYTES or address >= ADDRESS_LIMIT:
                return d.CAUSE_ALIGN, address
        if opcode == d.OP_BCONV and bconv_rows(descriptor, params.log_n, self.build) > SPAD_ROWS:
            return d.CAUSE_CAPACITY, 0
        if opcode == d.OP_KEYSWITCH and keyswitch_overlap(descriptor, params):
            return d.CAUSE_FIELD, 0
        if opcode == d.OP_BCONV and bconv_overlap(descriptor, params):
            return d.CAUSE_FIELD, 0
        return d.CAUSE_NONE, 0

    def dispatch(self):
        """Dispatches every eligible head job.

        The block's choice among contexts waiting for a job slot is free, so the model
        does not limit jobs in flight, and tests never commit a slot while jobs of it
        wait for a job slot.
        """
        count = self.build.contexts
        for step in range(count):
            ctx = (self.dispatch_start + step) % count
            context = self.contexts[ctx]
            if (context.job is not None or not context.enable or context.faulted
                    or context.killing or context.head == context.tail):
                continue
            slot = self.slots[context.bind]
            if slot.pending:
                continue
            address = context.entry_address(context.head)
            descriptor = d.Descriptor.decode(self.memory.read(address, d.DESC_BYTES))
            cause, fault_addr = self._check(descriptor, slot)
            slot.refcount += 1
            context.job = Job(entry=context.head, address=address, descriptor=descriptor,
                              slot=context.bind, epoch=slot.epoch, params=slot.active.copy(),
                              cause=cause, fault_addr=fault_addr)
            self.dispatch_start = (ctx + 1) % count

    def fetch_error(self, ctx):
        """The fetch of the context's head descriptor got SLVERR or DECERR.

        The model dispatches at the doorbell, so the job it holds goes back to pending,
        and the context faults with the descriptor's address and writes no status.
        """
        context = self.contexts[ctx]
        job = context.job
        if job is None:
            raise AssertionError(f"context {ctx} has no descriptor to fail")
        self.slots[job.slot].refcount -= 1
        context.job = None
        self._context_fault(ctx, d.CAUSE_FETCH, job.address)
        self._try_commit(job.slot)

    def job_release(self, ctx):
        """The job has ended and its status write is on its way.

        The job's slot reference is released here, before the status write
        completes, so a pending commit of its slot can complete and other
        contexts' jobs can be dispatched. The context itself keeps the job until
        job_end.
        """
        job = self.contexts[ctx].job
        if job is None or job.released:
            return
        job.released = True
        self.slots[job.slot].refcount -= 1
        self._try_commit(job.slot)
        self.dispatch()

    def job_end(self, ctx, write_error=False):
        """Ends the context's job as the block does and returns what it must have written.

        With write_error the status write-back got SLVERR or DECERR, so the status word
        stays unwritten and, outside a kill, the context faults with cause STATUS.
        """
        context = self.contexts[ctx]
        job = context.job
        if job is None:
            raise AssertionError(f"context {ctx} has no job in flight")
        ignore = []
        if not context.killing and not job.cause:
            job.cause, job.fault_addr = self.data_fault(job)
            if not job.cause and factor_high(job.descriptor, job.params, self.memory):
                job.cause, job.fault_addr = d.CAUSE_FIELD, 0
            if job.cause:
                ignore = self.destination_ranges(job)
            else:
                # A KEYSWITCH leaves its workspace undefined
                ignore = self.workspace_ranges(job)
        if context.killing:
            code, cause = d.CODE_KILLED, d.CAUSE_KILL
            ignore = self.destination_ranges(job)
        elif job.cause:
            code, cause = d.CODE_FAULT, job.cause
        else:
            code, cause = d.CODE_DONE, d.CAUSE_NONE
            self.execute(job)
        status = d.encode_status(code, cause, job.epoch)
        status_address = job.address + d.STATUS_OFFSET
        if not write_error:
            self.memory.write_u64(status_address, status)
        self.ignore += ignore

        self.job_release(ctx)
        context.job = None
        context.head = (context.head + 1) & 0xFFFF
        if code == d.CODE_DONE:
            context.completions = (context.completions + 1) & WORD_MASK
            context.irq_status |= IRQ_DONE
        elif code == d.CODE_FAULT:
            self._context_fault(ctx, cause, job.fault_addr)
        else:
            self._kill_done(ctx)
        if write_error and code != d.CODE_KILLED:
            self._context_fault(ctx, d.CAUSE_STATUS, job.address)
        self.dispatch()
        return JobEnd(ctx, job.entry, status_address, status, ignore)

    # Job semantics
    def destination_ranges(self, job):
        """Ranges a job that ends early leaves undefined: its destinations and workspace."""
        ranges = operand_ranges(job.descriptor, job.params)
        return [(start, start + length) for start, length in ranges["write"] + ranges["work"]]

    def workspace_ranges(self, job):
        return [(start, start + length) for start, length in
                operand_ranges(job.descriptor, job.params)["work"]]

    def data_fault(self, job):
        """READ or WRITE from the error ranges that the job's data transfers meet.

        A job reads every block of its operands and writes every block of its
        destination, so an error range inside one operand decides the outcome. Tests
        place one erroneous block per job, so its address is the fault address.
        """
        ranges = operand_ranges(job.descriptor, job.params)
        for kind, cause in (("read", d.CAUSE_READ), ("write", d.CAUSE_WRITE)):
            for start, length in ranges[kind]:
                for error_start, error_end, error_kind in self.data_errors:
                    if error_kind != kind or error_end <= start or start + length <= error_start:
                        continue
                    block = max(start, error_start) // BLOCK_BYTES * BLOCK_BYTES
                    return cause, block
        return d.CAUSE_NONE, 0

    def execute(self, job):
        descriptor = job.descriptor
        result = execute_job(descriptor, job.params, self.memory)
        if descriptor.opcode == d.OP_KEYSWITCH:
            # Every source limb is read before any destination limb is written
            for address, limbs in zip(descriptor.addr[2:4], result):
                self.memory.write_limbs(address, limbs)
            return result
        self.memory.write_limbs(descriptor.addr[2], result)
        return result


def field_ok(descriptor, params):
    """The FIELD check of the Job checks table, for a supported opcode and a valid slot."""
    opcode = descriptor.opcode
    limbs = descriptor.limbs
    total = params.q_limbs + params.p_limbs
    galois = descriptor.galois
    if opcode in (d.OP_NTT, d.OP_INTT) + d.ELEMENTWISE_OPCODES:
        return 1 <= limbs <= total and not (descriptor.flags or descriptor.alpha or galois)
    if opcode == d.OP_AUTOMORPHISM:
        return (1 <= limbs <= total and galois % 2 == 1 and galois < 2 << params.log_n
                and descriptor.flags <= 1 and not descriptor.alpha)
    if opcode in (d.OP_RESCALE, d.OP_MODSWITCH):
        return (2 <= limbs <= params.q_limbs and descriptor.flags <= 1
                and not (descriptor.alpha or galois))
    if opcode == d.OP_KEYSWITCH:
        alpha = descriptor.alpha
        return (1 <= limbs <= params.q_limbs and 1 <= alpha <= params.p_limbs
                and params.q_limbs <= KEYSWITCH_DIGITS_MAX * alpha
                and not (descriptor.flags or galois))
    first_source = galois & 0xFF
    first_destination = (galois >> 8) & 0xFF
    outputs = descriptor.alpha
    disjoint = (first_source + limbs <= first_destination
                or first_destination + outputs <= first_source)
    return (1 <= limbs <= BCONV_LIMBS_MAX and outputs >= 1 and first_source + limbs <= total
            and first_destination + outputs <= total and disjoint and not descriptor.flags
            and not galois >> 16)


def checked_addresses(opcode):
    if opcode in (d.OP_NTT, d.OP_INTT, d.OP_AUTOMORPHISM):
        return (0, 2)
    if opcode == d.OP_KEYSWITCH:
        return range(6)
    return (0, 1, 2)


def keyswitch_lengths(log_n, q_limbs, p_limbs, limbs, alpha):
    """Byte lengths of the KEYSWITCH operand ranges of the specification."""
    step = limb_bytes(log_n)
    key_digits = -(-q_limbs // alpha)
    records = -(-limbs // alpha) * (1 + limbs + p_limbs) + 4 + limbs
    table = -(-TABLE_RECORD * records // (1 << log_n))
    return {"source": limbs * step, "table": table * step, "destination": limbs * step,
            "key": 2 * key_digits * (q_limbs + p_limbs) * step,
            "workspace": 2 * (limbs + p_limbs) * step}


def keyswitch_overlap(descriptor, params):
    """The operand pairs of a KEYSWITCH that overlap and must not, by name."""
    lengths = keyswitch_lengths(params.log_n, params.q_limbs, params.p_limbs, descriptor.limbs,
                                descriptor.alpha)
    addr = descriptor.addr
    ranges = {
        "source": (addr[0], lengths["source"]),
        "table": (addr[1], lengths["table"]),
        "destination0": (addr[2], lengths["destination"]),
        "destination1": (addr[3], lengths["destination"]),
        "key": (addr[4], lengths["key"]),
        "workspace": (addr[5], lengths["workspace"]),
    }
    pairs = [("workspace", other) for other in
             ("source", "table", "key", "destination0", "destination1")]
    pairs += [("destination0", "destination1")]
    pairs += [(destination, other) for destination in ("destination0", "destination1")
              for other in ("key", "table")]
    found = []
    for first, second in pairs:
        (start, length), (other_start, other_length) = ranges[first], ranges[second]
        if start < other_start + other_length and other_start < start + length:
            found.append((first, second))
    return found


def bconv_overlap(descriptor, params):
    """Whether a BCONV destination meets its source or its table."""
    step = limb_bytes(params.log_n)
    addr = descriptor.addr
    start, length = addr[2], step * descriptor.alpha
    reads = [(addr[0], step * descriptor.limbs),
             (addr[1], step * table_limbs(d.OP_BCONV, descriptor.alpha, params.log_n))]
    return any(other < start + length and start < other + other_length
               for other, other_length in reads)


def table_limbs(opcode, outputs, log_n):
    """T, the constant table's length in limbs."""
    if opcode in (d.OP_RESCALE, d.OP_MODSWITCH):
        return 1
    if opcode == d.OP_BCONV:
        return -(-TABLE_RECORD * (outputs + 1) // (1 << log_n))
    return 0


def bconv_rows(descriptor, log_n, build):
    """Scratchpad rows of a BCONV's working set, one slice of its source limbs."""
    table = table_limbs(d.OP_BCONV, descriptor.alpha, log_n)
    if descriptor.limbs > BCONV_SLICE:
        buffers = BCONV_SLICE + 10 + table
    else:
        buffers = descriptor.limbs + 8 + table
    return buffers * (1 << log_n) // build.row_width


def operand_ranges(descriptor, params):
    """Byte ranges (start, length) that a job reads and writes, and its workspace."""
    log_n = params.log_n
    step = limb_bytes(log_n)
    opcode = descriptor.opcode
    limbs = descriptor.limbs
    addr = descriptor.addr
    if opcode == d.OP_KEYSWITCH:
        return keyswitch_ranges(descriptor, params)
    reads = [(addr[0], step * limbs)]
    if opcode in d.ELEMENTWISE_OPCODES:
        reads.append((addr[1], step * limbs))
    if opcode == d.OP_MAC:
        reads.append((addr[2], step * limbs))
    table = table_limbs(opcode, descriptor.alpha, log_n)
    if table:
        reads.append((addr[1], step * table))
    outputs = limbs
    if opcode in (d.OP_RESCALE, d.OP_MODSWITCH):
        outputs = limbs - 1
    elif opcode == d.OP_BCONV:
        outputs = descriptor.alpha
        # Slices after the first read back the partial sums
        if limbs > BCONV_SLICE:
            reads.append((addr[2], step * outputs))
    return {"read": reads, "write": [(addr[2], step * outputs)], "work": []}


def keyswitch_ranges(descriptor, params):
    """A KEYSWITCH reads its source, table and the key limbs of its digits.

    Key polynomial (j, c) is read only for the digits below ceil(l/alpha), and
    only its limbs below l and its K special limbs.
    """
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    limbs, alpha = descriptor.limbs, descriptor.alpha
    step = limb_bytes(params.log_n)
    lengths = keyswitch_lengths(params.log_n, q_limbs, p_limbs, limbs, alpha)
    addr = descriptor.addr
    reads = [(addr[0], lengths["source"]), (addr[1], lengths["table"])]
    for polynomial in range(2 * -(-limbs // alpha)):
        start = addr[4] + polynomial * (q_limbs + p_limbs) * step
        reads += [(start, limbs * step), (start + q_limbs * step, p_limbs * step)]
    writes = [(addr[2], lengths["destination"]), (addr[3], lengths["destination"])]
    return {"read": reads, "write": writes, "work": [(addr[5], lengths["workspace"])]}


def read_key(memory, address, params, limbs, alpha):
    """The key polynomials of a KEYSWITCH, shape (dnum, 2, Q + K, N).

    Limbs that the job does not read are left zero.
    """
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    size = 1 << params.log_n
    step = limb_bytes(params.log_n)
    key_digits = -(-q_limbs // alpha)
    key = np.zeros((key_digits, 2, q_limbs + p_limbs, size), dtype=np.uint64)
    for digit in range(-(-limbs // alpha)):
        for component in range(2):
            start = address + (2 * digit + component) * (q_limbs + p_limbs) * step
            key[digit, component, :limbs] = memory.read_limbs(start, params.log_n, limbs)
            key[digit, component, q_limbs:] = memory.read_limbs(start + q_limbs * step,
                                                                params.log_n, p_limbs)
    return key


def conversion_factors(descriptor, params):
    """(table value index, modulus) of every factor that base conversion multiplies by.

    These are the values that the conversion unit checks against their output
    modulus. BCONV uses record 1 + j for output j. KEYSWITCH uses record b + 1 + m
    of each digit for every extended limb m outside the digit, and record d + 4 + i
    of ModDown for every ciphertext limb i.
    """
    consts = params.consts
    limbs, alpha = descriptor.limbs, descriptor.alpha
    if descriptor.opcode == d.OP_BCONV:
        first_destination = (descriptor.galois >> 8) & 0xFF
        return [(TABLE_RECORD * (1 + j) + i, consts[first_destination + j]["q"])
                for j in range(alpha) for i in range(limbs)]
    if descriptor.opcode != d.OP_KEYSWITCH:
        return []
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    extended = limbs + p_limbs
    digits = -(-limbs // alpha)

    def modulus(m):
        return consts[m]["q"] if m < limbs else consts[q_limbs + m - limbs]["q"]

    factors = []
    for digit in range(digits):
        base = digit * (1 + extended)
        own = range(digit * alpha, min((digit + 1) * alpha, limbs))
        for m in range(extended):
            if m in own:
                continue
            factors += [(TABLE_RECORD * (base + 1 + m) + t - digit * alpha, modulus(m))
                        for t in own]
    down = digits * (1 + extended)
    factors += [(TABLE_RECORD * (down + 4 + i) + k, consts[i]["q"])
                for i in range(limbs) for k in range(p_limbs)]
    return factors


def factor_high(descriptor, params, memory):
    """Whether a conversion factor of the job's table is at or above its modulus."""
    factors = conversion_factors(descriptor, params)
    if not factors:
        return False
    size = 1 << params.log_n
    last = max(index for index, _ in factors)
    table = memory.read_limbs(descriptor.addr[1], params.log_n, last // size + 1).reshape(-1)
    return any(int(table[index]) >= modulus for index, modulus in factors)


def execute_job(descriptor, params, memory):
    """The destination limbs of a job that passed its checks, from the memory image."""
    opcode = descriptor.opcode
    limbs = descriptor.limbs
    log_n = params.log_n
    addr = descriptor.addr
    consts = params.consts
    moduli = [consts[limb]["q"] for limb in range(limbs)]
    if opcode == d.OP_BCONV:
        first_source = descriptor.galois & 0xFF
        first_destination = (descriptor.galois >> 8) & 0xFF
        source_moduli = [consts[first_source + limb]["q"] for limb in range(limbs)]
        destination_moduli = [consts[first_destination + limb]["q"]
                              for limb in range(descriptor.alpha)]
        source = memory.read_limbs(addr[0], log_n, limbs)
        table = memory.read_limbs(addr[1], log_n, table_limbs(opcode, descriptor.alpha, log_n))
        return ops.bconv(source, table, source_moduli, destination_moduli)
    source = memory.read_limbs(addr[0], log_n, limbs)
    if opcode == d.OP_KEYSWITCH:
        alpha = descriptor.alpha
        key = read_key(memory, addr[4], params, limbs, alpha)
        return keyswitch(params, source, alpha, key)
    if opcode == d.OP_NTT:
        return ntt(source, moduli, [consts[limb]["psi"] for limb in range(limbs)])
    if opcode == d.OP_INTT:
        return intt(source, moduli, [consts[limb]["psi_inv"] for limb in range(limbs)])
    if opcode in d.ELEMENTWISE_OPCODES:
        second = memory.read_limbs(addr[1], log_n, limbs)
        if opcode == d.OP_ADD:
            return ops.add(source, second, moduli)
        if opcode == d.OP_SUB:
            return ops.sub(source, second, moduli)
        if opcode == d.OP_MUL:
            return ops.mul(source, second, moduli)
        return ops.mac(source, second, memory.read_limbs(addr[2], log_n, limbs), moduli)
    eval_domain = bool(descriptor.flags & d.FLAG_EVAL)
    if opcode == d.OP_AUTOMORPHISM:
        return ops.automorphism(source, moduli, descriptor.galois, eval_domain)
    table = memory.read_limbs(addr[1], log_n, 1)
    return ops.rescale(source, table, consts[:limbs], opcode == d.OP_MODSWITCH, eval_domain)


def reduce_limbs(limbs, moduli):
    """Residues of arbitrary 36-bit values, for building test operands."""
    limbs = np.asarray(limbs, dtype=np.uint64)
    return limbs % np.asarray(moduli, dtype=np.uint64)[:, None]
