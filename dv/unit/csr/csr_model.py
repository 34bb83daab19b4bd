"""Register model of the APB port, written from the interface specification."""

import copy
from dataclasses import dataclass, field

BUILDS = {
    "full": dict(contexts=64, job_slots=4, axi_ports=4, log_n_max=16, butterflies=128, q_limbs=48, p_limbs=48),
    "small": dict(contexts=16, job_slots=2, axi_ports=1, log_n_max=14, butterflies=32, q_limbs=24, p_limbs=24),
}

SLOTS = 16
LOG_N_MIN = 12
MASK32 = 0xFFFF_FFFF
ADDR_MASK = (1 << 48) - 1

# Global registers
ID, VERSION, BUILD0, BUILD1 = 0x000, 0x004, 0x008, 0x00C
PF_MODE, GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ENABLE = 0x010, 0x014, 0x018
COMMIT_DONE, ECC_CORRECTED, ECC_UNCORRECTABLE = 0x01C, 0x020, 0x024
GLOBAL_REGS = [ID, VERSION, BUILD0, BUILD1, PF_MODE, GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ENABLE,
               COMMIT_DONE, ECC_CORRECTED, ECC_UNCORRECTABLE]

# Context registers
RING_BASE_LO, RING_BASE_HI, RING_LOG2, TAIL, HEAD, BIND, CTRL = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18
STATUS, FAULT_ADDR_LO, FAULT_ADDR_HI, COMPLETIONS, IRQ_ENABLE, IRQ_STATUS = 0x1C, 0x20, 0x24, 0x28, 0x2C, 0x30
CTX_REGS = [RING_BASE_LO, RING_BASE_HI, RING_LOG2, TAIL, HEAD, BIND, CTRL, STATUS, FAULT_ADDR_LO,
            FAULT_ADDR_HI, COMPLETIONS, IRQ_ENABLE, IRQ_STATUS]

# Parameter slot registers
LOG_N, LIMBS, PLAIN_T_LO, PLAIN_T_HI, WIN_INDEX, WIN_DATA_LO, WIN_DATA_HI = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18
COMMIT, EPOCH, REFCOUNT, ACTIVE_LOG_N, ACTIVE_LIMBS = 0x1C, 0x20, 0x24, 0x28, 0x2C
SLOT_REGS = [LOG_N, LIMBS, PLAIN_T_LO, PLAIN_T_HI, WIN_INDEX, WIN_DATA_LO, WIN_DATA_HI, COMMIT, EPOCH,
             REFCOUNT, ACTIVE_LOG_N, ACTIVE_LIMBS]
SHADOW_REGS = [LOG_N, LIMBS, PLAIN_T_LO, PLAIN_T_HI, WIN_DATA_LO, WIN_DATA_HI]

FIELD_WIDTHS = [36, 38, 36, 36, 36]  # Q, MU, PSI, PSI_INV, N_INV

IRQ_DONE, IRQ_FAULT, IRQ_KILLED = 1, 2, 4
GIRQ_COMMIT, GIRQ_ECC_CORRECTED, GIRQ_ECC_UNCORRECTABLE = 1, 2, 4


def ctx_addr(c, offset):
    return 0x1000 + 0x40 * c + offset


def slot_addr(s, offset):
    return 0x4000 + 0x40 * s + offset


@dataclass
class ParamSet:
    log_n: int = 0
    q_limbs: int = 0
    p_limbs: int = 0
    plain_t: int = 0
    # (limb, field) -> value; a missing key is a constant never written
    consts: dict = field(default_factory=dict)


@dataclass
class Slot:
    active: ParamSet = field(default_factory=ParamSet)
    shadow: ParamSet = field(default_factory=ParamSet)
    epoch: int = 0
    refcount: int = 0
    valid: bool = False
    pending: bool = False
    win_limb: int = 0
    win_field: int = 0
    win_low: int = 0


@dataclass
class Context:
    ring_base: int = 0
    ring_log2: int = 1
    bind: int = 0
    enable: int = 0
    irq_enable: int = 0
    irq_status: int = 0
    fault_cause: int = 0
    fault_addr: int = 0
    completions: int = 0
    # Driven by the command unit, which keeps TAIL and decides faults
    tail: int = 0
    head: int = 0
    busy: int = 0
    faulted: int = 0
    killing: int = 0


