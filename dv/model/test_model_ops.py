"""Checks of the model's element-wise, automorphism, rescale and conversion jobs."""

import numpy as np
import pytest

from agt_model import block as b
from agt_model import desc as d
from agt_model import ops
from agt_model.host import (bconv_limbs, bconv_table, galois_conjugation, galois_rotation,
                            make_params, random_limbs, rescale_table, slot_writes, top_limbs)
from agt_model.memory import limb_bytes
from agt_model.ring import intt, ntt
from ops_check import (automorphism_at_roots, automorphism_coef, bconv_mismatches, galois_params,
                       modswitch_mismatches, rescale_mismatches, to_coef, to_eval)

FULL = b.FULL
SMALL = b.SMALL


def moduli_of(params, first, count):
    return [params.consts[first + limb]["q"] for limb in range(count)]


def forward(params, limbs):
    count = len(limbs)
    return ntt(limbs, moduli_of(params, 0, count),
               [params.consts[limb]["psi"] for limb in range(count)])


@pytest.mark.parametrize("log_n", [12, 16])
def test_elementwise_against_integers(log_n):
    rng = np.random.default_rng(log_n)
    params = make_params(FULL, log_n, 3)
    first = random_limbs(rng, params, 3)
    second = random_limbs(rng, params, 3)
    third = random_limbs(rng, params, 3)
    # Top operands in limb 0, the largest modulus
    first[0] = second[0] = params.consts[0]["q"] - 1
    moduli = moduli_of(params, 0, 3)
    picks = rng.integers(0, 1 << log_n, 64)
    results = {
        "add": ops.add(first, second, moduli),
        "sub": ops.sub(first, second, moduli),
        "mul": ops.mul(first, second, moduli),
        "mac": ops.mac(first, second, third, moduli),
    }
    for limb, q in enumerate(moduli):
        for k in picks:
            a, bv, c = int(first[limb, k]), int(second[limb, k]), int(third[limb, k])
            assert results["add"][limb, k] == (a + bv) % q
            assert results["sub"][limb, k] == (a - bv) % q
            assert results["mul"][limb, k] == a * bv % q
            assert results["mac"][limb, k] == (a * bv + c) % q
    assert results["mul"][0, 0] == 1


def test_top_operand_square():
    params = make_params(FULL, 16, 1)
    q = params.consts[0]["q"]
    top = top_limbs(params, 1)
    assert np.all(ops.mul(top, top, [q]) == 1)
    assert np.all(ops.mac(top, top, top, [q]) == 0)


def galois_elements(log_n):
    return [1, galois_rotation(log_n, 1), galois_rotation(log_n, 3),
            galois_rotation(log_n, (1 << (log_n - 1)) - 1), galois_conjugation(log_n), 2 * 777 + 1]


@pytest.mark.parametrize("galois_element", galois_elements(12))
def test_automorphism_coefficient(galois_element):
    rng = np.random.default_rng(galois_element)
    params = galois_params(FULL, 12, 2)
    source = random_limbs(rng, params, 2)
    moduli = moduli_of(params, 0, 2)
    result = ops.automorphism(source, moduli, galois_element, False)
    assert np.array_equal(result, automorphism_coef(source, moduli, galois_element))
    consts = params.consts[0]
    assert automorphism_at_roots(source[0], result[0], consts["q"], consts["psi"],
                                 galois_element)
    if galois_element == 1:
        assert np.array_equal(result, source)


@pytest.mark.parametrize("log_n", [12, 13])
def test_automorphism_evaluation(log_n):
    rng = np.random.default_rng(40 + log_n)
    params = galois_params(FULL, log_n, 1)
    consts = params.consts[0]
    q, psi = consts["q"], consts["psi"]
    coefs = random_limbs(rng, params, 1)
    values = to_eval(coefs[0], q, psi)
    for galois_element in galois_elements(log_n):
        result = ops.automorphism(values[None], [q], galois_element, True)[0]
        expected = to_eval(automorphism_coef(coefs, [q], galois_element)[0], q, psi)
        assert np.array_equal(result, expected), galois_element


def test_automorphism_specification_example():
    source, negate = ops.automorphism_indices(12, 5, True)
    assert source[0] == 1024 and not negate.any()
    source, negate = ops.automorphism_indices(12, 5, False)
    assert source[904] == 1000 and negate[904]


