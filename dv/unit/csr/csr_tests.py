"""Unit tests of agt_csr and agt_param against the register model."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

import csr_model as m

BUILD = os.environ.get("AGT_BUILD", "full")
CLOCK_NS = 2.5
CTX_STATE_W = 19
RING_IDX_W = 16
CAUSE_DOORBELL = 0x0D
EVENT_DONE, EVENT_FAULT, EVENT_KILLED = 0, 1, 2
CTX_CFG_W = 42 + 4 + 1 + 4
SLOT_INFO_W = 103
TIMEOUT_US = 400


class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = m.CsrModel(BUILD)
        self.contexts = self.model.contexts
        self.ctx_w = (self.contexts - 1).bit_length()
        self.pulses = []
        self.commits = []
        self.apb = None
        # The command unit's side: cycle -> actions, and the fault decided in each cycle
        self.cycle = 0
        self.actions = {}
        self.clears = []
        self.event_cycles = []

    async def start(self, reset_cycles=5):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        self._drive_idle()
        self.dut.rst_ni.value = 0
        self.apb = ApbMaster(Apb4Bus.from_prefix(self.dut, "apb"), self.dut.clk_i)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        await ClockCycles(self.dut.clk_i, reset_cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        cocotb.start_soon(self._monitor())
        # Two synchronizer stages
        await ClockCycles(self.dut.clk_i, 3)

    def _drive_idle(self):
        dut = self.dut
        dut.ctx_state_i.value = 0
        dut.ctx_tail_i.value = 0
        dut.ctx_event_valid_i.value = 0
        dut.ctx_event_i.value = 0
        dut.ecc_corrected_i.value = 0
        dut.ecc_uncorrected_i.value = 0
        dut.acquire_valid_i.value = 0
        dut.acquire_slot_i.value = 0
        dut.release_valid_i.value = 0
        dut.release_slot_i.value = 0
        dut.const_req_valid_i.value = 0
        dut.const_req_slot_i.value = 0
        dut.const_req_limb_i.value = 0

    async def _monitor(self):
        """Plays agt_cmd: values for cycle n are driven at its falling edge.

        A doorbell seen in cycle n is judged in n + 1 and shows in n + 2. A
        clear seen in cycle n is applied in n + 1 unless a fault of the context
        is decided in n, which is a fault whose event is driven in n + 1.
        """
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if not dut.rst_ni.value:
                continue
            self.cycle += 1
            n = self.cycle
            if dut.doorbell_valid_o.value:
                value = int(dut.doorbell_o.value)
                index, tail = value >> RING_IDX_W, value & 0xFFFF
                self.pulses.append(("doorbell", index, tail))
                self.at(n + 2, ("doorbell", index, tail))
            if dut.kill_valid_o.value:
                index = int(dut.kill_ctx_o.value)
                self.pulses.append(("kill", index))
                self.at(n + 1, ("kill", index))
            if dut.clear_valid_o.value:
                index = int(dut.clear_ctx_o.value)
                self.pulses.append(("clear", index))
                self.clears.append((n, index))
                self.at(n + 1, ("clear", index))
            self._act(self.actions.pop(n, []))
            if dut.commit_done_valid_o.value:
                slot = int(dut.commit_done_slot_o.value)
                self.commits.append(slot)
                self.model.do_commit(slot)

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def _act(self, actions):
        dut = self.dut
        model = self.model
        judged = []
        for action in actions:
            if action[0] == "doorbell":
                kind, index, tail = action
                if model.ctx[index].killing:
                    continue
                if model.doorbell_over(index, tail):
                    action = ("event", index, EVENT_FAULT, CAUSE_DOORBELL, 0)
                else:
                    model.ctx[index].tail = tail
                    continue
            judged.append(action)
        # A clear loses against a fault decided in the cycle before, whose event is driven now
        faulting = [a[1] for a in judged if a[0] == "event" and a[2] == EVENT_FAULT]
        event = None
        for action in judged:
            kind, index = action[0], action[1]
            c = model.ctx[index]
            if kind == "kill":
                c.killing = 1
            elif kind == "clear" and not c.killing and index not in faulting:
                c.faulted = 0
            elif kind == "event":
                assert event is None, f"two events in cycle {self.cycle}"
                event = action[1:]
        if event is not None:
            self._model_event(*event)
            self.event_cycles.append((self.cycle, *event))
            index, kind, cause, addr = event
            dut.ctx_event_i.value = index << 58 | kind << 56 | cause << 48 | addr
        dut.ctx_event_valid_i.value = int(event is not None)
        self.set_ctx_state()

    # Register access checked against the model

    async def read(self, addr, check=True):
        # The model catches up with the command unit's side while the access runs
        _, error = self.model.read(addr)
        value = await self.apb.read(addr, error_expected=error)
        expected, _ = self.model.read(addr)
        if check and expected is not None:
            assert value == expected, f"read 0x{addr:04x}: 0x{value:08x}, model 0x{expected:08x}"
        return value

    async def write(self, addr, data, strb=0xF):
        error = self.model.write(addr, data, strb)
        await self.apb.write(addr, data, strb=strb, error_expected=error)
        return error

    async def settle(self, cycles=4):
        await ClockCycles(self.dut.clk_i, cycles)
        assert self.pulses == self.model.pulses, f"pulses {self.pulses}, model {self.model.pulses}"

    # Command unit side

    def set_ctx_state(self):
        value = 0
        tails = 0
        for i, c in enumerate(self.model.ctx):
            state = c.head << 3 | c.busy << 2 | c.faulted << 1 | c.killing
            value |= state << (CTX_STATE_W * i)
            tails |= c.tail << (RING_IDX_W * i)
        self.dut.ctx_state_i.value = value
        self.dut.ctx_tail_i.value = tails

    async def event(self, index, kind, cause=0, addr=0):
        """An event with the command unit's state of the same decision."""
        self.at(self.cycle + 1, ("event", index, kind, cause, addr))
        await ClockCycles(self.dut.clk_i, 2)
        await FallingEdge(self.dut.clk_i)

    def _model_event(self, index, kind, cause, addr):
        if kind == 0:
            self.model.event_done(index)
        elif kind == 1:
            self.model.event_fault(index, cause, addr)
        else:
            self.model.event_killed(index)

    async def refs(self, acquire=None, release=None):
        await FallingEdge(self.dut.clk_i)
        self.dut.acquire_valid_i.value = int(acquire is not None)
        self.dut.acquire_slot_i.value = acquire or 0
        self.dut.release_valid_i.value = int(release is not None)
        self.dut.release_slot_i.value = release or 0
        await FallingEdge(self.dut.clk_i)
        self.dut.acquire_valid_i.value = 0
        self.dut.release_valid_i.value = 0
        if acquire is not None and release is not None and acquire == release:
            return
        if acquire is not None:
            self.model.acquire(acquire)
        if release is not None:
            self.model.release(release)

    def ctx_cfg(self, index):
        value = int(self.dut.ctx_cfg_o.value) >> (CTX_CFG_W * index)
        return dict(
            slot=value & 0xF,
            enable=(value >> 4) & 1,
            ring_log2=(value >> 5) & 0xF,
            ring_base=((value >> 9) & ((1 << 42) - 1)) << 6,
        )

    def slot_info(self, index):
        value = int(self.dut.slot_info_o.value) >> (SLOT_INFO_W * index)
        return dict(
            epoch=value & 0xFFFF,
            plain_t=(value >> 16) & ((1 << 64) - 1),
            p_limbs=(value >> 80) & 0xFF,
            q_limbs=(value >> 88) & 0xFF,
            log_n=(value >> 96) & 0x1F,
            pending=(value >> 101) & 1,
            valid=(value >> 102) & 1,
        )

    def check_slot_info(self, index):
        s = self.model.slots[index]
        info = self.slot_info(index)
        expected = dict(
            epoch=s.epoch,
            plain_t=s.active.plain_t,
            p_limbs=s.active.p_limbs,
            q_limbs=s.active.q_limbs,
            log_n=s.active.log_n,
            pending=int(s.pending),
            valid=int(s.valid),
        )
        assert info == expected, f"slot {index} info {info}, model {expected}"

    def check_irq(self):
        assert int(self.dut.ctx_irq_o.value) == self.model.ctx_irq()
        assert int(self.dut.global_irq_o.value) == self.model.global_irq()

    async def const_read(self, slot, limb):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.const_req_valid_i.value = 1
        dut.const_req_slot_i.value = slot
        dut.const_req_limb_i.value = limb
        # Ready depends on state only, so its mid-cycle value holds at the edge
        while True:
            accepted = bool(dut.const_req_ready_o.value)
            await FallingEdge(dut.clk_i)
            if accepted:
                break
        dut.const_req_valid_i.value = 0
        for _ in range(8):
            if dut.const_rsp_valid_o.value:
                return split_consts(int(dut.const_rsp_o.value))
            await FallingEdge(dut.clk_i)
        raise AssertionError("no constant response")

    # Parameter set helpers

    def random_set(self, index):
        cfg = self.model.cfg
        limbs_max = self.model.limbs_max
        limbs = sorted({0, limbs_max - 1, *self.rng.sample(range(limbs_max), 3)})
        return dict(
            log_n=self.rng.randint(m.LOG_N_MIN, cfg["log_n_max"]),
            q_limbs=self.rng.randint(1, cfg["q_limbs"]),
            p_limbs=self.rng.randint(0, cfg["p_limbs"]),
            plain_t=self.rng.getrandbits(64),
            consts={(limb, f): self.rng.getrandbits(w) for limb in limbs for f, w in enumerate(m.FIELD_WIDTHS)},
        )

    async def write_set(self, slot, pset):
        await self.write(m.slot_addr(slot, m.LOG_N), pset["log_n"])
        await self.write(m.slot_addr(slot, m.LIMBS), pset["q_limbs"] | pset["p_limbs"] << 8)
        await self.write(m.slot_addr(slot, m.PLAIN_T_LO), pset["plain_t"] & m.MASK32)
        await self.write(m.slot_addr(slot, m.PLAIN_T_HI), pset["plain_t"] >> 32)
        for (limb, f), value in pset["consts"].items():
            await self.write(m.slot_addr(slot, m.WIN_INDEX), limb | f << 8)
            await self.write(m.slot_addr(slot, m.WIN_DATA_LO), value & m.MASK32)
            await self.write(m.slot_addr(slot, m.WIN_DATA_HI), value >> 32)