class CsrModel:
    def __init__(self, build):
        self.cfg = BUILDS[build]
        self.contexts = self.cfg["contexts"]
        self.limbs_max = self.cfg["q_limbs"] + self.cfg["p_limbs"]
        self.reset()

    def reset(self):
        self.pf_mode = 2
        self.girq_status = 0
        self.girq_enable = 0
        self.commit_done = 0
        self.ecc_corrected = 0
        self.ecc_uncorrectable = 0
        self.ctx = [Context() for _ in range(self.contexts)]
        self.slots = [Slot() for _ in range(SLOTS)]
        self.pulses = []

    # Address decode

    def decode(self, addr):
        if addr & 3:
            return None
        if addr < 0x100:
            return ("global", None, addr) if addr in GLOBAL_REGS else None
        if 0x1000 <= addr < 0x2000:
            index, offset = (addr - 0x1000) >> 6, addr & 0x3F
            if index < self.contexts and offset in CTX_REGS:
                return ("ctx", index, offset)
            return None
        if 0x4000 <= addr < 0x4000 + 0x40 * SLOTS:
            index, offset = (addr - 0x4000) >> 6, addr & 0x3F
            if offset in SLOT_REGS:
                return ("slot", index, offset)
        return None

    # Reads: (value, error); value None means the specification leaves it open

    def read(self, addr):
        where = self.decode(addr)
        if where is None:
            return 0, True
        kind, index, offset = where
        if kind == "global":
            return self._read_global(offset), False
        if kind == "ctx":
            return self._read_ctx(self.ctx[index], offset), False
        return self._read_slot(self.slots[index], offset), False

    def _read_global(self, offset):
        cfg = self.cfg
        return {
            ID: 0x41475446,
            VERSION: 0x00010000,
            BUILD0: cfg["contexts"] | cfg["job_slots"] << 8 | cfg["axi_ports"] << 16 | cfg["log_n_max"] << 24,
            BUILD1: cfg["butterflies"] | cfg["q_limbs"] << 16 | cfg["p_limbs"] << 24,
            PF_MODE: self.pf_mode,
            GLOBAL_IRQ_STATUS: self.girq_status,
            GLOBAL_IRQ_ENABLE: self.girq_enable,
            COMMIT_DONE: self.commit_done,
            ECC_CORRECTED: self.ecc_corrected,
            ECC_UNCORRECTABLE: self.ecc_uncorrectable,
        }[offset]

    def _read_ctx(self, c, offset):
        return {
            RING_BASE_LO: c.ring_base & 0xFFFF_FFC0,
            RING_BASE_HI: c.ring_base >> 32,
            RING_LOG2: c.ring_log2,
            TAIL: c.tail,
            HEAD: c.head,
            BIND: c.bind,
            CTRL: c.enable,
            STATUS: c.busy | c.faulted << 1 | c.killing << 2 | c.faulted * c.fault_cause << 8,
            FAULT_ADDR_LO: c.faulted * c.fault_addr & MASK32,
            FAULT_ADDR_HI: c.faulted * c.fault_addr >> 32,
            COMPLETIONS: c.completions,
            IRQ_ENABLE: c.irq_enable,
            IRQ_STATUS: c.irq_status,
        }[offset]

    def _read_slot(self, s, offset):
        if offset in (WIN_DATA_LO, WIN_DATA_HI):
            value = s.shadow.consts.get((s.win_limb, s.win_field))
            if value is None:
                return None
            return value & MASK32 if offset == WIN_DATA_LO else value >> 32
        return {
            LOG_N: s.shadow.log_n,
            LIMBS: s.shadow.q_limbs | s.shadow.p_limbs << 8,
            PLAIN_T_LO: s.shadow.plain_t & MASK32,
            PLAIN_T_HI: s.shadow.plain_t >> 32,
            WIN_INDEX: s.win_limb | s.win_field << 8,
            COMMIT: int(s.pending) | int(s.valid) << 1,
            EPOCH: s.epoch,
            REFCOUNT: s.refcount,
            ACTIVE_LOG_N: s.active.log_n,
            ACTIVE_LIMBS: s.active.q_limbs | s.active.p_limbs << 8,
        }[offset]

    # Writes: returns the error flag and records doorbell, kill and clear pulses

    def write(self, addr, data, strb=0xF):
        where = self.decode(addr)
        if where is None or strb != 0xF:
            return True
        kind, index, offset = where
        if kind == "global":
            return self._write_global(offset, data)
        if kind == "ctx":
            return self._write_ctx(index, offset, data)
        return self._write_slot(self.slots[index], offset, data)

    def _write_global(self, offset, data):
        if offset == PF_MODE:
            if data & 3 == 3:
                return True
            self.pf_mode = data & 3
        elif offset == GLOBAL_IRQ_STATUS:
            self.girq_status &= ~data & 7
        elif offset == GLOBAL_IRQ_ENABLE:
            self.girq_enable = data & 7
        elif offset == COMMIT_DONE:
            self.commit_done &= ~data & 0xFFFF
        elif offset == ECC_CORRECTED:
            self.ecc_corrected = 0
        elif offset == ECC_UNCORRECTABLE:
            self.ecc_uncorrectable = 0
        else:
            return True
        return False

    def _write_ctx(self, index, offset, data):
        c = self.ctx[index]
        locked = c.enable or c.busy
        if offset == RING_BASE_LO:
            if locked:
                return True
            c.ring_base = (c.ring_base & ~MASK32) | (data & 0xFFFF_FFC0)
        elif offset == RING_BASE_HI:
            if locked:
                return True
            c.ring_base = (c.ring_base & MASK32) | (data & 0xFFFF) << 32
        elif offset == RING_LOG2:
            if locked or not 1 <= data & 0xF <= 12:
                return True
            c.ring_log2 = data & 0xF
        elif offset == TAIL:
            if c.killing:
                return True
            self.pulses.append(("doorbell", index, data & 0xFFFF))
        elif offset == BIND:
            c.bind = data & 0xF
        elif offset == CTRL:
            c.enable = data & 1
            if data & 2:
                self.pulses.append(("kill", index))
            if data & 4:
                self.pulses.append(("clear", index))
        elif offset == IRQ_ENABLE:
            c.irq_enable = data & 7
        elif offset == IRQ_STATUS:
            c.irq_status &= ~data & 7
        else:
            return True
        return False

    def _write_slot(self, s, offset, data):
        if offset in SHADOW_REGS and s.pending:
            return True
        if offset == LOG_N:
            if not LOG_N_MIN <= data & 0x1F <= self.cfg["log_n_max"]:
                return True
            s.shadow.log_n = data & 0x1F
        elif offset == LIMBS:
            q, p = data & 0xFF, (data >> 8) & 0xFF
            if q < 1 or q > self.cfg["q_limbs"] or p > self.cfg["p_limbs"]:
                return True
            s.shadow.q_limbs, s.shadow.p_limbs = q, p
        elif offset == PLAIN_T_LO:
            s.shadow.plain_t = (s.shadow.plain_t & ~MASK32) | data
        elif offset == PLAIN_T_HI:
            s.shadow.plain_t = (s.shadow.plain_t & MASK32) | data << 32
        elif offset == WIN_INDEX:
            limb, fld = data & 0x7F, (data >> 8) & 7
            if limb >= self.limbs_max or fld > 4:
                return True
            s.win_limb, s.win_field = limb, fld
        elif offset == WIN_DATA_LO:
            s.win_low = data
        elif offset == WIN_DATA_HI:
            width = FIELD_WIDTHS[s.win_field]
            s.shadow.consts[(s.win_limb, s.win_field)] = ((data << 32) | s.win_low) & ((1 << width) - 1)
        elif offset == COMMIT:
            if data & 1 and not s.pending:
                s.pending = True
        else:
            return True
        return False

    # Events from the command unit and the scratchpad

    def event_done(self, index):
        c = self.ctx[index]
        c.completions = (c.completions + 1) & MASK32
        c.irq_status |= IRQ_DONE

    def event_fault(self, index, cause, addr):
        c = self.ctx[index]
        c.fault_cause, c.fault_addr = cause, addr & ADDR_MASK
        c.faulted = 1
        c.irq_status |= IRQ_FAULT

    def event_killed(self, index):
        c = self.ctx[index]
        c.irq_status |= IRQ_KILLED
        c.enable = 0
        c.tail = c.head = c.busy = c.faulted = c.killing = 0

    # The command unit's side of a doorbell, a clear and a kill

    def doorbell_over(self, index, tail):
        c = self.ctx[index]
        return (tail - c.head) % 65536 > 1 << c.ring_log2

    def ecc(self, corrected, uncorrectable):
        """Word counts of one read vector's ECC events."""
        if corrected:
            self.ecc_corrected = min(self.ecc_corrected + corrected, MASK32)
            self.girq_status |= GIRQ_ECC_CORRECTED
        if uncorrectable:
            self.ecc_uncorrectable = min(self.ecc_uncorrectable + uncorrectable, MASK32)
            self.girq_status |= GIRQ_ECC_UNCORRECTABLE

    # Reference counts and commits

    def acquire(self, slot):
        assert not self.slots[slot].pending
        self.slots[slot].refcount += 1

    def release(self, slot):
        assert self.slots[slot].refcount > 0
        self.slots[slot].refcount -= 1

    def commit_ready(self):
        return [i for i, s in enumerate(self.slots) if s.pending and s.refcount == 0]

    def do_commit(self, index):
        s = self.slots[index]
        assert s.pending and s.refcount == 0
        s.active, s.shadow = s.shadow, s.active
        s.epoch = (s.epoch + 1) & 0xFFFF
        s.valid, s.pending = True, False
        self.commit_done |= 1 << index
        self.girq_status |= GIRQ_COMMIT

    def active_set(self, index):
        return copy.deepcopy(self.slots[index].active)

    # Interrupt lines

    def ctx_irq(self):
        return sum(1 << i for i, c in enumerate(self.ctx) if c.irq_status & c.irq_enable)

    def global_irq(self):
        return int(bool(self.girq_status & self.girq_enable))
