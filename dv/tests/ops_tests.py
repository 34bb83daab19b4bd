"""Top-level tests of the element-wise, automorphism, rescale, mod-switch and BCONV jobs."""

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import (bconv_limbs, bconv_table, galois_conjugation, galois_rotation,
                            make_params, rescale_table, slot_writes)
from agt_model.memory import BLOCK_BYTES, limb_bytes
from agt_model.ring import intt, ntt
from ops_check import (automorphism_at_roots, automorphism_coef, bconv_mismatches, galois_params,
                       modswitch_mismatches, rescale_mismatches, to_eval)

RING_BASE = 0x0000_2345_0000_0000
DATA_BASE = 0x0000_6789_0000_0000
SPACING = 1 << 20
RING_LOG2 = 7

# Simulated-time backstop; each phase has its own watchdog in cycles
TIMEOUT_US = 400000

PLAIN_T = 65537


# A plan is a list of phases. A phase submits jobs of several contexts at once and
# waits for all of them, so a faulting job always meets other contexts' traffic. We
# run the same plans on the model alone to check what each test intends.


@dataclass
class Job:
    ctx: int
    descriptor: d.Descriptor
    cause: int = d.CAUSE_NONE
    fault_addr: int = 0
    check: object = None
    name: str = ""


@dataclass
class Phase:
    jobs: list = field(default_factory=list)
    binds: dict = field(default_factory=dict)
    errors: list = field(default_factory=list)


@dataclass
class Plan:
    slots: dict = field(default_factory=dict)
    placements: list = field(default_factory=list)
    phases: list = field(default_factory=list)


class Builder:
    """Collects slots, operands and phases, and hands out operand addresses."""

    def __init__(self, build, seed):
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.plan = Plan()
        self.next_address = DATA_BASE
        self.phase = None

    def slot(self, params):
        for index, held in self.plan.slots.items():
            if held is params:
                return index
        index = len(self.plan.slots)
        self.plan.slots[index] = params
        return index

    def reserve(self, log_n, limbs):
        address = self.next_address
        size = limb_bytes(log_n) * max(limbs, 1)
        self.next_address += (size + 2 * SPACING - 1) // SPACING * SPACING
        return address

    def place(self, limbs):
        limbs = np.atleast_2d(np.asarray(limbs, dtype=np.uint64))
        address = self.reserve(limbs.shape[1].bit_length() - 1, limbs.shape[0])
        self.plan.placements.append((address, limbs))
        return address

    def residues(self, params, count, first=0, top=False):
        size = 1 << params.log_n
        rows = []
        for limb in range(first, first + count):
            q = params.consts[limb]["q"]
            if top:
                rows.append(np.full(size, q - 1, dtype=np.uint64))
            else:
                rows.append(self.rng.integers(0, q, size, dtype=np.uint64))
        return np.stack(rows)

    def evaluation(self, params, coefs):
        count = len(coefs)
        return ntt(coefs, [params.consts[i]["q"] for i in range(count)],
                   [params.consts[i]["psi"] for i in range(count)])

    def new_phase(self, binds=None, errors=None):
        self.phase = Phase(binds=dict(binds or {}), errors=list(errors or []))
        self.plan.phases.append(self.phase)
        return self.phase

    def add(self, ctx, descriptor, cause=d.CAUSE_NONE, fault_addr=0, check=None, name=""):
        self.phase.jobs.append(Job(ctx, descriptor, cause, fault_addr, check, name))


def descriptor(opcode, limbs, addr0=0, addr1=0, addr2=0, flags=0, galois=0, alpha=0):
    return d.Descriptor(opcode=opcode, limbs=limbs, alpha=alpha, flags=flags, galois=galois,
                        addr=[addr0, addr1, addr2, 0, 0, 0])


def moduli_of(params, first, count):
    return [params.consts[first + limb]["q"] for limb in range(count)]


def ring_base(ctx):
    return RING_BASE + 0x1_0000 * ctx


# Independent checks, each reading the destination from the memory under test