def split_consts(value):
    fields = []
    for width in reversed(m.FIELD_WIDTHS):
        fields.append(value & ((1 << width) - 1))
        value >>= width
    return list(reversed(fields))


def test(**kwargs):
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us", **kwargs)


@test()
async def reset_values(dut):
    h = Harness(dut, 1)
    await h.start()
    for addr in m.GLOBAL_REGS:
        await h.read(addr)
    for c in range(h.contexts):
        for offset in m.CTX_REGS:
            await h.read(m.ctx_addr(c, offset))
    for s in range(m.SLOTS):
        for offset in m.SLOT_REGS:
            await h.read(m.slot_addr(s, offset))
        h.check_slot_info(s)
    for c in range(h.contexts):
        assert h.ctx_cfg(c) == dict(slot=0, enable=0, ring_log2=1, ring_base=0)
    assert int(dut.pf_mode_o.value) == 2
    h.check_irq()
    await h.settle()


@test()
async def read_write(dut):
    h = Harness(dut, 2)
    await h.start()
    rng = h.rng
    await h.write(m.PF_MODE, 1)
    await h.read(m.PF_MODE)
    assert int(dut.pf_mode_o.value) == 1
    await h.write(m.PF_MODE, 0)
    await h.read(m.PF_MODE)
    await h.write(m.GLOBAL_IRQ_ENABLE, rng.getrandbits(32))
    await h.read(m.GLOBAL_IRQ_ENABLE)
    contexts = sorted({0, h.contexts - 1, *rng.sample(range(h.contexts), 6)})
    for c in contexts:
        for offset in (m.RING_BASE_LO, m.RING_BASE_HI, m.RING_LOG2, m.BIND, m.IRQ_ENABLE):
            value = rng.getrandbits(32)
            if offset == m.RING_LOG2:
                value = (value & ~0xF) | rng.randint(1, 12)
            await h.write(m.ctx_addr(c, offset), value)
        await h.write(m.ctx_addr(c, m.CTRL), 1)
        await h.write(m.ctx_addr(c, m.TAIL), rng.getrandbits(32))
    for c in range(h.contexts):
        for offset in m.CTX_REGS:
            await h.read(m.ctx_addr(c, offset))
        model = h.model.ctx[c]
        expected = dict(slot=model.bind, enable=model.enable, ring_log2=model.ring_log2, ring_base=model.ring_base)
        assert h.ctx_cfg(c) == expected
    for s in (0, 7, 15):
        await h.write(m.slot_addr(s, m.WIN_INDEX), rng.randrange(h.model.limbs_max) | rng.randint(0, 4) << 8)
        await h.read(m.slot_addr(s, m.WIN_INDEX))
        await h.write(m.slot_addr(s, m.PLAIN_T_LO), rng.getrandbits(32))
        await h.write(m.slot_addr(s, m.PLAIN_T_HI), rng.getrandbits(32))
        await h.read(m.slot_addr(s, m.PLAIN_T_LO))
        await h.read(m.slot_addr(s, m.PLAIN_T_HI))
    await h.settle()


