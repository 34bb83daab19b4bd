"""Checks of the reference model against galois and the specification's rules."""

import galois
import numpy as np
import pytest

from agt_model import block as b
from agt_model import desc as d
from agt_model.host import make_params, random_limbs, slot_writes
from agt_model.memory import Memory, limb_bytes, pack_limb, unpack_limb
from agt_model.ring import (bit_reverse_table, intt, limb_constants, ntt, ntt_primes,
                            ntt_reference, primitive_root_2n)

LOG_NS = range(12, 17)


@pytest.mark.parametrize("log_n", LOG_NS)
def test_ntt_matches_galois(log_n):
    rng = np.random.default_rng(log_n)
    q = ntt_primes(log_n, 1)[0]
    psi = primitive_root_2n(q, log_n, int(galois.primitive_root(q)))
    size = 1 << log_n
    coefs = rng.integers(0, q, size, dtype=np.uint64)

    # Negacyclic twist, then galois's cyclic NTT with omega = psi^2
    twist = [pow(psi, k, q) for k in range(size)]
    twisted = [int(value) * root % q for value, root in zip(coefs, twist)]
    expected = np.array(galois.ntt(twisted, modulus=q), dtype=np.uint64)
    expected = expected[bit_reverse_table(log_n)]

    assert np.array_equal(ntt(coefs, [q], [psi])[0], expected)


@pytest.mark.parametrize("log_n", LOG_NS)
def test_intt_inverts_ntt(log_n):
    rng = np.random.default_rng(100 + log_n)
    moduli = ntt_primes(log_n, 4)
    consts = [limb_constants(q, log_n) for q in moduli]
    coefs = np.stack([rng.integers(0, q, 1 << log_n, dtype=np.uint64) for q in moduli])
    coefs[0] = moduli[0] - 1
    values = ntt(coefs, moduli, [c["psi"] for c in consts])
    assert np.array_equal(intt(values, moduli, [c["psi_inv"] for c in consts]), coefs)


def test_ntt_definition_small():
    q = ntt_primes(3, 1, below=1 << 20)[0]
    psi = primitive_root_2n(q, 3)
    coefs = np.arange(8, dtype=np.uint64) * 12345 % q
    assert list(ntt(coefs, [q], [psi])[0]) == ntt_reference(coefs, q, psi)


def test_largest_modulus_top_operands():
    log_n = 16
    q = ntt_primes(log_n, 1)[0]
    assert q < 1 << 36 and q % (2 << log_n) == 1
    consts = limb_constants(q, log_n)
    assert consts["mu"] == (1 << 72) // q
    coefs = np.full(1 << log_n, q - 1, dtype=np.uint64)
    values = ntt(coefs, [q], [consts["psi"]])[0]
    assert np.all(values < q)
    assert np.array_equal(intt(values[None], [q], [consts["psi_inv"]])[0], coefs)


def test_pack_layout():
    coefs = np.array([(1 << 36) - 1, 1, 0x123456789, 0] * 1024, dtype=np.uint64)
    packed = pack_limb(coefs)
    assert len(packed) == limb_bytes(12)
    value = int.from_bytes(packed, "little")
    for k in (0, 1, 2, 3, 4093):
        assert (value >> (36 * k)) & ((1 << 36) - 1) == int(coefs[k])
    assert np.array_equal(unpack_limb(packed, 4096), coefs)


def test_descriptor_roundtrip():
    descriptor = d.Descriptor(opcode=d.OP_INTT, limbs=7, alpha=1, flags=2, galois=5,
                              addr=[1 << 10, 2, 3 << 10, 4, 5, 6], status=0x12340201)
    raw = descriptor.encode()
    assert len(raw) == 64 and raw[0] == 2 and raw[1] == 7
    assert d.Descriptor.decode(raw) == descriptor
    assert d.decode_status(d.encode_status(d.CODE_FAULT, d.CAUSE_ALIGN, 0x1FFFF)) == {
        "code": 2, "cause": 3, "epoch": 0xFFFF, "reserved": 0}


@pytest.fixture(params=["full", "small"])
def model(request):
    return b.BlockModel(b.BUILDS[request.param])