def check_rescale(params, source, address, limbs, modswitch, eval_domain):
    moduli = moduli_of(params, 0, limbs)

    def run(memory):
        result = memory.read_limbs(address, params.log_n, limbs - 1)
        coefs = source
        if eval_domain:
            psi_inv = [params.consts[i]["psi_inv"] for i in range(limbs)]
            coefs = intt(source, moduli, psi_inv)
            result = intt(result, moduli[:-1], psi_inv[:-1])
        if modswitch:
            wrong = modswitch_mismatches(coefs, result, moduli, params.plain_t)
        else:
            wrong = rescale_mismatches(coefs, result, moduli)
        return f"{wrong} coefficients off the exact division" if wrong else None
    return run


def check_bconv(params, source, address, first_source, first_destination, outputs):
    source_moduli = moduli_of(params, first_source, len(source))
    destination_moduli = moduli_of(params, first_destination, outputs)

    def run(memory):
        result = memory.read_limbs(address, params.log_n, outputs)
        wrong = bconv_mismatches(source, result, source_moduli, destination_moduli)
        return f"{wrong} coefficients off x + uQ' with u in [0, l)" if wrong else None
    return run


def check_automorphism(params, coefs, address, galois_element, eval_domain):
    """Coefficient domain by the index rule and at the roots; slots by galois's NTT."""
    limbs = len(coefs)
    moduli = moduli_of(params, 0, limbs)

    def run(memory):
        result = memory.read_limbs(address, params.log_n, limbs)
        expected = automorphism_coef(coefs, moduli, galois_element)
        for limb in range(limbs):
            consts = params.consts[limb]
            if eval_domain:
                if not np.array_equal(result[limb], to_eval(expected[limb], consts["q"],
                                                            consts["psi"])):
                    return f"limb {limb} differs from galois's NTT of the index rule's result"
            elif not np.array_equal(result[limb], expected[limb]):
                return f"limb {limb} differs from the index rule"
            elif not automorphism_at_roots(coefs[limb], result[limb], consts["q"], consts["psi"],
                                           galois_element):
                return f"limb {limb} differs at the roots of unity"
        return None
    return run


def check_values(params, address, limbs, expected):
    def run(memory):
        result = memory.read_limbs(address, params.log_n, limbs)
        return None if np.all(result == expected) else "differs from the expected constant"
    return run


# Plans


def degrees(build):
    return range(build.log_n_min, build.log_n_max + 1)


def alu_plan(build):
    """ADD, SUB, MUL and MAC at every N with one and two limbs, while a second context runs."""
    builder = Builder(build, 101)
    for index, log_n in enumerate(degrees(build)):
        params = make_params(build, log_n, 2, 1, skip=index)
        slot = builder.slot(params)
        limbs = 1 + index % 2
        first = builder.place(builder.residues(params, limbs))
        second = builder.place(builder.residues(params, limbs))
        accumulator = builder.place(builder.residues(params, limbs))
        builder.new_phase({1: slot, 2: slot})
        for opcode in (d.OP_ADD, d.OP_SUB, d.OP_MUL):
            builder.add(1, descriptor(opcode, limbs, first, second, builder.reserve(log_n, limbs)))
        builder.add(1, descriptor(d.OP_MAC, limbs, first, second, accumulator))
        builder.add(2, descriptor(d.OP_MUL, 3 - limbs, accumulator, first,
                                  builder.reserve(log_n, 3 - limbs)))
    return builder.plan


def alu_wide_plan(build):
    """The slot's largest limb count, identical operands, q - 1 squared, in-place results."""
    builder = Builder(build, 102)
    total = build.limbs_max
    params = make_params(build, 12, build.q_limbs, build.p_limbs)
    slot = builder.slot(params)
    first = builder.place(builder.residues(params, total))
    second = builder.place(builder.residues(params, total))
    top = builder.residues(params, 2, top=True)
    top_a = builder.place(top)
    top_b = builder.place(top)
    top_c = builder.place(top)
    builder.new_phase({3: slot})
    for opcode in (d.OP_ADD, d.OP_SUB, d.OP_MUL, d.OP_MAC):
        builder.add(3, descriptor(opcode, total, first, second, builder.reserve(12, total)))
    # q - 1 squared is 1, plus q - 1 is 0
    squared = builder.reserve(12, 2)
    builder.add(3, descriptor(d.OP_MUL, 2, top_a, top_a, squared),
                check=check_values(params, squared, 2, 1))
    builder.add(3, descriptor(d.OP_MAC, 2, top_b, top_b, top_b),
                check=check_values(params, top_b, 2, 0))
    builder.add(3, descriptor(d.OP_ADD, 2, top_c, top_c, top_c))
    # Destination equal to either source
    builder.add(3, descriptor(d.OP_SUB, 2, first, second, first))
    builder.add(3, descriptor(d.OP_MUL, 2, first, second, second))

    # q - 1 squared at the largest N and the largest modulus
    large = make_params(build, build.log_n_max, 2)
    slot = builder.slot(large)
    operand = builder.place(builder.residues(large, 2, top=True))
    squared = builder.reserve(build.log_n_max, 2)
    builder.new_phase({3: slot})
    builder.add(3, descriptor(d.OP_MUL, 2, operand, operand, squared),
                check=check_values(large, squared, 2, 1))
    builder.add(3, descriptor(d.OP_MAC, 1, operand, operand, operand))
    return builder.plan