@test()
async def refused_accesses(dut):
    h = Harness(dut, 3)
    await h.start()
    c_last = h.contexts - 1
    unmapped = [0x028, 0x0FC, 0x100, 0x0FFC, m.ctx_addr(0, 0x34), m.ctx_addr(c_last, 0x3C), 0x1000 + 0x40 * h.contexts,
                0x2000, 0x3FFC, m.slot_addr(0, 0x30), m.slot_addr(15, 0x3C), 0x4400, 0x8000, 0xFFFC, 0x0002,
                m.ctx_addr(0, m.TAIL) + 1]
    for addr in unmapped:
        assert (await h.read(addr)) == 0
        await h.write(addr, 0xFFFF_FFFF)
    read_only = [m.ID, m.VERSION, m.BUILD0, m.BUILD1, m.ctx_addr(1, m.HEAD), m.ctx_addr(1, m.STATUS),
                 m.ctx_addr(1, m.FAULT_ADDR_LO), m.ctx_addr(1, m.FAULT_ADDR_HI), m.ctx_addr(1, m.COMPLETIONS),
                 m.slot_addr(2, m.EPOCH), m.slot_addr(2, m.REFCOUNT), m.slot_addr(2, m.ACTIVE_LOG_N),
                 m.slot_addr(2, m.ACTIVE_LIMBS)]
    for addr in read_only:
        assert await h.write(addr, 0x1234_5678)
        await h.read(addr)
    # Partial strobes
    for addr in (m.PF_MODE, m.ctx_addr(2, m.TAIL), m.ctx_addr(2, m.CTRL), m.slot_addr(3, m.LOG_N),
                 m.slot_addr(3, m.WIN_DATA_HI)):
        assert await h.write(addr, 0x0000_0001, strb=0x7)
    # Field range checks
    assert await h.write(m.PF_MODE, 3)
    for value in (0, 13, 15):
        assert await h.write(m.ctx_addr(2, m.RING_LOG2), value)
    for value in (0, 11, h.model.cfg["log_n_max"] + 1, 31):
        assert await h.write(m.slot_addr(3, m.LOG_N), value)
    cfg = h.model.cfg
    for q, p in ((0, 0), (cfg["q_limbs"] + 1, 0), (1, cfg["p_limbs"] + 1)):
        assert await h.write(m.slot_addr(3, m.LIMBS), q | p << 8)
    assert not await h.write(m.slot_addr(3, m.LIMBS), cfg["q_limbs"] | cfg["p_limbs"] << 8)
    assert await h.write(m.slot_addr(3, m.WIN_INDEX), h.model.limbs_max)
    assert await h.write(m.slot_addr(3, m.WIN_INDEX), 5 << 8)
    assert not await h.write(m.slot_addr(3, m.WIN_INDEX), (h.model.limbs_max - 1) | 4 << 8)
    # Ring fields locked by ENABLE or a busy context
    await h.write(m.ctx_addr(2, m.CTRL), 1)
    for offset in (m.RING_BASE_LO, m.RING_BASE_HI, m.RING_LOG2):
        assert await h.write(m.ctx_addr(2, offset), 0x40)
    await h.write(m.ctx_addr(2, m.CTRL), 0)
    h.model.ctx[2].busy = 1
    h.set_ctx_state()
    for offset in (m.RING_BASE_LO, m.RING_BASE_HI, m.RING_LOG2):
        assert await h.write(m.ctx_addr(2, offset), 0x40)
    h.model.ctx[2].busy = 0
    h.set_ctx_state()
    assert not await h.write(m.ctx_addr(2, m.RING_LOG2), 12)
    for offset in m.CTX_REGS:
        await h.read(m.ctx_addr(2, offset))
    for offset in m.SLOT_REGS:
        await h.read(m.slot_addr(3, offset))
    await h.read(m.PF_MODE)
    await h.settle()