@pytest.mark.parametrize("limbs", [2, 3, 6])
@pytest.mark.parametrize("modswitch", [False, True])
def test_rescale_coefficient(limbs, modswitch):
    rng = np.random.default_rng(limbs + 10 * modswitch)
    params = make_params(FULL, 12, 8, plain_t=65537)
    source = random_limbs(rng, params, limbs)
    # Edges of the centred remainder: 0, h, h + 1 and r - 1 in the last limb
    dropped = params.consts[limbs - 1]["q"]
    half = (dropped - 1) // 2
    source[limbs - 1, :4] = [0, half, half + 1, dropped - 1]
    source[:, 4] = [params.consts[limb]["q"] - 1 for limb in range(limbs)]
    source[:, 5] = 0
    moduli = moduli_of(params, 0, limbs)
    table = rescale_table(params, limbs, modswitch)
    result = ops.rescale(source, table, params.consts[:limbs], modswitch, False)
    assert result.shape == (limbs - 1, 1 << 12)
    if modswitch:
        assert modswitch_mismatches(source, result, moduli, params.plain_t) == 0
    else:
        assert rescale_mismatches(source, result, moduli) == 0


@pytest.mark.parametrize("modswitch", [False, True])
def test_rescale_evaluation(modswitch):
    rng = np.random.default_rng(20 + modswitch)
    limbs = 3
    params = galois_params(FULL, 12, limbs, plain_t=257)
    moduli = moduli_of(params, 0, limbs)
    coefs = random_limbs(rng, params, limbs)
    table = rescale_table(params, limbs, modswitch)
    values = np.stack([to_eval(coefs[limb], moduli[limb], params.consts[limb]["psi"])
                       for limb in range(limbs)])
    result = ops.rescale(values, table, params.consts[:limbs], modswitch, True)
    back = np.stack([to_coef(result[limb], moduli[limb], params.consts[limb]["psi"])
                     for limb in range(limbs - 1)])
    if modswitch:
        assert modswitch_mismatches(coefs, back, moduli, params.plain_t) == 0
    else:
        assert rescale_mismatches(coefs, back, moduli) == 0


def test_rescale_table_layout():
    params = make_params(FULL, 12, 4, plain_t=65537)
    table = rescale_table(params, 4, modswitch=True)
    assert table.shape == (1, 4096)
    values = table[0]
    r = params.consts[3]["q"]
    assert values[0] == pow(r, -1, params.consts[0]["q"])
    assert values[64 + 3] == (r - 1) // 2
    assert values[128 + 1] == 65537
    assert values[128 + 3] == pow(65537, -1, r)
    assert not values[3] and not values[192:].any()
    assert not rescale_table(params, 4)[0, 128:].any()