def test_register_reset_values(model):
    assert model.apb_read(b.REG_ID) == (0x41475446, False)
    assert model.apb_read(b.REG_PF_MODE) == (2, False)
    assert model.apb_read(b.ctx_reg(0, b.CTX_RING_LOG2)) == (1, False)
    assert model.apb_read(b.ctx_reg(model.build.contexts, 0)) == (0, True)
    assert model.apb_read(0x0FC) == (0, True)
    assert model.apb_write(b.REG_ID, 1)
    assert model.apb_write(b.REG_PF_MODE, 3)
    assert model.apb_write(b.REG_PF_MODE, 1, strb=0x3)
    assert model.apb_read(b.REG_PF_MODE) == (2, False)
    assert model.apb_write(b.slot_reg(0, b.SLOT_LOG_N), model.build.log_n_max + 1)


def _program(model, slot, params):
    for address, data in slot_writes(slot, params):
        assert not model.apb_write(address, data)
    assert not model.apb_write(b.slot_reg(slot, b.SLOT_COMMIT), 1)


def _ring(model, ctx, base, entries):
    memory = model.memory
    for index, descriptor in enumerate(entries):
        memory.write(base + 64 * index, descriptor.encode())
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), base & b.WORD_MASK)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_LOG2), 4)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_TAIL), len(entries))


def test_job_flow_and_mixed_set(model):
    rng = np.random.default_rng(7)
    first = make_params(model.build, 12, 2)
    second = make_params(model.build, 12, 2, skip=2)
    _program(model, 3, first)
    assert model.apb_read(b.slot_reg(3, b.SLOT_EPOCH)) == (1, False)

    source = random_limbs(rng, first, 2)
    model.memory.write_limbs(0x100000, source)
    jobs = [d.Descriptor(opcode=d.OP_NTT, limbs=2, addr=[0x100000, 0, 0x200000, 0, 0, 0]),
            d.Descriptor(opcode=d.OP_INTT, limbs=2, addr=[0x200000, 0, 0x300000, 0, 0, 0])]
    assert not model.apb_write(b.ctx_reg(1, b.CTX_BIND), 3)
    _ring(model, 1, 0x8000, jobs)
    assert model.contexts[1].job is not None

    # Mixed set: a commit while the job holds the slot refuses shadow writes
    for address, data in slot_writes(3, second):
        assert not model.apb_write(address, data)
    assert not model.apb_write(b.slot_reg(3, b.SLOT_COMMIT), 1)
    assert model.apb_read(b.slot_reg(3, b.SLOT_COMMIT)) == (3, False)
    assert all(model.apb_write(address, data) for address, data in slot_writes(3, first)[:6]
               if address % 0x40 != b.SLOT_WIN_INDEX)

    end = model.job_end(1)
    assert d.decode_status(end.status) == {"code": 1, "cause": 0, "epoch": 1, "reserved": 0}
    assert model.apb_read(b.slot_reg(3, b.SLOT_EPOCH)) == (2, False)
    end = model.job_end(1)
    assert d.decode_status(end.status)["epoch"] == 2
    assert model.apb_read(b.ctx_reg(1, b.CTX_HEAD)) == (2, False)
    assert model.apb_read(b.ctx_reg(1, b.CTX_COMPLETIONS)) == (2, False)

    # The second job ran the inverse under the second set
    moduli = [second.consts[i]["q"] for i in range(2)]
    forward = model.memory.read_limbs(0x200000, 12, 2)
    assert np.array_equal(forward, ntt(source, [first.consts[i]["q"] for i in range(2)],
                                       [first.consts[i]["psi"] for i in range(2)]))
    inverse = model.memory.read_limbs(0x300000, 12, 2)
    assert np.array_equal(inverse, intt(forward % np.array(moduli, dtype=np.uint64)[:, None],
                                        moduli, [second.consts[i]["psi_inv"] for i in range(2)]))