@test()
async def write_one_to_clear(dut):
    h = Harness(dut, 4)
    await h.start()
    c = h.contexts - 1
    await h.write(m.ctx_addr(c, m.IRQ_ENABLE), 0x7)
    await h.write(m.GLOBAL_IRQ_ENABLE, 0x7)
    h.check_irq()
    await h.event(c, 0)
    await h.event(c, 1, cause=0x06, addr=0x1234_5678_9000)
    await h.event(c, 2)
    await ClockCycles(dut.clk_i, 2)
    h.check_irq()
    await h.read(m.ctx_addr(c, m.IRQ_STATUS))
    for mask in (0x2, 0x1, 0x4):
        await h.write(m.ctx_addr(c, m.IRQ_STATUS), mask)
        await h.read(m.ctx_addr(c, m.IRQ_STATUS))
        h.check_irq()
    # Global status
    for corrected, uncorrectable in ((1, 0), (0, 1)):
        await FallingEdge(dut.clk_i)
        dut.ecc_corrected_i.value = corrected
        dut.ecc_uncorrected_i.value = uncorrectable
        await FallingEdge(dut.clk_i)
        dut.ecc_corrected_i.value = 0
        dut.ecc_uncorrected_i.value = 0
        h.model.ecc(corrected, uncorrectable)
    await h.write(m.slot_addr(5, m.LIMBS), 1)
    await h.write(m.slot_addr(5, m.COMMIT), 1)
    await ClockCycles(dut.clk_i, 4)
    h.check_irq()
    await h.read(m.GLOBAL_IRQ_STATUS)
    await h.read(m.COMMIT_DONE)
    await h.write(m.COMMIT_DONE, 0xFFFF ^ (1 << 5))
    await h.read(m.COMMIT_DONE)
    await h.write(m.COMMIT_DONE, 1 << 5)
    await h.read(m.COMMIT_DONE)
    for mask in (0x4, 0x1, 0x2):
        await h.write(m.GLOBAL_IRQ_STATUS, mask)
        await h.read(m.GLOBAL_IRQ_STATUS)
        h.check_irq()
    await h.settle()