@pytest.mark.parametrize("shape", [(0, 1, 5, 3), (2, 3, 0, 2), (4, 6, 10, 8), (0, 19, 40, 4)])
def test_bconv_definition(shape):
    first_source, limbs, first_destination, outputs = shape
    rng = np.random.default_rng(sum(shape))
    params = make_params(FULL, 12, 24, 24)
    source_moduli = moduli_of(params, first_source, limbs)
    destination_moduli = moduli_of(params, first_destination, outputs)
    source = np.stack([rng.integers(0, q, 4096, dtype=np.uint64) for q in source_moduli])
    source[:, 0] = [q - 1 for q in source_moduli]
    source[:, 1] = 0
    table = bconv_table(params, first_source, limbs, first_destination, outputs)
    assert table.shape == (bconv_limbs(12, outputs), 4096)
    result = ops.bconv(source, table, source_moduli, destination_moduli)
    assert bconv_mismatches(source, result, source_moduli, destination_moduli) == 0
    # The sum itself, one coefficient in Python integers
    product = 1
    for q in source_moduli:
        product *= q
    total = sum(int(source[i, 7]) * pow(product // q, -1, q) % q * (product // q)
                for i, q in enumerate(source_moduli))
    assert [int(row[7]) for row in result] == [total % p for p in destination_moduli]


def test_bconv_table_spans_limbs():
    assert bconv_limbs(12, 63) == 1
    assert bconv_limbs(12, 64) == 2
    params = make_params(FULL, 12, 48, 48)
    table = bconv_table(params, 0, 2, 2, 94)
    assert table.shape == (2, 4096)
    flat = table.reshape(-1)
    assert flat[64 * 94 + 1] == (params.consts[0]["q"] % params.consts[95]["q"])


# Job checks


def job(opcode, limbs=2, **fields):
    descriptor = d.Descriptor(opcode=opcode, limbs=limbs,
                              addr=[0x10000, 0x20000, 0x30000, 0x40000, 0x50000, 0x60000])
    for name, value in fields.items():
        if name.startswith("addr"):
            descriptor.addr[int(name[4:])] = value
        else:
            setattr(descriptor, name, value)
    return descriptor


def valid_slot(build, log_n, q_limbs, p_limbs):
    slot = b.Slot(b.ParamSet(build.limbs_max, log_n, q_limbs, p_limbs),
                  b.ParamSet(build.limbs_max))
    slot.valid = True
    return slot


def bconv(limbs, outputs, first_source=0, first_destination=None, **fields):
    if first_destination is None:
        first_destination = first_source + limbs
    return job(d.OP_BCONV, limbs, alpha=outputs,
               galois=d.bconv_galois(first_source, first_destination), **fields)


CHECK_CASES = [
    ("opcode_past_keyswitch", job(0x0C), d.CAUSE_OPCODE),
    ("opcode_zero", job(0), d.CAUSE_OPCODE),
    ("add", job(d.OP_ADD, 8), d.CAUSE_NONE),
    ("add_over", job(d.OP_ADD, 9), d.CAUSE_FIELD),
    ("mac_galois", job(d.OP_MAC, galois=1), d.CAUSE_FIELD),
    ("mul_flags", job(d.OP_MUL, flags=1), d.CAUSE_FIELD),
    ("sub_align1", job(d.OP_SUB, addr1=0x20200), d.CAUSE_ALIGN),
    ("ntt_addr1_ignored", job(d.OP_NTT, addr1=0x20200), d.CAUSE_NONE),
    ("auto", job(d.OP_AUTOMORPHISM, galois=5, flags=1), d.CAUSE_NONE),
    ("auto_even", job(d.OP_AUTOMORPHISM, galois=4), d.CAUSE_FIELD),
    ("auto_max", job(d.OP_AUTOMORPHISM, galois=2 * 8192 - 1), d.CAUSE_NONE),
    ("auto_2n", job(d.OP_AUTOMORPHISM, galois=2 * 8192 + 1), d.CAUSE_FIELD),
    ("auto_flags2", job(d.OP_AUTOMORPHISM, galois=5, flags=2), d.CAUSE_FIELD),
    ("auto_alpha", job(d.OP_AUTOMORPHISM, galois=5, alpha=1), d.CAUSE_FIELD),
    ("auto_addr1_ignored", job(d.OP_AUTOMORPHISM, galois=5, addr1=3), d.CAUSE_NONE),
    ("rescale_one", job(d.OP_RESCALE, 1), d.CAUSE_FIELD),
    ("rescale_q", job(d.OP_RESCALE, 5, flags=1), d.CAUSE_NONE),
    ("rescale_p", job(d.OP_MODSWITCH, 6), d.CAUSE_FIELD),
    ("modswitch_galois", job(d.OP_MODSWITCH, galois=1), d.CAUSE_FIELD),
    ("rescale_table_align", job(d.OP_RESCALE, addr1=1 << 48), d.CAUSE_ALIGN),
    ("bconv", bconv(2, 3), d.CAUSE_NONE),
    ("bconv_overlap", bconv(2, 3, 0, 1), d.CAUSE_FIELD),
    ("bconv_touch", bconv(2, 3, 3, 0), d.CAUSE_NONE),
    ("bconv_alpha_zero", bconv(2, 0), d.CAUSE_FIELD),
    ("bconv_source_past", bconv(2, 1, 7, 0), d.CAUSE_FIELD),
    ("bconv_destination_past", bconv(2, 2, 0, 7), d.CAUSE_FIELD),
    ("bconv_high_galois", job(d.OP_BCONV, 1, alpha=1, galois=0x10200), d.CAUSE_FIELD),
    ("bconv_flags", bconv(1, 1, flags=1), d.CAUSE_FIELD),
    ("bconv_field_over_align", bconv(2, 3, 0, 1, addr2=0x40), d.CAUSE_FIELD),
    ("bconv_align_table", bconv(2, 3, addr1=0x400 + 0x40), d.CAUSE_ALIGN),
]


@pytest.mark.parametrize("name,descriptor,cause", CHECK_CASES, ids=[c[0] for c in CHECK_CASES])
def test_job_checks(name, descriptor, cause):
    model = b.BlockModel(FULL)
    assert model._check(descriptor, valid_slot(FULL, 13, 5, 3))[0] == cause, name


def test_check_precedence_and_slot():
    model = b.BlockModel(FULL)
    invalid = b.Slot(b.ParamSet(96), b.ParamSet(96))
    assert model._check(job(d.OP_RESCALE, 1), invalid)[0] == d.CAUSE_SLOT
    assert model._check(job(0x0C, 0), invalid)[0] == d.CAUSE_OPCODE
    cause, address = model._check(job(d.OP_MUL, addr2=0x30000 | 1 << 52), valid_slot(FULL, 12,
                                                                                         2, 0))
    assert cause == d.CAUSE_ALIGN and address == 0x30000 | 1 << 52


@pytest.mark.parametrize("build", [FULL, SMALL], ids=["full", "small"])
def test_bconv_capacity(build):
    """Every source count passes CAPACITY at the largest N, because large ones run in slices."""
    model = b.BlockModel(build)
    largest = valid_slot(build, build.log_n_max, build.q_limbs, build.p_limbs)
    for limbs in (19, 20, build.q_limbs, min(48, build.limbs_max - 1)):
        assert model._check(apart(bconv(limbs, build.limbs_max - limbs)),
                            largest)[0] == d.CAUSE_NONE
    # At N = 2^12 a table of two limbs still fits with the largest source
    smallest = valid_slot(build, 12, build.q_limbs, build.p_limbs)
    total = build.limbs_max
    limbs = min(48, total - 1)
    assert model._check(apart(bconv(limbs, total - limbs)), smallest)[0] == d.CAUSE_NONE
    # FIELD comes before CAPACITY
    assert model._check(apart(bconv(20, 1, 0, 10)), largest)[0] == d.CAUSE_FIELD


def apart(descriptor):
    """The descriptor with its source, table and destination 4 GiB apart."""
    descriptor.addr[:3] = [1 << 32, 2 << 32, 3 << 32]
    return descriptor


def test_bconv_overlap():
    """A destination that meets the source or the table fails FIELD, one that touches does not."""
    model = b.BlockModel(FULL)
    params = valid_slot(FULL, 12, 48, 48)
    step = limb_bytes(12)
    source, table = 1 << 32, 2 << 32
    cases = [(source + 19 * step, d.CAUSE_FIELD), (source + 20 * step, d.CAUSE_NONE),
             (source - 4 * step, d.CAUSE_NONE), (source - 3 * step, d.CAUSE_FIELD),
             (table, d.CAUSE_FIELD), (table + step, d.CAUSE_NONE)]
    for destination, cause in cases:
        descriptor = bconv(20, 4, addr0=source, addr1=table, addr2=destination)
        assert model._check(descriptor, params)[0] == cause, hex(destination)


def test_bconv_rows_formula():
    assert b.bconv_rows(bconv(16, 8), 16, FULL) == (16 + 8 + 1) * 256
    assert b.bconv_rows(bconv(19, 8), 16, FULL) == (16 + 10 + 1) * 256
    assert b.bconv_rows(bconv(19, 8), 14, SMALL) == (16 + 10 + 1) * 256
    assert b.bconv_rows(bconv(48, 95 - 48), 12, FULL) == (16 + 10 + 1) * 16


# Whole jobs through the block model


def run_jobs(model, params, descriptors, ctx=1, slot=2):
    for address, data in slot_writes(slot, params):
        assert not model.apb_write(address, data)
    assert not model.apb_write(b.slot_reg(slot, b.SLOT_COMMIT), 1)
    for index, descriptor in enumerate(descriptors):
        model.memory.write(0x8000 + 64 * index, descriptor.encode())
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), 0x8000)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_LOG2), 4)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_BIND), slot)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_TAIL), len(descriptors))
    return [d.decode_status(model.job_end(ctx).status) for _ in descriptors]