def galois_set(log_n):
    return [1, galois_rotation(log_n, 1), galois_rotation(log_n, 2), galois_rotation(log_n, 7),
            galois_rotation(log_n, (1 << (log_n - 2)) + 3), galois_conjugation(log_n)]


def automorphism_plan(build, eval_domain):
    """Rotations, conjugation and g = 1 at every N, one, two and the slot's largest limb count."""
    builder = Builder(build, 103 + eval_domain)
    flags = d.FLAG_EVAL if eval_domain else 0
    for index, log_n in enumerate(degrees(build)):
        params = galois_params(build, log_n, 2, 1, skip=index)
        slot = builder.slot(params)
        builder.new_phase({4: slot, 5: slot})
        coefs = builder.residues(params, 2)
        source = builder.place(builder.evaluation(params, coefs) if eval_domain else coefs)
        elements = galois_set(log_n)
        picks = elements if log_n == build.log_n_min else elements[index % 3::3]
        for number, element in enumerate(picks):
            limbs = 1 + number % 2
            destination = builder.reserve(log_n, limbs)
            check = None
            if log_n == build.log_n_min:
                check = check_automorphism(params, coefs[:limbs], destination, element,
                                           eval_domain)
            builder.add(4 + number % 2, descriptor(d.OP_AUTOMORPHISM, limbs, source, 0,
                                                   destination, flags, element),
                        check=check)

    # The slot's largest limb count at N = 2^12
    total = build.limbs_max
    params = make_params(build, 12, build.q_limbs, build.p_limbs, skip=3)
    slot = builder.slot(params)
    source = builder.place(builder.residues(params, total))
    builder.new_phase({4: slot})
    builder.add(4, descriptor(d.OP_AUTOMORPHISM, total, source, 0, builder.reserve(12, total),
                              flags, galois_conjugation(12)))
    builder.add(4, descriptor(d.OP_AUTOMORPHISM, total, source, 0, builder.reserve(12, total),
                              flags, galois_rotation(12, 5)))
    return builder.plan


def rescale_plan(build, modswitch):
    """Both domains at every N, l = 2 and 3, the slot's Q, and in place."""
    builder = Builder(build, 105 + modswitch)
    opcode = d.OP_MODSWITCH if modswitch else d.OP_RESCALE
    for index, log_n in enumerate(degrees(build)):
        params = make_params(build, log_n, 3, 1, plain_t=PLAIN_T, skip=index)
        slot = builder.slot(params)
        builder.new_phase({6: slot, 7: slot})
        for eval_domain in (False, True):
            limbs = 2 + (index + eval_domain) % 2
            coefs = builder.residues(params, limbs)
            values = builder.evaluation(params, coefs) if eval_domain else coefs
            source = builder.place(values)
            table = builder.place(rescale_table(params, limbs, modswitch))
            destination = builder.reserve(log_n, limbs - 1)
            check = None
            if log_n <= 13:
                check = check_rescale(params, values, destination, limbs, modswitch, eval_domain)
            builder.add(6 + eval_domain, descriptor(opcode, limbs, source, table, destination,
                                                    int(eval_domain)), check=check)

    # The slot's Q at N = 2^12, coefficient and evaluation domain, one of them in place
    params = make_params(build, 12, build.q_limbs, 2, plain_t=PLAIN_T, skip=5)
    slot = builder.slot(params)
    limbs = build.q_limbs
    builder.new_phase({6: slot, 7: slot})
    table = builder.place(rescale_table(params, limbs, modswitch))
    for eval_domain in (False, True):
        coefs = builder.residues(params, limbs)
        coefs[:, 0] = [params.consts[i]["q"] - 1 for i in range(limbs)]
        values = builder.evaluation(params, coefs) if eval_domain else coefs
        source = builder.place(values)
        destination = source if eval_domain else builder.reserve(12, limbs - 1)
        builder.add(6 + eval_domain, descriptor(opcode, limbs, source, table, destination,
                                                int(eval_domain)),
                    check=check_rescale(params, values, destination, limbs, modswitch,
                                        eval_domain))
    return builder.plan