@test()
async def doorbell_kill_clear(dut):
    h = Harness(dut, 5)
    await h.start()
    for c in (0, 3, h.contexts - 1):
        await h.write(m.ctx_addr(c, m.TAIL), 0x1_0000 | c * 7)
        await h.write(m.ctx_addr(c, m.CTRL), 0x3)
        await h.write(m.ctx_addr(c, m.CTRL), 0x4)
        await h.write(m.ctx_addr(c, m.CTRL), 0x6)
        await h.read(m.ctx_addr(c, m.CTRL))
        await h.read(m.ctx_addr(c, m.TAIL))
    # A context being killed refuses TAIL and rings no doorbell
    h.model.ctx[3].killing = 1
    h.set_ctx_state()
    assert await h.write(m.ctx_addr(3, m.TAIL), 9)
    await h.read(m.ctx_addr(3, m.TAIL))
    await h.read(m.ctx_addr(3, m.STATUS))
    h.model.ctx[3].killing = 0
    h.set_ctx_state()
    await h.write(m.ctx_addr(3, m.TAIL), 10)
    await h.settle()


@test()
async def context_events(dut):
    h = Harness(dut, 6)
    await h.start()
    c = 2
    await h.write(m.ctx_addr(c, m.CTRL), 1)
    await h.write(m.ctx_addr(c, m.TAIL), 5)
    for _ in range(3):
        await h.event(c, 0)
    await h.read(m.ctx_addr(c, m.COMPLETIONS))
    # Back-to-back completions of one context and of two
    other = h.contexts - 1
    for k, index in enumerate((c, c, other, c, other, other)):
        h.at(h.cycle + 1 + k, ("event", index, EVENT_DONE, 0, 0))
    await ClockCycles(dut.clk_i, 8)
    await h.read(m.ctx_addr(c, m.COMPLETIONS))
    await h.read(m.ctx_addr(other, m.COMPLETIONS))
    # Fault record
    h.model.ctx[c].faulted = 1
    h.set_ctx_state()
    await h.event(c, 1, cause=0x0A, addr=0xFEDC_BA98_7640)
    for offset in (m.STATUS, m.FAULT_ADDR_LO, m.FAULT_ADDR_HI, m.IRQ_STATUS):
        await h.read(m.ctx_addr(c, offset))
    await h.write(m.ctx_addr(c, m.CTRL), 0x5)
    h.model.ctx[c].faulted = 0
    h.set_ctx_state()
    for offset in (m.STATUS, m.FAULT_ADDR_LO, m.FAULT_ADDR_HI, m.CTRL):
        await h.read(m.ctx_addr(c, offset))
    # Kill clears the record, ENABLE and TAIL
    await h.event(c, 1, cause=0x06, addr=0x4_0000)
    h.model.ctx[c].killing = 1
    h.model.ctx[c].head = 3
    h.set_ctx_state()
    await h.write(m.ctx_addr(c, m.CTRL), 0x3)
    await h.read(m.ctx_addr(c, m.STATUS))
    h.model.ctx[c].killing = 0
    h.model.ctx[c].head = 0
    h.set_ctx_state()
    await h.event(c, 2)
    for offset in m.CTX_REGS:
        await h.read(m.ctx_addr(c, offset))
    assert h.ctx_cfg(c)["enable"] == 0
    # ECC counters, several words of one read vector at a time
    most = (1 << len(dut.ecc_corrected_i)) - 1
    for words in (1, 2, most, h.rng.randint(1, most), h.rng.randint(1, most)):
        await FallingEdge(dut.clk_i)
        uncorrectable = h.rng.choice((0, 1, words))
        dut.ecc_corrected_i.value = words
        dut.ecc_uncorrected_i.value = uncorrectable
        h.model.ecc(words, uncorrectable)
    await FallingEdge(dut.clk_i)
    dut.ecc_corrected_i.value = 0
    dut.ecc_uncorrected_i.value = 0
    await h.read(m.ECC_CORRECTED)
    await h.read(m.ECC_UNCORRECTABLE)
    await h.write(m.ECC_CORRECTED, 0)
    await h.read(m.ECC_CORRECTED)
    await h.read(m.ECC_UNCORRECTABLE)
    await h.settle()