def test_jobs_in_place():
    rng = np.random.default_rng(5)
    model = b.BlockModel(SMALL)
    params = make_params(SMALL, 12, 3, 1)
    moduli = moduli_of(params, 0, 3)
    first = random_limbs(rng, params, 3)
    second = random_limbs(rng, params, 3)
    model.memory.write_limbs(0x100000, first)
    model.memory.write_limbs(0x200000, second)
    model.memory.write_limbs(0x300000, rescale_table(params, 3))
    statuses = run_jobs(model, params, [
        d.Descriptor(opcode=d.OP_MAC, limbs=3, addr=[0x100000, 0x200000, 0x100000, 0, 0, 0]),
        d.Descriptor(opcode=d.OP_RESCALE, limbs=3, addr=[0x100000, 0x300000, 0x100000, 0, 0, 0]),
    ])
    assert all(status["code"] == d.CODE_DONE for status in statuses)
    accumulated = ops.mac(first, second, first, moduli)
    after = model.memory.read_limbs(0x100000, 12, 3)
    assert rescale_mismatches(accumulated, after[:2], moduli) == 0
    # The third limb stays as the MAC left it
    assert np.array_equal(after[2], accumulated[2])


def test_eval_flag_jobs():
    rng = np.random.default_rng(6)
    model = b.BlockModel(FULL)
    params = make_params(FULL, 13, 4, plain_t=65537)
    moduli = moduli_of(params, 0, 4)
    coefs = random_limbs(rng, params, 4)
    model.memory.write_limbs(0x100000, forward(params, coefs))
    model.memory.write_limbs(0x200000, rescale_table(params, 4, modswitch=True))
    galois_element = galois_rotation(13, 2)
    statuses = run_jobs(model, params, [
        d.Descriptor(opcode=d.OP_MODSWITCH, limbs=4, flags=d.FLAG_EVAL,
                     addr=[0x100000, 0x200000, 0x300000, 0, 0, 0]),
        d.Descriptor(opcode=d.OP_AUTOMORPHISM, limbs=3, flags=d.FLAG_EVAL, galois=galois_element,
                     addr=[0x300000, 0, 0x400000, 0, 0, 0]),
    ])
    assert all(status["code"] == d.CODE_DONE for status in statuses)
    switched = model.memory.read_limbs(0x300000, 13, 3)
    back = intt(switched, moduli[:3], [params.consts[i]["psi_inv"] for i in range(3)])
    assert modswitch_mismatches(coefs, back, moduli, 65537) == 0
    rotated = model.memory.read_limbs(0x400000, 13, 3)
    expected = forward(params, ops.automorphism(back, moduli[:3], galois_element, False))
    assert np.array_equal(rotated, expected)


