"""Host-side helpers: parameter sets, slot programming sequences and operands."""

import numpy as np

from . import block as b
from . import desc as d
from .ksw import constant_table
from .memory import BLOCK_BYTES
from .ring import limb_constants, ntt_primes


def make_params(build, log_n, q_limbs, p_limbs=0, plain_t=65537, below=1 << 36, skip=0):
    """A parameter set of the largest NTT-friendly primes below a bound."""
    params = b.ParamSet(build.limbs_max, log_n, q_limbs, p_limbs, plain_t)
    primes = ntt_primes(log_n, skip + q_limbs + p_limbs, below)[skip:]
    for limb, q in enumerate(primes):
        params.consts[limb] = limb_constants(q, log_n)
    return params


def slot_writes(slot, params, limbs=None):
    """Register writes that load a whole parameter set into a slot's shadow copy."""
    writes = [
        (b.slot_reg(slot, b.SLOT_LOG_N), params.log_n),
        (b.slot_reg(slot, b.SLOT_LIMBS), params.q_limbs | params.p_limbs << 8),
        (b.slot_reg(slot, b.SLOT_PLAIN_T_LO), params.plain_t & b.WORD_MASK),
        (b.slot_reg(slot, b.SLOT_PLAIN_T_HI), params.plain_t >> 32),
    ]
    count = params.q_limbs + params.p_limbs if limbs is None else limbs
    for limb in range(count):
        for field_index, name in enumerate(b.FIELDS):
            value = params.consts[limb][name]
            writes += [
                (b.slot_reg(slot, b.SLOT_WIN_INDEX), limb | field_index << 8),
                (b.slot_reg(slot, b.SLOT_WIN_DATA_LO), value & b.WORD_MASK),
                (b.slot_reg(slot, b.SLOT_WIN_DATA_HI), value >> 32),
            ]
    return writes


def random_limbs(rng, params, count):
    """Uniform residues for the first count limbs of a parameter set."""
    size = 1 << params.log_n
    return np.stack([rng.integers(0, params.consts[limb]["q"], size, dtype=np.uint64)
                     for limb in range(count)])


def top_limbs(params, count):
    """Every coefficient q-1, the largest residue."""
    size = 1 << params.log_n
    return np.stack([np.full(size, params.consts[limb]["q"] - 1, dtype=np.uint64)
                     for limb in range(count)])


# Constant tables, laid out as the interface specification gives them

TABLE_RECORD = 64


def _table(log_n, count, records):
    """Records of values packed into T limbs of N values, zero padded."""
    size = 1 << log_n
    table = np.zeros(count * size, dtype=np.uint64)
    for record, values in records.items():
        start = TABLE_RECORD * record
        table[start:start + len(values)] = values
    return table.reshape(count, size)


def rescale_table(params, limbs, modswitch=False):
    """The one-limb table of RESCALE (or MODSWITCH) of an l-limb polynomial."""
    moduli = [params.consts[limb]["q"] for limb in range(limbs)]
    dropped = moduli[-1]
    half = (dropped - 1) // 2
    kept = moduli[:-1]
    records = {
        0: [pow(dropped, -1, q) for q in kept],
        1: [half % q for q in kept] + [half],
        2: [0] * limbs,
    }
    if modswitch:
        plain = params.plain_t
        records[2] = [plain % q for q in kept] + [pow(plain, -1, dropped)]
    return _table(params.log_n, 1, records)


def bconv_limbs(log_n, outputs):
    """T of a BCONV table with m outputs."""
    return -(-TABLE_RECORD * (outputs + 1) // (1 << log_n))


def bconv_table(params, first_source, limbs, first_destination, outputs):
    """The table of a BCONV from limbs s .. s+l-1 to limbs d .. d+m-1 of a parameter set."""
    sources = [params.consts[first_source + limb]["q"] for limb in range(limbs)]
    targets = [params.consts[first_destination + limb]["q"] for limb in range(outputs)]
    product = 1
    for q in sources:
        product *= q
    cofactors = [product // q for q in sources]
    records = {0: [pow(cofactor % q, -1, q) for cofactor, q in zip(cofactors, sources)]}
    for output, p in enumerate(targets):
        records[1 + output] = [cofactor % p for cofactor in cofactors]
    return _table(params.log_n, bconv_limbs(params.log_n, outputs), records)


def galois_rotation(log_n, step):
    """g = 5^k mod 2N of a rotation by k slots."""
    return pow(5, step, 2 << log_n)


def galois_conjugation(log_n):
    return (2 << log_n) - 1


# KEYSWITCH jobs

KEYSWITCH_OPERANDS = ("source", "table", "destination0", "destination1", "key", "workspace")
KEYSWITCH_ADDRESS = {name: index for index, name in enumerate(KEYSWITCH_OPERANDS)}


def keyswitch_table(params, limbs, alpha):
    """The KEYSWITCH constant table as T limbs of N values."""
    return constant_table(params, limbs, alpha).reshape(-1, 1 << params.log_n)


def keyswitch_lengths(params, limbs, alpha):
    """Byte lengths of the six operands, by the names of KEYSWITCH_OPERANDS."""
    lengths = b.keyswitch_lengths(params.log_n, params.q_limbs, params.p_limbs, limbs, alpha)
    return {"source": lengths["source"], "table": lengths["table"],
            "destination0": lengths["destination"], "destination1": lengths["destination"],
            "key": lengths["key"], "workspace": lengths["workspace"]}


def keyswitch_layout(params, limbs, alpha, base, gap=BLOCK_BYTES, order=KEYSWITCH_OPERANDS,
                     fixed=None):
    """Addresses of the six operands placed one after another from base.

    gap bytes separate consecutive operands. fixed maps operand names to
    addresses chosen by the test (for example a destination equal to the
    source), and those operands take no room in the run.
    """
    fixed = dict(fixed or {})
    lengths = keyswitch_lengths(params, limbs, alpha)
    addresses = {}
    address = base
    for name in order:
        if name in fixed:
            continue
        addresses[name] = address
        address += (lengths[name] + gap + BLOCK_BYTES - 1) // BLOCK_BYTES * BLOCK_BYTES
    addresses.update(fixed)
    return [addresses[name] for name in KEYSWITCH_OPERANDS], address


def keyswitch_descriptor(limbs, alpha, addresses):
    return d.Descriptor(opcode=d.OP_KEYSWITCH, limbs=limbs, alpha=alpha, addr=list(addresses))


def keyswitch_placements(params, limbs, alpha, addresses, source, key):
    """(address, limbs) pairs that software writes before a KEYSWITCH: source, table, key."""
    size = 1 << params.log_n
    key = np.asarray(key, dtype=np.uint64).reshape(-1, size)
    return [(addresses[0], np.asarray(source, dtype=np.uint64)),
            (addresses[1], keyswitch_table(params, limbs, alpha)),
            (addresses[4], key)]