@test()
async def shadow_window(dut):
    h = Harness(dut, 7)
    await h.start()
    for slot in (0, 9, 15):
        pset = h.random_set(slot)
        await h.write_set(slot, pset)
        for (limb, f) in pset["consts"]:
            await h.write(m.slot_addr(slot, m.WIN_INDEX), limb | f << 8)
            await h.read(m.slot_addr(slot, m.WIN_DATA_LO))
            await h.read(m.slot_addr(slot, m.WIN_DATA_HI))
        for offset in m.SLOT_REGS:
            await h.read(m.slot_addr(slot, offset))
        # Commit at reference count zero
        await h.write(m.slot_addr(slot, m.COMMIT), 1)
        await ClockCycles(dut.clk_i, 4)
        assert h.commits[-1] == slot
        for offset in m.SLOT_REGS:
            await h.read(m.slot_addr(slot, offset))
        h.check_slot_info(slot)
        # Constant port reads the active copy
        for (limb, f), value in pset["consts"].items():
            if f == 0:
                fields = await h.const_read(slot, limb)
                assert fields == [pset["consts"][(limb, k)] for k in range(5)], f"slot {slot} limb {limb}"
    await h.settle()


@test()
async def commit_held_by_reference(dut):
    h = Harness(dut, 8)
    await h.start()
    slot = 4
    first = h.random_set(slot)
    await h.write_set(slot, first)
    await h.write(m.slot_addr(slot, m.COMMIT), 1)
    await ClockCycles(dut.clk_i, 4)
    assert h.model.slots[slot].epoch == 1
    # Set P1, commit while a job holds the slot
    p1 = h.random_set(slot)
    await h.write_set(slot, p1)
    await h.refs(acquire=slot)
    await h.refs(acquire=slot)
    await h.read(m.slot_addr(slot, m.REFCOUNT))
    await h.write(m.slot_addr(slot, m.COMMIT), 1)
    await ClockCycles(dut.clk_i, 10)
    await h.read(m.slot_addr(slot, m.COMMIT))
    h.check_slot_info(slot)
    # P2 writes are refused while pending
    p2 = h.random_set(slot)
    await h.write_set(slot, p2)
    await h.write(m.slot_addr(slot, m.COMMIT), 1)
    for offset in m.SLOT_REGS:
        await h.read(m.slot_addr(slot, offset))
    # Acquire and release in one cycle on the slot of another job
    await h.refs(acquire=2, release=slot)
    await h.read(m.slot_addr(slot, m.REFCOUNT))
    await h.read(m.slot_addr(2, m.REFCOUNT))
    await h.refs(acquire=2, release=2)
    await h.read(m.slot_addr(2, m.REFCOUNT))
    assert not h.commits[1:]
    await h.refs(release=slot)
    await ClockCycles(dut.clk_i, 4)
    assert h.commits[1:] == [slot]
    for offset in m.SLOT_REGS:
        await h.read(m.slot_addr(slot, offset))
    h.check_slot_info(slot)
    active = h.model.slots[slot].active
    assert (active.log_n, active.q_limbs, active.p_limbs, active.plain_t) == (
        p1["log_n"], p1["q_limbs"], p1["p_limbs"], p1["plain_t"])
    for (limb, f) in p1["consts"]:
        if f == 0:
            fields = await h.const_read(slot, limb)
            assert fields == [p1["consts"][(limb, k)] for k in range(5)]
    await h.refs(release=2)
    await h.read(m.slot_addr(2, m.REFCOUNT))
    await h.read(m.slot_addr(slot, m.EPOCH))
    await h.read(m.COMMIT_DONE)
    await h.settle()