def bconv_plan(build):
    """l = 1 and 2 at every N, the build's Q source limbs at the largest N, and l = 48 at 2^12."""
    builder = Builder(build, 107)
    total = build.limbs_max
    for index, log_n in enumerate(degrees(build)):
        params = make_params(build, log_n, 4, 4, skip=index)
        slot = builder.slot(params)
        builder.new_phase({8: slot, 9: slot})
        for number, (first_source, limbs, first_destination, outputs) in enumerate(
                [(0, 1, 4, 4), (2, 2, 4, 3), (6, 2, 0, 5)]):
            source = builder.place(builder.residues(params, limbs, first_source))
            table = builder.place(bconv_table(params, first_source, limbs, first_destination,
                                              outputs))
            destination = builder.reserve(log_n, outputs)
            check = None
            if log_n == build.log_n_min:
                check = check_bconv(params, builder.plan.placements[-2][1], destination,
                                    first_source, first_destination, outputs)
            builder.add(8 + number % 2,
                        descriptor(d.OP_BCONV, limbs, source, table, destination,
                                   galois=d.bconv_galois(first_source, first_destination),
                                   alpha=outputs),
                        check=check)

    # Every Q limb of the build at the largest N, in slices of the specification's size
    large = make_params(build, build.log_n_max, build.q_limbs, build.p_limbs, skip=1)
    slot = builder.slot(large)
    builder.new_phase({8: slot})
    limbs = build.q_limbs
    source_values = builder.residues(large, limbs)
    source_values[:, 1] = [large.consts[i]["q"] - 1 for i in range(limbs)]
    source = builder.place(source_values)
    table = builder.place(bconv_table(large, 0, limbs, limbs, 8))
    destination = builder.reserve(build.log_n_max, 8)
    builder.add(8, descriptor(d.OP_BCONV, limbs, source, table, destination,
                              galois=d.bconv_galois(0, limbs), alpha=8),
                check=check_bconv(large, source_values, destination, 0, limbs, 8))

    # 48 source limbs at N = 2^12, with the outputs that still fit the slot
    wide = make_params(build, 12, build.q_limbs, build.p_limbs, skip=2)
    slot = builder.slot(wide)
    limbs = min(48, total - 4)
    outputs = total - limbs
    builder.new_phase({9: slot})
    source_values = builder.residues(wide, limbs)
    source_values[:, 0] = [wide.consts[i]["q"] - 1 for i in range(limbs)]
    source = builder.place(source_values)
    table = builder.place(bconv_table(wide, 0, limbs, limbs, outputs))
    destination = builder.reserve(12, outputs)
    builder.add(9, descriptor(d.OP_BCONV, limbs, source, table, destination,
                              galois=d.bconv_galois(0, limbs), alpha=outputs),
                check=check_bconv(wide, source_values, destination, 0, limbs, outputs))
    assert bconv_limbs(12, outputs) >= 1
    return builder.plan


def background(builder, params, ctx, count):
    """Jobs of another context that run alongside the faulting ones."""
    log_n = params.log_n
    first = builder.place(builder.residues(params, 2))
    second = builder.place(builder.residues(params, 2))
    for number in range(count):
        opcode = (d.OP_MUL, d.OP_NTT, d.OP_ADD)[number % 3]
        builder.add(ctx, descriptor(opcode, 2, first, second, builder.reserve(log_n, 2)))


