"""Checks of job results that do not reuse the model's formulas."""

import galois
import numpy as np

from agt_model.block import ParamSet
from agt_model.ring import barrett_mu, ntt_primes, primitive_root_2n

_roots = {}


def galois_psi(q, log_n):
    """The 2N-th root whose square is the N-th root that galois's NTT uses."""
    key = (q, log_n)
    if key not in _roots:
        _roots[key] = primitive_root_2n(q, log_n, int(galois.primitive_root(q)))
    return _roots[key]


def galois_params(build, log_n, q_limbs, p_limbs=0, plain_t=65537, skip=0):
    """A parameter set whose ψ matches galois's roots, so galois can check transforms."""
    params = ParamSet(build.limbs_max, log_n, q_limbs, p_limbs, plain_t)
    primes = ntt_primes(log_n, skip + q_limbs + p_limbs)[skip:]
    for limb, q in enumerate(primes):
        psi = galois_psi(q, log_n)
        params.consts[limb] = {"q": q, "mu": barrett_mu(q), "psi": psi,
                               "psi_inv": pow(psi, -1, q), "n_inv": pow(1 << log_n, -1, q)}
    return params


def _bit_reversal(log_n):
    size = 1 << log_n
    return np.array([int(format(index, f"0{log_n}b")[::-1], 2) for index in range(size)])


def to_eval(coefs, q, psi):
    """Coefficients to slots in bit-reversed order, through galois.ntt."""
    size = len(coefs)
    log_n = size.bit_length() - 1
    twist = [pow(psi, k, q) for k in range(size)]
    twisted = [int(value) * root % q for value, root in zip(coefs, twist)]
    natural = np.array([int(value) for value in galois.ntt(twisted, modulus=q)], dtype=np.uint64)
    return natural[_bit_reversal(log_n)]


def to_coef(values, q, psi):
    """Slots in bit-reversed order back to coefficients, through galois.intt."""
    size = len(values)
    log_n = size.bit_length() - 1
    natural = np.empty(size, dtype=np.uint64)
    natural[_bit_reversal(log_n)] = np.asarray(values, dtype=np.uint64)
    twisted = galois.intt([int(value) for value in natural], modulus=q)
    psi_inv = pow(psi, -1, q)
    return np.array([int(value) * pow(psi_inv, k, q) % q for k, value in enumerate(twisted)],
                    dtype=np.uint64)


def crt(limbs, moduli):
    """Per coefficient, the integer in [0, prod q) with the given residues (Garner)."""
    limbs = np.asarray(limbs, dtype=np.uint64)
    value = limbs[0].astype(object)
    radix = int(moduli[0])
    for row, q in zip(limbs[1:], moduli[1:]):
        q = int(q)
        digit = (row.astype(object) - value) * pow(radix % q, -1, q) % q
        value = value + digit * radix
        radix *= q
    return value


def residues(values, moduli):
    return np.array([[int(value % q) for value in values] for q in moduli], dtype=np.uint64)


def rescale_mismatches(source, result, moduli):
    """Coefficients where the result is not round(a / r) of the source's CRT value a."""
    dropped = int(moduli[-1])
    whole = crt(source, moduli)
    expected = residues((2 * whole + dropped) // (2 * dropped), moduli[:-1])
    return int(np.count_nonzero(np.any(expected != np.asarray(result), axis=0)))


def modswitch_mismatches(source, result, moduli, plain):
    """Coefficients where the result is not (a - w) / r for the one w the rule allows.

    w must be congruent to a mod r and to 0 mod t with |w| <= t(r - 1)/2, and the
    result must stay congruent to a r^-1 mod t.
    """
    dropped = int(moduli[-1])
    half = (dropped - 1) // 2
    total = 1
    for q in moduli:
        total *= int(q)
    kept = total // dropped
    whole = crt(source, moduli)
    quotient = crt(result, moduli[:-1])
    wrong = 0
    inverse = pow(dropped, -1, plain)
    for a, c in zip(whole, quotient):
        w = (a - c * dropped) % total
        if w > total // 2:
            w -= total
        exact, remainder = divmod(a - w, dropped)
        if (remainder or w % plain or abs(w) > plain * half or (w - a) % dropped
                or exact % kept != c or exact % plain != a * inverse % plain):
            wrong += 1
    return wrong


def bconv_mismatches(source, result, source_moduli, destination_moduli):
    """Coefficients where no single u in [0, l) gives z_j = x + u Q' mod p_j for every j."""
    count = len(source_moduli)
    product = 1
    for q in source_moduli:
        product *= int(q)
    whole = crt(source, source_moduli)
    steps = None
    for row, p in zip(np.asarray(result), destination_moduli):
        p = int(p)
        step = (row.astype(object) - whole) * pow(product % p, -1, p) % p
        if steps is None:
            steps = step
        elif np.any(step != steps):
            return int(np.count_nonzero(step != steps))
    return int(np.count_nonzero(steps >= count))


def automorphism_coef(limbs, moduli, galois_element):
    """a(X^g) mod X^N + 1 by the index rule, one coefficient at a time."""
    limbs = np.atleast_2d(np.asarray(limbs, dtype=np.uint64))
    size = limbs.shape[1]
    result = np.zeros_like(limbs)
    for k in range(size):
        position = galois_element * k % (2 * size)
        for row, q in enumerate(moduli):
            value = int(limbs[row, k])
            if position < size:
                result[row, position] = value
            else:
                result[row, position - size] = (q - value) % q
    return result


def automorphism_at_roots(coefs, result, q, psi, galois_element):
    """Whether b(ζ) = a(ζ^g) at every root ζ = ψ^(2j+1), with galois's NTT."""
    size = len(coefs)
    log_n = size.bit_length() - 1
    order = _bit_reversal(log_n)
    source = np.empty(size, dtype=np.uint64)
    source[order] = to_eval(coefs, q, psi)
    image = np.empty(size, dtype=np.uint64)
    image[order] = to_eval(result, q, psi)
    odd = galois_element * (2 * np.arange(size, dtype=np.int64) + 1) % (2 * size)
    return bool(np.array_equal(image, source[(odd - 1) // 2]))
