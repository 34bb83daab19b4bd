"""Automorphism X to X^g by the index rules of the Interface specification, section AUTOMORPHISM."""

import numpy as np


def bit_reverse(values, bits):
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros_like(values)
    for i in range(bits):
        out |= ((values >> i) & 1) << (bits - 1 - i)
    return out


def automorphism(limb, galois, q, evaluation):
    """Destination limb of one source limb of N = len(limb) coefficients."""
    source = np.asarray(limb, dtype=np.int64)
    n = source.size
    log_n = n.bit_length() - 1
    assert n == 1 << log_n and galois % 2 == 1 and 0 < galois < 2 * n
    if evaluation:
        # destination slot j takes source slot brv(g brv(j) + (g - 1)/2 mod N)
        slots = np.arange(n, dtype=np.int64)
        u = (galois * bit_reverse(slots, log_n) + (galois - 1) // 2) % n
        return source[bit_reverse(u, log_n)].astype(np.uint64)
    # coefficient k moves to g k mod 2N and changes sign past N
    k = np.arange(n, dtype=np.int64)
    e = (galois * k) % (2 * n)
    out = np.zeros(n, dtype=np.int64)
    negated = (q - source) % q
    low = e < n
    out[e[low]] = source[low]
    out[e[~low] - n] = negated[~low]
    return out.astype(np.uint64)