def field_plan(build):
    """FIELD and ALIGN with their causes, each followed by an exact job.

    No job fails CAPACITY at the supported sizes, since a large BCONV runs in
    slices. A sliced BCONV whose destination meets its source or table fails the
    overlap check instead.
    """
    builder = Builder(build, 108)
    params = make_params(build, 13, 3, 2, plain_t=PLAIN_T)
    slot = builder.slot(params)
    wide = make_params(build, 12, build.q_limbs, build.p_limbs, skip=1)
    wide_slot = builder.slot(wide)
    source = builder.place(builder.residues(params, 5))
    table = builder.place(rescale_table(params, 3))
    conv = builder.place(bconv_table(params, 0, 2, 2, 2))
    wide_source = builder.place(builder.residues(wide, 20))
    wide_table = builder.place(bconv_table(wide, 0, 20, 20, 4))
    wide_step = limb_bytes(12)
    two_n = 2 << 13
    cases = [
        ("rescale_one_limb", slot, descriptor(d.OP_RESCALE, 1, source, table, 0), d.CAUSE_FIELD),
        ("modswitch_above_q", slot, descriptor(d.OP_MODSWITCH, 4, source, table, 0),
         d.CAUSE_FIELD),
        ("add_above_slot", slot, descriptor(d.OP_ADD, 6, source, source, 0), d.CAUSE_FIELD),
        ("auto_even", slot, descriptor(d.OP_AUTOMORPHISM, 1, source, 0, 0, galois=6),
         d.CAUSE_FIELD),
        ("auto_two_n", slot, descriptor(d.OP_AUTOMORPHISM, 1, source, 0, 0, galois=two_n + 1),
         d.CAUSE_FIELD),
        ("auto_flags", slot, descriptor(d.OP_AUTOMORPHISM, 1, source, 0, 0, flags=2, galois=5),
         d.CAUSE_FIELD),
        ("bconv_overlap", slot, descriptor(d.OP_BCONV, 2, source, conv, 0, alpha=2,
                                           galois=d.bconv_galois(0, 1)), d.CAUSE_FIELD),
        ("bconv_dst_on_source", wide_slot,
         descriptor(d.OP_BCONV, 20, wide_source, wide_table, wide_source + 19 * wide_step,
                    alpha=4, galois=d.bconv_galois(0, 20)), d.CAUSE_FIELD),
        ("bconv_dst_on_table", wide_slot,
         descriptor(d.OP_BCONV, 20, wide_source, wide_table, wide_table - 3 * wide_step,
                    alpha=4, galois=d.bconv_galois(0, 20)), d.CAUSE_FIELD),
        ("add_align1", slot, descriptor(d.OP_ADD, 1, source, source + 0x200, 0), d.CAUSE_ALIGN),
        ("rescale_align1", slot, descriptor(d.OP_RESCALE, 2, source, table + 0x40, 0),
         d.CAUSE_ALIGN),
        ("bconv_align1", slot, descriptor(d.OP_BCONV, 2, source, 1 << 48, 0, alpha=2,
                                          galois=d.bconv_galois(0, 2)), d.CAUSE_ALIGN),
    ]
    for name, bind, bad, cause in cases:
        builder.new_phase({10: bind, 11: slot})
        fault_addr = 0
        if cause == d.CAUSE_ALIGN:
            fault_addr = bad.addr[1] & ((1 << 48) - 1)
        if bind != wide_slot:
            bad.addr[2] = builder.reserve(13, 5)
        builder.add(10, bad, cause, fault_addr, name=name)
        good = descriptor(d.OP_SUB, 2, source, source, builder.reserve(params.log_n, 2))
        if bind == wide_slot:
            good = descriptor(d.OP_MUL, 1, wide_source, wide_source, builder.reserve(12, 1))
        builder.add(10, good, name=name + "_next")
        background(builder, params, 11, 2)
    return builder.plan


