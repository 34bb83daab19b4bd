"""Host-side helpers: parameter sets, slot programming sequences and operands."""

import numpy as np

from . import block as b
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