@pytest.mark.parametrize("kind,operand", [("read", 0), ("read", 1), ("read", 2),
                                          ("write", 2)])
def test_data_fault(kind, operand):
    model = b.BlockModel(FULL)
    params = make_params(FULL, 12, 2)
    block = 0x100000 * (operand + 1) + 3 * 1024
    model.data_errors.append((block, block + 1024, kind))
    statuses = run_jobs(model, params, [
        d.Descriptor(opcode=d.OP_MAC, limbs=2, addr=[0x100000, 0x200000, 0x300000, 0, 0, 0])])
    cause = d.CAUSE_READ if kind == "read" else d.CAUSE_WRITE
    assert statuses[0]["cause"] == cause
    assert model.apb_read(b.ctx_reg(1, b.CTX_FAULT_ADDR_LO)) == (block, False)
    assert model.ignore == [(0x300000, 0x300000 + 2 * b.limb_bytes(12))]


def test_large_shapes_are_practical():
    rng = np.random.default_rng(9)
    params = make_params(FULL, 16, 48, 48)
    source = random_limbs(rng, params, 48)
    table = rescale_table(params, 48, modswitch=True)
    result = ops.rescale(source, table, params.consts[:48], True, True)
    assert result.shape == (47, 1 << 16)
    table = bconv_table(params, 0, 19, 48, 8)
    converted = ops.bconv(source[:19], table, moduli_of(params, 0, 19), moduli_of(params, 48, 8))
    assert converted.shape == (8, 1 << 16)