def data_error_plan(build):
    """READ on each operand stream and WRITE on the destination, others exact alongside."""
    builder = Builder(build, 109)
    params = make_params(build, 12, 3, 2, plain_t=PLAIN_T)
    slot = builder.slot(params)
    step = limb_bytes(12)

    def operand(count, first=0):
        return builder.place(builder.residues(params, count, first))

    cases = []
    first = operand(2)
    cases.append(("ntt_addr0", descriptor(d.OP_NTT, 2, first, 0, 0), first + 4 * BLOCK_BYTES,
                  "read"))
    first = operand(2)
    cases.append(("intt_addr2", descriptor(d.OP_INTT, 2, first, 0, 0), None, "write"))
    first, second = operand(2), operand(2)
    cases.append(("add_addr0", descriptor(d.OP_ADD, 2, first, second, 0), first + step, "read"))
    first, second = operand(2), operand(2)
    cases.append(("mul_addr1", descriptor(d.OP_MUL, 2, first, second, 0), second, "read"))
    first, second, third = operand(2), operand(2), operand(2)
    cases.append(("mac_addr2", descriptor(d.OP_MAC, 2, first, second, third),
                  third + step + 3 * BLOCK_BYTES, "read"))
    first = operand(3)
    table = builder.place(rescale_table(params, 3))
    cases.append(("rescale_table", descriptor(d.OP_RESCALE, 3, first, table, 0, flags=1),
                  table, "read"))
    first = operand(2)
    table = builder.place(bconv_table(params, 0, 2, 2, 3))
    cases.append(("bconv_addr0", descriptor(d.OP_BCONV, 2, first, table, 0, alpha=3,
                                            galois=d.bconv_galois(0, 2)),
                  first + step, "read"))
    first = operand(2)
    table = builder.place(bconv_table(params, 0, 2, 2, 3))
    cases.append(("bconv_table", descriptor(d.OP_BCONV, 2, first, table, 0, alpha=3,
                                            galois=d.bconv_galois(0, 2)), table, "read"))
    first = operand(2)
    cases.append(("auto_addr0", descriptor(d.OP_AUTOMORPHISM, 2, first, 0, 0, flags=1,
                                           galois=galois_rotation(12, 3)),
                  first + 17 * BLOCK_BYTES, "read"))
    first, second = operand(2), operand(2)
    cases.append(("sub_addr2", descriptor(d.OP_SUB, 2, first, second, 0), None, "write"))
    first = operand(2)
    table = builder.place(bconv_table(params, 0, 2, 2, 3))
    cases.append(("bconv_addr2", descriptor(d.OP_BCONV, 2, first, table, 0, alpha=3,
                                            galois=d.bconv_galois(0, 2)), None, "write"))
    first = operand(3)
    table = builder.place(rescale_table(params, 3, modswitch=True))
    cases.append(("modswitch_addr2", descriptor(d.OP_MODSWITCH, 3, first, table, 0),
                  None, "write"))
    first = operand(2)
    cases.append(("auto_addr2", descriptor(d.OP_AUTOMORPHISM, 2, first, 0, 0,
                                           galois=galois_conjugation(12)), None, "write"))

    for name, bad, block, kind in cases:
        if bad.opcode != d.OP_MAC:
            bad.addr[2] = builder.reserve(12, 3)
        if block is None:
            block = bad.addr[2] + step + 2 * BLOCK_BYTES
        cause = d.CAUSE_READ if kind == "read" else d.CAUSE_WRITE
        builder.new_phase({12: slot, 13: slot}, [(block, block + BLOCK_BYTES, kind)])
        builder.add(12, bad, cause, block, name=name)
        background(builder, params, 13, 2)

        # The same job again once the memory answers OKAY
        again = d.Descriptor(**{**bad.__dict__, "addr": list(bad.addr)})
        again.addr[2] = operand(2) if bad.opcode == d.OP_MAC else builder.reserve(12, 3)
        builder.new_phase({12: slot, 13: slot})
        builder.add(12, again, name=name + "_again")
        background(builder, params, 13, 1)
    return builder.plan


PLANS = {
    "alu_every_degree": alu_plan,
    "alu_wide_and_top": alu_wide_plan,
    "auto_coefficient": lambda build: automorphism_plan(build, False),
    "auto_evaluation": lambda build: automorphism_plan(build, True),
    "rescale_both_domains": lambda build: rescale_plan(build, False),
    "modswitch_both_domains": lambda build: rescale_plan(build, True),
    "bconv_shapes": bconv_plan,
    "ops_field_faults": field_plan,
    "ops_data_errors": data_error_plan,
}


# Watchdog


