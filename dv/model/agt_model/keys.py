"""Secrets, hybrid switching keys and the decryption check of a key switch."""

from math import prod

import numpy as np

from .ksw import digit_limbs
from .ring import intt, mul_mod, ntt

ERROR_BOUND = 4


def ternary(rng, size):
    return rng.integers(-1, 2, size)


def small_error(rng, size):
    return rng.integers(-ERROR_BOUND, ERROR_BOUND + 1, size)


def residues(poly, moduli):
    """Integer polynomial to one row of residues per modulus."""
    return np.stack([np.mod(poly, q).astype(np.uint64) for q in moduli])


def evaluate(poly, params, slot_limbs):
    """Integer polynomial to the evaluation domain of the given slot limbs."""
    consts = [params.consts[m] for m in slot_limbs]
    moduli = [c["q"] for c in consts]
    return ntt(residues(poly, moduli), moduli, [c["psi"] for c in consts])


def make_key(rng, params, alpha, secret, target):
    """Switching key from secret to target, shape (dnum, 2, Q + K, N).

    Key digit j is b_j = -a_j*target + e_j + P*g_j*secret and a_j uniform,
    modulo every slot limb, where g_j is 1 modulo the digit's own moduli and 0
    modulo the others.
    """
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    size = 1 << params.log_n
    slot_limbs = list(range(q_limbs + p_limbs))
    moduli = np.array([params.consts[m]["q"] for m in slot_limbs], dtype=np.uint64)[:, None]
    special = prod(params.consts[m]["q"] for m in range(q_limbs, q_limbs + p_limbs))

    secret_eval = evaluate(secret, params, slot_limbs)
    target_eval = evaluate(target, params, slot_limbs)
    digits = digit_limbs(q_limbs, alpha)
    key = np.empty((len(digits), 2, q_limbs + p_limbs, size), dtype=np.uint64)
    for index, own in enumerate(digits):
        uniform = np.stack([rng.integers(0, int(q), size, dtype=np.uint64) for q in moduli[:, 0]])
        error = evaluate(small_error(rng, size), params, slot_limbs)
        gadget = np.array([special % int(q) if m in own else 0
                           for m, q in zip(slot_limbs, moduli[:, 0])], dtype=np.uint64)[:, None]
        body = (moduli - mul_mod(uniform, target_eval, moduli)) % moduli
        body = (body + error + mul_mod(secret_eval, gadget, moduli)) % moduli
        key[index, 0] = body
        key[index, 1] = uniform
    return key


def crt_centred(rows, moduli):
    """Centred integers of residue rows, one per coefficient."""
    total = prod(moduli)
    value = [0] * rows.shape[1]
    for row, q in zip(rows, moduli):
        basis = (total // q) * pow(total // q, -1, q)
        value = [(v + int(r) * basis) % total for v, r in zip(value, row)]
    return [v - total if v > total // 2 else v for v in value]


def noise_bound(params, limbs, alpha, hamming):
    """Largest coefficient of d0 + d1*target - c*secret after a key switch.

    With B the error bound, D_j the product of digit j's moduli below l, P the
    product of the special moduli and h the Hamming weight of the target, every
    coefficient is below N*B*sum_j(alpha_j*D_j)/P + 1 + h + (K - 1)*(1 + h).
    """
    size = 1 << params.log_n
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    special = prod(params.consts[m]["q"] for m in range(q_limbs, q_limbs + p_limbs))
    lift = sum(len(own) * prod(params.consts[m]["q"] for m in own)
               for own in digit_limbs(limbs, alpha))
    return size * ERROR_BOUND * lift // special + 1 + 1 + hamming + (p_limbs - 1) * (1 + hamming)


def switching_error(params, source, first, second, secret, target):
    """Largest coefficient of d0 + d1*target - c*secret, centred modulo q_0 ... q_(l-1)."""
    limbs = len(source)
    consts = params.consts[:limbs]
    moduli = [c["q"] for c in consts]
    column = np.array(moduli, dtype=np.uint64)[:, None]
    secret_eval = evaluate(secret, params, range(limbs))
    target_eval = evaluate(target, params, range(limbs))
    difference = (np.asarray(first, dtype=np.uint64)
                  + mul_mod(second, target_eval, column)) % column
    difference = (difference + column - mul_mod(source, secret_eval, column)) % column
    coefs = intt(difference, moduli, [c["psi_inv"] for c in consts])
    return max(abs(v) for v in crt_centred(coefs, moduli))


class SwitchingCase:
    """A secret, a target secret and the key between them, for one slot and digit size."""

    def __init__(self, params, alpha, seed):
        self.params = params
        self.alpha = alpha
        rng = np.random.default_rng(seed)
        size = 1 << params.log_n
        self.secret = ternary(rng, size)
        self.target = ternary(rng, size)
        self.key = make_key(rng, params, alpha, self.secret, self.target)
        self.rng = rng

    def bound(self, limbs):
        return noise_bound(self.params, limbs, self.alpha, int(np.count_nonzero(self.target)))

    def error(self, source, first, second):
        return switching_error(self.params, source, first, second, self.secret, self.target)