@test()
async def same_cycle_commits(dut):
    h = Harness(dut, 9)
    await h.start()
    slots = [1, 6, 11]
    for slot in slots:
        await h.write(m.slot_addr(slot, m.LIMBS), 1)
        await h.refs(acquire=slot)
        await h.write(m.slot_addr(slot, m.COMMIT), 1)
    # Release all three in consecutive cycles; commits may complete in any order
    for slot in slots:
        await h.refs(release=slot)
    await ClockCycles(dut.clk_i, 8)
    assert sorted(h.commits) == slots
    for slot in slots:
        await h.read(m.slot_addr(slot, m.EPOCH))
        await h.read(m.slot_addr(slot, m.ACTIVE_LIMBS))
    await h.read(m.COMMIT_DONE)
    await h.settle()


@test()
async def constant_port_contention(dut):
    h = Harness(dut, 10)
    await h.start()
    slot = 12
    pset = h.random_set(slot)
    await h.write_set(slot, pset)
    await h.write(m.slot_addr(slot, m.COMMIT), 1)
    await ClockCycles(dut.clk_i, 4)
    limbs = sorted({limb for (limb, f) in pset["consts"]})
    await h.write_set(slot, pset)
    # Constant reads every cycle while register reads use the same RAM port
    results = []

    async def stream():
        dut.const_req_slot_i.value = slot
        expected = []
        index = 0
        for _ in range(200):
            await FallingEdge(dut.clk_i)
            if dut.const_rsp_valid_o.value:
                results.append(int(dut.const_rsp_o.value))
            limb = limbs[index % len(limbs)]
            dut.const_req_valid_i.value = 1
            dut.const_req_limb_i.value = limb
            # The request holds until accepted
            if dut.const_req_ready_o.value:
                expected.append(limb)
                index += 1
        await FallingEdge(dut.clk_i)
        dut.const_req_valid_i.value = 0
        for _ in range(4):
            if dut.const_rsp_valid_o.value:
                results.append(int(dut.const_rsp_o.value))
            await FallingEdge(dut.clk_i)
        return expected

    task = cocotb.start_soon(stream())
    for i in range(12):
        await h.write(m.slot_addr(slot, m.WIN_INDEX), limbs[i % len(limbs)] | (i % 5) << 8)
        await h.read(m.slot_addr(slot, m.WIN_DATA_LO))
    expected = await task
    assert len(expected) == len(results)
    for limb, value in zip(expected, results):
        assert split_consts(value) == [pset["consts"][(limb, k)] for k in range(5)]
    await h.settle()


@test()
async def access_through_reset(dut):
    h = Harness(dut, 11)
    await h.start()
    await h.write(m.PF_MODE, 1)
    await h.write(m.ctx_addr(1, m.BIND), 7)
    await h.write(m.slot_addr(2, m.LOG_N), 13)
    # Reset in the middle of a parameter access
    task = cocotb.start_soon(h.apb.read(m.slot_addr(2, m.LOG_N)))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(6):
        await FallingEdge(dut.clk_i)
        assert not dut.apb_pready.value
    h.model.reset()
    h.pulses.clear()
    dut.rst_ni.value = 1
    # PREADY stays low until the synchronizer releases, then the access completes
    for _ in range(2):
        await FallingEdge(dut.clk_i)
        assert not dut.apb_pready.value
    assert (await task) == 0
    for addr in (m.PF_MODE, m.ctx_addr(1, m.BIND), m.slot_addr(2, m.LOG_N)):
        await h.read(addr)
    # An access waiting from reset is served in the first cycles after release
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    h.model.reset()
    task = cocotb.start_soon(h.apb.write(m.PF_MODE, 1))
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        assert not dut.apb_pready.value
    dut.rst_ni.value = 1
    h.model.write(m.PF_MODE, 1)
    await task
    await h.read(m.PF_MODE)
    await h.read(m.ID)
    await h.settle()


@test()
async def tail_after_doorbell_fault(dut):
    """A TAIL that the command unit refuses leaves TAIL reading the TAIL in effect."""
    h = Harness(dut, 12)
    await h.start()
    for k in (1, 2, 3):
        c = k
        await h.write(m.ctx_addr(c, m.RING_LOG2), k)
        await h.write(m.ctx_addr(c, m.CTRL), 1)
        for extra in range(1, 5):
            await h.write(m.ctx_addr(c, m.TAIL), (1 << k) + extra)
            assert await h.read(m.ctx_addr(c, m.STATUS)) == CAUSE_DOORBELL << 8 | 2
            assert await h.read(m.ctx_addr(c, m.TAIL)) == 0
        await h.write(m.ctx_addr(c, m.CTRL), 0x5)
        await h.read(m.ctx_addr(c, m.STATUS))
        await h.write(m.ctx_addr(c, m.TAIL), 1 << k)
        assert await h.read(m.ctx_addr(c, m.TAIL)) == 1 << k
        for offset in m.CTX_REGS:
            await h.read(m.ctx_addr(c, offset))
    await h.settle()


