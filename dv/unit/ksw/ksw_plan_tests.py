"""cocotb tests of agt_ksw alone: the phase plan, the threads of each phase and the step rule."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

BUILD = os.environ.get("AGT_BUILD", "small")
ROW_WIDTH = {"full": 256, "small": 64}[BUILD]
LOG_N_MAX = {"full": 16, "small": 14}[BUILD]
BANK_DEPTH = 7296
RING = 9
TABLE, DIN, DOUT, MIN, MOUT, IDLE = 0, 1, 2, 4, 5, 7
NAMES = {TABLE: "TABLE", DIN: "DIN", DOUT: "DOUT", MIN: "MIN", MOUT: "MOUT", IDLE: "idle"}
# Limb programs of agt_cmd_prog_e that the threads of DOUT and MOUT run
PROG_KS_OUT_MUL, PROG_KS_OUT_MAC = 14, 15
PROG_KS_MOD_STORE, PROG_KS_MOD_ADD, PROG_KS_MOD_LAST, PROG_KS_MOD_ONLY = 16, 17, 18, 19
PROG_NAMES = {14: "OUT_MUL", 15: "OUT_MAC", 16: "MOD_STORE", 17: "MOD_ADD", 18: "MOD_LAST",
              19: "MOD_ONLY"}
ADDR_BASE = 1 << 32
ADDR_STRIDE = 1 << 28
WATCHDOG_CYCLES = 50_000
LEVELS = ("started_all_i", "ended_all_i", "older_idle_i", "convs_done_i", "special_done_i",
          "passes_idle_i", "earlier_idle_i")

# (log N, Q, K, alpha, l): dnum 1 to 4, l < Q, one-limb digits, slices at the largest N
SHAPES = [(12, 4, 4, 4, 4), (12, 4, 2, 2, 4), (12, 6, 3, 2, 6), (12, 8, 2, 2, 8),
          (12, 12, 4, 4, 10), (12, 4, 1, 1, 1), (12, 8, 2, 2, 7), (12, 3, 4, 4, 3),
          (LOG_N_MAX, 24, 24, 24, 24), (LOG_N_MAX, 24, 24, 8, 20)]


def table_limbs(log_n, q_limbs, p_limbs, alpha, limbs):
    records = -(-limbs // alpha) * (1 + limbs + p_limbs) + 4 + limbs
    return -(-64 * records // (1 << log_n))


def input_buffers(log_n, q_limbs, p_limbs, alpha, limbs):
    """F = min(K, C - T - 9), C the limb buffers of the scratchpad."""
    capacity = BANK_DEPTH * ROW_WIDTH >> log_n
    return min(p_limbs, capacity - table_limbs(log_n, q_limbs, p_limbs, alpha, limbs) - RING)


def expected_plan(shape):
    """(kind, digit or component, limbs of the phase over its slices) in phase order."""
    log_n, q_limbs, p_limbs, alpha, limbs = shape
    buffers = input_buffers(*shape)
    plan = [(TABLE, 0, None)]
    specials = [q_limbs + k for k in range(p_limbs)]
    for digit in range(-(-limbs // alpha)):
        own = list(range(digit * alpha, min((digit + 1) * alpha, limbs)))
        outer = [limb for limb in range(limbs) if limb not in own] + specials
        slices = -(-len(own) // buffers)
        plan.append((DIN, digit, own, slices))
        plan.append((DOUT, digit, outer, slices))
    slices = -(-p_limbs // buffers)
    for component in (0, 1):
        plan.append((MIN, component, specials, slices))
        plan.append((MOUT, component, list(range(limbs)), slices))
    return plan


def step_rule(kind, last_digit_slice, levels):
    started, ended, older, convs, special, passes, earlier = levels
    barrier = started and ended and older and passes
    inputs = started and older and convs
    drained = inputs and earlier
    loaded = started and ended
    if kind == TABLE:
        return barrier
    if kind in (DIN, MIN):
        return loaded
    if kind == DOUT:
        return drained and special if last_digit_slice == "last" else drained
    if kind == MOUT:
        return drained
    return False


class Thread:
    def __init__(self, phase, limb, special, now, rng):
        self.phase = phase
        self.limb = limb
        self.special = special
        self.converted = now + rng.randint(1, 60)
        self.ended = self.converted + rng.randint(1, 200)
        self.pass_closed = self.ended + rng.randint(0, 300)


class PlanBench:
    def __init__(self, dut, shape, seed):
        self.dut = dut
        self.shape = shape
        self.rng = random.Random(seed)
        self.cycle = 0
        self.threads = []
        self.failures = []

    def fail(self, text):
        self.failures.append(f"cycle {self.cycle}: {text}")

    def levels(self, phase, count):
        now = self.cycle
        current = [thread for thread in self.threads if thread.phase == phase]
        earlier = [thread for thread in self.threads if thread.phase < phase]
        started = len(current) == count
        return (started,
                started and all(thread.ended <= now for thread in current),
                all(thread.ended <= now for thread in earlier),
                started and all(thread.converted <= now for thread in current),
                all(thread.pass_closed <= now for thread in current if thread.special),
                all(thread.pass_closed <= now for thread in self.threads),
                all(thread.pass_closed <= now for thread in earlier))

    def drive(self, levels):
        for name, value in zip(LEVELS, levels):
            getattr(self.dut, name).value = int(value)

    async def run(self):
        dut = self.dut
        log_n, q_limbs, p_limbs, alpha, limbs = self.shape
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        dut.limbs_i.value = limbs
        dut.alpha_i.value = alpha
        dut.q_limbs_i.value = q_limbs
        dut.p_limbs_i.value = p_limbs
        dut.in_bufs_i.value = input_buffers(*self.shape)
        dut.table_limbs_i.value = table_limbs(*self.shape)
        dut.log_n_i.value = log_n
        dut.addr_i.value = sum((ADDR_BASE + index * ADDR_STRIDE) << (48 * index)
                               for index in range(6))
        await FallingEdge(dut.clk_i)
        dut.setup_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.setup_i.value = 0

        plan = expected_plan(self.shape)
        seen = []
        phase = -1
        count = started = 0
        # After a step ready_o falls while agt_ksw prepares the next phase, then rises
        waiting = "rise"
        # Cycle watchdog, ten times the longest shape's run
        for _ in range(WATCHDOG_CYCLES):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.thread_go_i.value = 0
            dut.advance_i.value = 0
            if int(dut.overlap_o.value):
                self.fail("overlap fault on disjoint operands")
                return seen
            ready = int(dut.ready_o.value)
            if waiting == "fall" and not ready:
                waiting = "rise"
            if ready and waiting == "rise":
                waiting = None
                phase += 1
                count = int(dut.count_o.value)
                started = 0
                seen.append((int(dut.phase_o.value), count, []))
            if phase < 0:
                continue

            # One cycle in four shows a random mix of levels, and never steps
            mixed = self.rng.random() < 0.25
            levels = self.levels(phase, count)
            shown = tuple(self.rng.random() < 0.5 for _ in LEVELS) if mixed else levels
            self.drive(shown)
            await ReadOnly()
            code = int(dut.phase_o.value)
            last = int(dut.last_o.value)
            step_ok = int(dut.step_ok_o.value)
            position = self.position(plan, seen, phase)
            wanted = int(bool(ready and not last and step_rule(code & 7, position, shown)))
            if waiting is None and step_ok != wanted:
                self.fail(f"{NAMES[code & 7]} phase 0x{code:02x}: step_ok_o {step_ok} with "
                          f"levels {shown}, ready {ready} last {last}, intended {wanted}")
            # Late transforms behind DIN and MIN, and the accumulator wait of DOUT and MOUT
            kind = code & 7
            if waiting is None:
                yielded = int(bool(ready and kind in (DIN, MIN)))
                acc_wait = int(kind in (DOUT, MOUT))
                if int(dut.yield_o.value) != yielded or int(dut.acc_wait_o.value) != acc_wait:
                    self.fail(f"{NAMES[kind]} phase 0x{code:02x}: yield_o "
                              f"{int(dut.yield_o.value)} acc_wait_o {int(dut.acc_wait_o.value)}, "
                              f"intended {yielded} {acc_wait}")
            go = ready and int(dut.next_valid_o.value) and started < count
            limb = int(dut.next_limb_o.value)
            prog = int(dut.prog_o.value)
            addresses = int(dut.next_addr_o.value)
            await Timer(1, unit="ps")
            if waiting is None and last and started == count:
                return seen
            if go and self.rng.random() < 0.6:
                self.check_thread(code, limb, prog, addresses)
                seen[-1][2].append(limb)
                self.threads.append(Thread(phase, limb, limb >= q_limbs, self.cycle, self.rng))
                started += 1
                dut.thread_go_i.value = 1
            elif ready and waiting is None and not mixed and step_ok and self.rng.random() < 0.5:
                if started != count:
                    self.fail(f"step_ok_o with {started} of {count} threads started")
                dut.advance_i.value = 1
                waiting = "fall"
        self.fail(f"watchdog: the plan did not reach its last phase in {WATCHDOG_CYCLES} "
                  f"cycles, at phase {phase} 0x{seen[-1][0] if seen else 0:02x}, "
                  f"{started} of {count} threads started")
        return seen

    def check_thread(self, code, limb, prog, addresses):
        """The program and the ModDown operand addresses of a thread at its start."""
        log_n, q_limbs, p_limbs, alpha, limbs = self.shape
        kind, index, slice_ = code & 7, (code >> 3) & 3, code >> 5
        single = limbs <= alpha
        wanted = None
        limb_bytes = 9 << (log_n - 1)
        address = [(addresses >> (48 * m)) & ((1 << 48) - 1) for m in range(5)]
        expected = {}
        if kind == DOUT:
            # Digit 0 writes every limb outside it first, digit 1 the own limbs of digit 0
            first = slice_ == 0 and (index == 0 or (index == 1 and limb < alpha))
            wanted = PROG_KS_OUT_MUL if first else PROG_KS_OUT_MAC
            # Key limbs by slot limb, accumulator limbs by extended limb
            extended = limb if limb < q_limbs else limbs + limb - q_limbs
            for component in (0, 1):
                poly = 2 * index + component
                expected[1 + 2 * component] = (ADDR_BASE + 4 * ADDR_STRIDE
                                               + (poly * (q_limbs + p_limbs) + limb) * limb_bytes)
                expected[2 + 2 * component] = (ADDR_BASE + 5 * ADDR_STRIDE
                                               + (component * (limbs + p_limbs) + extended)
                                               * limb_bytes)
        elif kind == MOUT:
            slices = -(-p_limbs // input_buffers(*self.shape))
            last = slice_ == slices - 1
            if single and slice_ == 0:
                wanted = PROG_KS_MOD_ONLY if last else PROG_KS_MOD_STORE
            else:
                wanted = PROG_KS_MOD_LAST if last else PROG_KS_MOD_ADD
            poly = 2 * (limb // alpha) + index
            expected = {0: ADDR_BASE + limb * limb_bytes,
                        1: ADDR_BASE + (2 + index) * ADDR_STRIDE + limb * limb_bytes,
                        2: ADDR_BASE + 5 * ADDR_STRIDE
                        + (index * (limbs + p_limbs) + limb) * limb_bytes,
                        3: ADDR_BASE + 4 * ADDR_STRIDE
                        + (poly * (q_limbs + p_limbs) + limb) * limb_bytes}
        for mem, value in expected.items():
            if address[mem] != value:
                self.fail(f"{NAMES[kind]} {index} limb {limb}: operand {mem} at "
                          f"0x{address[mem]:x}, intended 0x{value:x}")
        if wanted is not None and prog != wanted:
            self.fail(f"{NAMES[kind]} {index} slice {slice_} limb {limb}: program "
                      f"{PROG_NAMES.get(prog, prog)}, intended {PROG_NAMES[wanted]}")

    def position(self, plan, seen, phase):
        """first, last or other: the DIN of a digit's first slice, the DOUT of the last digit's
        last slice."""
        code = seen[phase][0]
        kind, index, slice_ = code & 7, (code >> 3) & 3, code >> 5
        digits = -(-self.shape[4] // self.shape[3])
        if kind == DIN and slice_ == 0:
            return "first"
        if kind == DOUT and index == digits - 1:
            slices = next(entry[3] for entry in plan if entry[0] == DOUT and entry[1] == index)
            if slice_ == slices - 1:
                return "last"
        return "other"


def check_plan(bench, plan, seen):
    """Phases in order, slices counted, every limb of a phase once over its slices."""
    log_n, q_limbs, p_limbs, alpha, limbs = bench.shape
    phases = {}
    for code, count, threads in seen:
        phases.setdefault((code & 7, (code >> 3) & 3), []).append((count, threads))
    shown = [(NAMES[kind], index) for kind, index in phases]
    intended = [(NAMES[entry[0]], entry[1]) for entry in plan]
    if shown != intended:
        bench.fail(f"phases {shown}, intended {intended}")
        return
    digits = -(-limbs // alpha)
    for entry in plan:
        kind, index = entry[0], entry[1]
        slices = phases[(kind, index)]
        label = f"{NAMES[kind]} {index}"
        if kind == TABLE:
            if slices[0][0] != table_limbs(*bench.shape):
                bench.fail(f"TABLE of {slices[0][0]} threads")
            continue
        wanted, count = sorted(entry[2]), entry[3]
        if len(slices) != count:
            bench.fail(f"{label}: {len(slices)} slices, intended {count}")
        if kind in (DIN, MIN):
            limbs_seen = sorted(limb for _, threads in slices for limb in threads)
            if limbs_seen != wanted:
                bench.fail(f"{label}: limbs {limbs_seen}, intended {wanted}")
            continue
        for _, threads in slices:
            if sorted(threads) != wanted:
                bench.fail(f"{label}: limbs {threads}, intended {wanted}")
            # Rule 7: the last digit's DOUT takes the special limbs first
            if kind == DOUT and index == digits - 1:
                if sorted(threads[:p_limbs]) != [q_limbs + k for k in range(p_limbs)]:
                    bench.fail(f"last digit's DOUT starts with {threads[:p_limbs]}")


async def start(dut):
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    for name in ("start_i", "setup_i", "advance_i", "thread_go_i") + LEVELS:
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def ksw_plan_shapes(dut):
    """Every shape: phases, threads per phase and step_ok_o against the step rule."""
    await start(dut)
    failures = []
    for number, shape in enumerate(SHAPES):
        dut.rst_ni.value = 0
        for name in ("advance_i", "thread_go_i") + LEVELS:
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        bench = PlanBench(dut, shape, 71 + number)
        seen = await bench.run()
        check_plan(bench, expected_plan(shape), seen)
        print(f"KSW_PLAN build={BUILD} shape={shape} phases={len(seen)} "
              f"threads={len(bench.threads)} cycles={bench.cycle} failures={len(bench.failures)} "
              f"{bench.failures[:2]}")
        failures += [f"{shape}: {failure}" for failure in bench.failures[:6]]
        dut.start_i.value = 0
        await ClockCycles(dut.clk_i, 4)
    assert not failures, "\n".join(failures[:20])