@pytest.mark.parametrize("case", ["opcode", "slot", "field", "align"])
def test_fault_precedence(model, case):
    params = make_params(model.build, 12, 1)
    _program(model, 0, params)
    descriptor = d.Descriptor(opcode=d.OP_NTT, limbs=1, addr=[0x10000, 0, 0x20000, 0, 0, 0])
    bind = 0
    if case == "opcode":
        descriptor.opcode, descriptor.limbs, bind = 0xC3, 0, 5
    elif case == "slot":
        descriptor.limbs, bind = 0, 5
    elif case == "field":
        descriptor.flags, descriptor.addr[0] = 1, 0x10001
    else:
        descriptor.addr[2] = 1 << 48
    assert not model.apb_write(b.ctx_reg(2, b.CTX_BIND), bind)
    _ring(model, 2, 0x4000, [descriptor])
    end = model.job_end(2)
    cause = {"opcode": 1, "slot": 4, "field": 2, "align": 3}[case]
    assert d.decode_status(end.status)["code"] == d.CODE_FAULT
    assert d.decode_status(end.status)["cause"] == cause
    assert model.apb_read(b.ctx_reg(2, b.CTX_STATUS)) == (0x2 | cause << 8, False)
    assert not model.apb_write(b.ctx_reg(2, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    assert model.apb_read(b.ctx_reg(2, b.CTX_STATUS)) == (0, False)


def test_kill(model):
    params = make_params(model.build, 12, 1)
    _program(model, 0, params)
    descriptor = d.Descriptor(opcode=d.OP_NTT, limbs=1, addr=[0x10000, 0, 0x20000, 0, 0, 0])
    _ring(model, 4, 0x4000, [descriptor, descriptor])
    assert not model.apb_write(b.ctx_reg(4, b.CTX_CTRL), b.CTRL_KILL)
    assert model.apb_write(b.ctx_reg(4, b.CTX_TAIL), 3)
    end = model.job_end(4)
    assert d.decode_status(end.status)["code"] == d.CODE_KILLED
    assert end.ignore == [(0x20000, 0x20000 + limb_bytes(12))]
    for offset in (b.CTX_HEAD, b.CTX_TAIL, b.CTX_CTRL, b.CTX_STATUS):
        assert model.apb_read(b.ctx_reg(4, offset)) == (0, False)
    assert model.apb_read(b.ctx_reg(4, b.CTX_IRQ_STATUS)) == (b.IRQ_KILLED, False)

    # Idle kill writes nothing
    assert not model.apb_write(b.ctx_reg(5, b.CTX_CTRL), b.CTRL_KILL)
    assert model.contexts[5].irq_status == b.IRQ_KILLED


def test_memory_differences():
    first, second = Memory(), Memory()
    first.write(0x1000, b"\x01\x02\x03")
    second.write(0x1000, b"\x01\x05\x03")
    assert first.differences(second) == [(0x1001, 0x1002)]
    assert first.differences(second, ignore=[(0x1000, 0x1010)]) == []


def test_doorbell_fault_keeps_tail(model):
    assert not model.apb_write(b.ctx_reg(0, b.CTX_RING_LOG2), 2)
    assert not model.apb_write(b.ctx_reg(0, b.CTX_TAIL), 3)
    assert not model.apb_write(b.ctx_reg(0, b.CTX_TAIL), 9)
    assert model.apb_read(b.ctx_reg(0, b.CTX_TAIL)) == (3, False)
    assert model.apb_read(b.ctx_reg(0, b.CTX_STATUS)) == (0x2 | d.CAUSE_DOORBELL << 8, False)


def test_reserved_bits_ignored(model):
    assert not model.apb_write(b.ctx_reg(0, b.CTX_RING_LOG2), 0x35)
    assert model.apb_read(b.ctx_reg(0, b.CTX_RING_LOG2)) == (5, False)
    assert not model.apb_write(b.slot_reg(0, b.SLOT_LIMBS), 0xFFFF0101)
    assert model.apb_read(b.slot_reg(0, b.SLOT_LIMBS)) == (0x0101, False)
    assert model.apb_read(b.slot_reg(0, b.SLOT_WIN_DATA_LO)) == (None, False)


def test_ecc_counters(model):
    model.ecc_words(2, corrected=True)
    assert model.apb_read(b.REG_ECC_CORRECTED) == (2, False)
    assert model.apb_read(b.REG_ECC_UNCORRECTABLE) == (0, False)
    assert model.apb_read(b.REG_GLOBAL_IRQ_STATUS) == (b.GLOBAL_IRQ_ECC_CORRECTED, False)
    model.ecc_words(b.WORD_MASK, corrected=True)
    assert model.apb_read(b.REG_ECC_CORRECTED) == (b.WORD_MASK, False)
    assert not model.apb_write(b.REG_ECC_CORRECTED, 0x1234)
    assert model.apb_read(b.REG_ECC_CORRECTED) == (0, False)
    model.ecc_words(1, corrected=False)
    assert model.apb_read(b.REG_ECC_UNCORRECTABLE) == (1, False)
    assert model.apb_read(b.REG_GLOBAL_IRQ_STATUS) == (0x6, False)
    assert all(not context.faulted for context in model.contexts)