def job_cycles(build, params, job):
    """A generous bound in cycles for one job: fixed cost plus per block moved."""
    log_n = params.log_n
    blocks = limb_bytes(log_n) // BLOCK_BYTES
    limbs = job.descriptor.limbs + max(job.descriptor.alpha, 1)
    return 20000 + 3 * limbs * blocks * 64 * (1 + 4 // build.axi_ports)


def phase_cycles(build, plan, phase):
    total = 0
    for job in phase.jobs:
        params = plan.slots[phase.binds[job.ctx]]
        total += job_cycles(build, params, job)
    return total


# Running a plan on the model alone


def run_on_model(build, plan):
    """Runs a plan on the block model, returns the statuses and the check failures."""
    model = b.BlockModel(build)
    for slot, params in plan.slots.items():
        for address, data in slot_writes(slot, params):
            assert not model.apb_write(address, data)
        assert not model.apb_write(b.slot_reg(slot, b.SLOT_COMMIT), 1)
    contexts = sorted({job.ctx for phase in plan.phases for job in phase.jobs})
    for ctx in contexts:
        assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), ring_base(ctx) & 0xFFFFFFFF)
        assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_BASE_HI), ring_base(ctx) >> 32)
        assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_LOG2), RING_LOG2)
    for address, limbs in plan.placements:
        model.memory.write_limbs(address, limbs)
    failures = []
    for phase in plan.phases:
        model.data_errors[:] = phase.errors
        for ctx, slot in phase.binds.items():
            assert not model.apb_write(b.ctx_reg(ctx, b.CTX_BIND), slot)
            assert not model.apb_write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
        entries = {}
        for job in phase.jobs:
            context = model.contexts[job.ctx]
            tail = entries.get(job.ctx, context.tail)
            model.memory.write(context.entry_address(tail), job.descriptor.encode())
            entries[job.ctx] = (tail + 1) & 0xFFFF
        for ctx, tail in entries.items():
            assert not model.apb_write(b.ctx_reg(ctx, b.CTX_TAIL), tail)
        ends = []
        while True:
            busy = [ctx for ctx, context in enumerate(model.contexts) if context.job]
            if busy:
                ends.append(model.job_end(busy[0]))
                continue
            faulted = [ctx for ctx in entries if model.contexts[ctx].faulted]
            if not faulted:
                break
            for ctx in faulted:
                intended = intended_fault_addr(phase, ctx)
                if model.contexts[ctx].fault_addr != intended:
                    failures.append(f"context {ctx} FAULT_ADDR "
                                    f"0x{model.contexts[ctx].fault_addr:x}, intended {intended}")
                assert not model.apb_write(b.ctx_reg(ctx, b.CTX_CTRL),
                                           b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        failures += outcome_failures(phase, [(end.ctx, end.entry, end.status) for end in ends],
                                     entries, model.memory)
    return failures


def outcome_failures(phase, ends, tails, memory):
    """Intended status of each job of a phase and its independent check."""
    failures = []
    firsts = {ctx: (tail - sum(job.ctx == ctx for job in phase.jobs)) & 0xFFFF
              for ctx, tail in tails.items()}
    seen = {(ctx, entry): status for ctx, entry, status in ends}
    counters = dict(firsts)
    for job in phase.jobs:
        entry = counters[job.ctx]
        counters[job.ctx] = (entry + 1) & 0xFFFF
        name = job.name or d.OPCODE_NAMES.get(job.descriptor.opcode)
        label = f"context {job.ctx} entry {entry} {name}"
        status = seen.get((job.ctx, entry))
        if status is None:
            failures.append(f"{label}: no status word")
            continue
        decoded = d.decode_status(status)
        code = d.CODE_DONE if job.cause == d.CAUSE_NONE else d.CODE_FAULT
        if (decoded["code"], decoded["cause"]) != (code, job.cause):
            failures.append(f"{label}: code {decoded['code']} cause {decoded['cause']}, "
                            f"intended code {code} cause {job.cause}")
            continue
        if job.check is not None and code == d.CODE_DONE:
            message = job.check(memory)
            if message:
                failures.append(f"{label}: {message}")
    return failures


def intended_fault_addr(phase, ctx):
    """FAULT_ADDR that the faulting job of a context in a phase must leave."""
    for job in phase.jobs:
        if job.ctx == ctx and job.cause != d.CAUSE_NONE:
            return job.fault_addr
    return None


# Running a plan on the design


async def settle(env, budget, label):
    """Waits until the model has no job in flight, and stops at the first error.

    A job whose status already differs from the model leaves the two apart for the
    rest of the plan, so the test ends there rather than at the watchdog.
    """
    start = env.cycle
    errors = len(env.errors)
    while not env.model_idle():
        if len(env.errors) > errors:
            raise AssertionError(f"{label}: {env.errors[errors]}")
        if env.cycle - start > budget:
            busy = [ctx for ctx, context in enumerate(env.model.contexts) if context.job]
            raise AssertionError(f"{label}: jobs of contexts {busy} not ended within {budget} "
                                 f"cycles")
        await ClockCycles(env.dut.clk_i, 16)
    await ClockCycles(env.dut.clk_i, 32)
    if len(env.errors) > errors:
        raise AssertionError(f"{label}: {env.errors[errors]}")


async def prepare(env, plan):
    """Programs the plan's slots, sets up its contexts' rings and places its operands."""
    await env.write(b.REG_GLOBAL_IRQ_ENABLE, 0)
    for slot, params in plan.slots.items():
        await env.program_slot(slot, params)
        await env.wait_commit(slot, 4000)
    contexts = sorted({job.ctx for phase in plan.phases for job in phase.jobs})
    for ctx in contexts:
        await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=0)
    for address, limbs in plan.placements:
        env.place_limbs(address, limbs)


