"""Element-wise, automorphism, rescale, mod-switch and base-conversion job semantics."""

import numpy as np

from .ring import bit_reverse_table, intt, mul_mod, ntt

RECORD = 64


def _column(moduli):
    return np.asarray(moduli, dtype=np.uint64)[:, None]


def add(first, second, moduli):
    q = _column(moduli)
    return (np.asarray(first, dtype=np.uint64) + np.asarray(second, dtype=np.uint64)) % q


def sub(first, second, moduli):
    q = _column(moduli)
    return (np.asarray(first, dtype=np.uint64) + q - np.asarray(second, dtype=np.uint64)) % q


def mul(first, second, moduli):
    return mul_mod(first, second, _column(moduli))


def mac(first, second, accumulator, moduli):
    return add(mul(first, second, moduli), accumulator, moduli)


def automorphism_indices(log_n, galois, eval_domain):
    """Per destination position, the source position and whether its sign flips."""
    size = 1 << log_n
    if eval_domain:
        order = bit_reverse_table(log_n)
        rotated = (galois * order + (galois - 1) // 2) % size
        return order[rotated], np.zeros(size, dtype=bool)
    target = galois * np.arange(size, dtype=np.int64) % (2 * size)
    source = np.empty(size, dtype=np.int64)
    negate = np.empty(size, dtype=bool)
    source[target % size] = np.arange(size)
    negate[target % size] = target >= size
    return source, negate


def automorphism(limbs, moduli, galois, eval_domain):
    limbs = np.atleast_2d(np.asarray(limbs, dtype=np.uint64))
    log_n = limbs.shape[1].bit_length() - 1
    source, negate = automorphism_indices(log_n, galois, eval_domain)
    moved = limbs[:, source]
    q = _column(moduli)
    return np.where(negate[None, :], (q - moved) % q, moved)


def table_values(table):
    """A constant table of T limbs as one flat list of values."""
    return np.asarray(table, dtype=np.uint64).reshape(-1)


def rescale(source, table, consts, modswitch, eval_domain):
    """RESCALE or MODSWITCH of l limbs with the table of the slot's constants, l - 1 limbs out."""
    source = np.asarray(source, dtype=np.uint64)
    values = table_values(table)
    limbs = source.shape[0]
    last = limbs - 1
    r = consts[last]["q"]
    half = values[RECORD + last]
    last_limb = source[last]
    if eval_domain:
        last_limb = intt(last_limb, [r], [consts[last]["psi_inv"]])[0]

    # Centred remainder of the last limb, before the shift by h
    if modswitch:
        lifted = (mul_mod(last_limb, values[2 * RECORD + last], r) + half) % np.uint64(r)
    else:
        lifted = (last_limb + half) % np.uint64(r)

    result = np.empty((last, source.shape[1]), dtype=np.uint64)
    for limb in range(last):
        q = consts[limb]["q"]
        correction = (lifted % np.uint64(q) + np.uint64(q) - values[RECORD + limb]) % np.uint64(q)
        if modswitch:
            correction = mul_mod(correction, values[2 * RECORD + limb], q)
        if eval_domain:
            correction = ntt(correction, [q], [consts[limb]["psi"]])[0]
        difference = (source[limb] + np.uint64(q) - correction) % np.uint64(q)
        result[limb] = mul_mod(difference, values[limb], q)
    return result


def bconv(source, table, source_moduli, destination_moduli):
    """Fast base conversion of l source limbs into m destination limbs."""
    source = np.asarray(source, dtype=np.uint64)
    values = table_values(table)
    count = source.shape[0]
    scaled = mul_mod(source, values[:count][:, None], _column(source_moduli))
    result = np.empty((len(destination_moduli), source.shape[1]), dtype=np.uint64)
    for output, p in enumerate(destination_moduli):
        factors = values[RECORD * (1 + output):RECORD * (1 + output) + count]
        # At most 255 terms below 2^36, so the sum stays below 2^44
        terms = mul_mod(scaled, factors[:, None], p)
        result[output] = terms.sum(axis=0, dtype=np.uint64) % np.uint64(p)
    return result