@test()
async def clear_meets_fault(dut):
    """CLEAR_FAULT at each cycle around a job fault: faulted with its record, or all clear."""
    h = Harness(dut, 13)
    await h.start()
    field, addr = 0x02, 0x0000_1234_5400

    # Cycles from the start of a CTRL write to its clear pulse
    start = h.cycle
    await h.write(m.ctx_addr(0, m.CTRL), 0x5)
    latency = h.clears[-1][0] - start

    outcomes = set()
    for index, lead in enumerate(range(-3, 5)):
        c = 1 + index
        # The fault is decided in cycle x and its event driven in x + 1
        start = h.cycle
        decided = start + latency - lead
        h.at(decided + 1, ("event", c, EVENT_FAULT, field, addr))
        await h.write(m.ctx_addr(c, m.CTRL), 0x5)
        pulse = h.clears[-1]
        assert pulse[1] == c
        await ClockCycles(dut.clk_i, max(decided, pulse[0]) + 3 - h.cycle)
        faulted = pulse[0] <= decided
        assert h.model.ctx[c].faulted == faulted, (lead, pulse, decided)
        outcomes.add(faulted)
        for _ in range(3):
            status = await h.read(m.ctx_addr(c, m.STATUS))
            assert bool(status >> 8) == bool(status & 2), f"STATUS 0x{status:04x} at lead {lead}"
        await h.read(m.ctx_addr(c, m.FAULT_ADDR_LO))
        await h.read(m.ctx_addr(c, m.IRQ_STATUS))
    assert outcomes == {False, True}
    await h.settle()


@test()
async def completions_read_after_event(dut):
    """A COMPLETIONS read next to a context's first completion returns the count before or after it."""
    h = Harness(dut, 14)
    await h.start()
    for delay in range(10):
        c = 1 + delay % (h.contexts - 1)
        before = h.model.ctx[c].completions
        h.at(h.cycle + 1 + delay, ("event", c, EVENT_DONE, 0, 0))
        value = await h.read(m.ctx_addr(c, m.COMPLETIONS), check=False)
        assert value in (before, before + 1), f"COMPLETIONS {value:#x} with the event {delay} cycles on"
        await ClockCycles(dut.clk_i, 12)
        await h.read(m.ctx_addr(c, m.COMPLETIONS))
    await h.settle()


@test()
async def ecc_count_meets_clear(dut):
    """An ECC count cleared by a write keeps the word counted at the write's edge and after it."""
    h = Harness(dut, 15)
    await h.start()
    outcomes = set()
    for offset in range(8):
        for register, port, uncorrectable in ((m.ECC_CORRECTED, dut.ecc_corrected_i, 0),
                                              (m.ECC_UNCORRECTABLE, dut.ecc_uncorrected_i, 1)):
            # Three words first, so a lost clear shows too
            for _ in range(3):
                await FallingEdge(dut.clk_i)
                port.value = 1
                h.model.ecc(1 - uncorrectable, uncorrectable)
            await FallingEdge(dut.clk_i)
            port.value = 0

            # One word at a chosen edge around the write; the edge that
            # raises PREADY is the one the write meets
            write = cocotb.start_soon(h.apb.write(register, 0))
            sampled = ready = None
            edge = 0
            while not write.done():
                await FallingEdge(dut.clk_i)
                edge += 1
                if ready is None and dut.apb_pready.value:
                    ready = edge
                port.value = int(edge == offset)
                if edge == offset:
                    sampled = edge + 1
            await FallingEdge(dut.clk_i)
            port.value = 0
            await ClockCycles(dut.clk_i, 2)

            expected = int(sampled is not None and sampled >= ready)
            value = await h.read(register, check=False)
            assert value == expected, f"offset {offset}: count {value}, word at edge {sampled}, PREADY at {ready}"
            outcomes.add((expected, sampled == ready))
            if register == m.ECC_CORRECTED:
                h.model.ecc_corrected = expected
            else:
                h.model.ecc_uncorrectable = expected
    assert (1, True) in outcomes and (0, False) in outcomes, outcomes
    await h.settle()