async def run_phase(env, phase, budget, label):
    """Queues a phase's jobs, clears each fault it intends, and checks its outcome."""
    env.error_ranges[:] = phase.errors
    for ctx, slot in phase.binds.items():
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), slot)
    ends_before = len(env.ends)
    tails = {}
    for ctx in sorted({job.ctx for job in phase.jobs}):
        tails[ctx] = env.queue_jobs(ctx, [job.descriptor for job in phase.jobs if job.ctx == ctx])
    for ctx, tail in tails.items():
        await env.write(b.ctx_reg(ctx, b.CTX_TAIL), tail)
    start = env.cycle
    while True:
        await settle(env, budget, label)
        faulted = [ctx for ctx in tails if env.model.contexts[ctx].faulted]
        if not faulted:
            break
        await env.check_registers()
        for ctx in faulted:
            low = await env.read(b.ctx_reg(ctx, b.CTX_FAULT_ADDR_LO))
            high = await env.read(b.ctx_reg(ctx, b.CTX_FAULT_ADDR_HI))
            intended = intended_fault_addr(phase, ctx)
            if low | high << 32 != intended:
                env.error(f"{label}: context {ctx} FAULT_ADDR 0x{low | high << 32:x}, "
                          f"intended {intended}")
            await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
            await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    env.log.info("%s: %d jobs in %d cycles", label, len(phase.jobs), env.cycle - start)
    ends = [(end[0], end[1].entry, end[2] if end[2] is not None else end[1].status)
            for end in env.ends[ends_before:]]
    for failure in outcome_failures(phase, ends, tails, env.memory):
        env.error(f"{label}: {failure}")
    await env.check_registers()
    env.error_ranges.clear()


async def run_on_design(dut, name, seed, profile=None):
    env = Env(dut, seed)
    await env.start(profile if profile is not None else AxiProfile.random())
    build = env.build
    plan = PLANS[name](build)
    await prepare(env, plan)
    for number, phase in enumerate(plan.phases):
        await run_phase(env, phase, phase_cycles(build, plan, phase), f"phase {number} of {name}")
    await env.finish()


def make_test(name):
    async def test(dut):
        await run_on_design(dut, name, 300 + sorted(PLANS).index(name))
    test.__name__ = name
    test.__qualname__ = name
    test.__doc__ = (PLANS[name].__doc__ or name).strip().splitlines()[0]
    return cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")(test)


alu_every_degree = make_test("alu_every_degree")
alu_wide_and_top = make_test("alu_wide_and_top")
auto_coefficient = make_test("auto_coefficient")
auto_evaluation = make_test("auto_evaluation")
rescale_both_domains = make_test("rescale_both_domains")
modswitch_both_domains = make_test("modswitch_both_domains")
bconv_shapes = make_test("bconv_shapes")
ops_field_faults = make_test("ops_field_faults")
ops_data_errors = make_test("ops_data_errors")
