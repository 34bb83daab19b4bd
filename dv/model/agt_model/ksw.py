"""Hybrid key switching (KEYSWITCH), written from the Interface specification."""

from math import prod

import numpy as np

from .ring import HALF_BITS, HALF_MASK, intt, mul_mod, ntt


def digit_limbs(limbs, alpha):
    """Source limbs of each digit, the last digit possibly short."""
    return [range(start, min(start + alpha, limbs)) for start in range(0, limbs, alpha)]


def check_shape(q_limbs, p_limbs, limbs, alpha):
    """The shape rules of the specification, as a ValueError."""
    if not 1 <= limbs <= q_limbs:
        raise ValueError(f"limb count {limbs} outside 1 to Q = {q_limbs}")
    if not 1 <= alpha <= p_limbs:
        raise ValueError(f"alpha {alpha} outside 1 to K = {p_limbs}")
    key_digits = -(-q_limbs // alpha)
    if not 1 <= key_digits <= 4:
        raise ValueError(f"dnum {key_digits} outside 1 to 4")
    return key_digits


def fast_convert(values, from_moduli, to_moduli):
    """Fast base conversion of coefficient-domain limbs (rows) to other moduli.

    Row t of the result is (sum over i of [x_i * qhat_i^-1]_{q_i} * (qhat_i mod p_t)) mod p_t,
    the specification's BCONV formula, with no correction of the multiple of the
    source product that it may carry.
    """
    product = prod(from_moduli)
    scaled = np.empty_like(values)
    for row, q in enumerate(from_moduli):
        hat_inverse = pow(product // q % q, -1, q)
        scaled[row] = mul_mod(values[row], hat_inverse, q)

    # Split products in 18-bit halves. Sums of up to 2^17 18x18-bit products are
    # exact in float64, so the sums over inputs run as matrix products.
    factors = np.array([[product // q % p for q in from_moduli] for p in to_moduli],
                       dtype=np.uint64)
    split = np.uint64(HALF_BITS)
    mask = np.uint64(HALF_MASK)
    scaled_high = (scaled >> split).astype(np.float64)
    scaled_low = (scaled & mask).astype(np.float64)
    factor_high = (factors >> split).astype(np.float64)
    factor_low = (factors & mask).astype(np.float64)
    moduli = np.array(to_moduli, dtype=np.uint64)[:, None]
    high = (factor_high @ scaled_high).astype(np.uint64) % moduli
    middle = (factor_high @ scaled_low + factor_low @ scaled_high).astype(np.uint64) % moduli
    low = (factor_low @ scaled_low).astype(np.uint64) % moduli
    shift = np.array([(1 << HALF_BITS) % p for p in to_moduli], dtype=np.uint64)[:, None]
    result = mul_mod(high, shift, moduli)
    result = mul_mod((result + middle) % moduli, shift, moduli)
    return (result + low) % moduli


def _limb_consts(params, slot_limbs):
    consts = [params.consts[limb] for limb in slot_limbs]
    return ([c["q"] for c in consts], [c["psi"] for c in consts],
            [c["psi_inv"] for c in consts])


def mod_up(params, own, values, limbs):
    """One digit (evaluation domain) extended to the l + K limbs of the job.

    Rows 0 to l - 1 are ciphertext limbs and rows l to l + K - 1 the special
    limbs. The digit's own rows are copied, every other row is converted.
    """
    q_limbs = params.q_limbs
    p_limbs = params.p_limbs
    own = list(own)
    others = [m for m in range(limbs) if m not in own] + list(range(q_limbs, q_limbs + p_limbs))

    own_moduli, _, own_psi_inv = _limb_consts(params, own)
    other_moduli, other_psi, _ = _limb_consts(params, others)

    coefs = intt(values, own_moduli, own_psi_inv)
    converted = ntt(fast_convert(coefs, own_moduli, other_moduli), other_moduli, other_psi)

    extended = np.empty((limbs + p_limbs, values.shape[1]), dtype=np.uint64)
    extended[own] = values
    positions = [m if m < limbs else m - q_limbs + limbs for m in others]
    extended[positions] = converted
    return extended


def mod_down(params, accumulator, limbs):
    """(acc - conv) * P^-1 on the l ciphertext limbs, conv converted from the K special limbs."""
    q_limbs = params.q_limbs
    p_limbs = params.p_limbs
    special = list(range(q_limbs, q_limbs + p_limbs))
    special_moduli, _, special_psi_inv = _limb_consts(params, special)
    moduli, psis, _ = _limb_consts(params, range(limbs))

    special_coefs = intt(accumulator[limbs:], special_moduli, special_psi_inv)
    converted = ntt(fast_convert(special_coefs, special_moduli, moduli), moduli, psis)

    product = prod(special_moduli)
    result = np.empty((limbs, accumulator.shape[1]), dtype=np.uint64)
    for row, q in enumerate(moduli):
        difference = (accumulator[row] + np.uint64(q) - converted[row]) % np.uint64(q)
        result[row] = mul_mod(difference, pow(product, -1, q), q)
    return result


def table_records(limbs, alpha, p_limbs):
    """Record numbers of the KEYSWITCH constant table at ADDR1."""
    digits = -(-limbs // alpha)
    stride = 1 + limbs + p_limbs
    down = digits * stride
    return {"digit": [j * stride for j in range(digits)], "down": down,
            "count": down + 4 + limbs}


def constant_table(params, limbs, alpha):
    """KEYSWITCH constant table, padded to whole limbs.

    Records of 64 values. For digit j at record b = j(1 + l + K): record b holds
    qhat_t^-1 mod q_t of the digit's limb t at value t - j*alpha, and record
    b + 1 + m holds qhat_t mod the modulus of extended position m (m < l a
    ciphertext limb, m = l + k special limb k). ModDown at record d: record d
    holds (P/p_k)^-1 mod p_k at value k, records d + 1 and d + 3 hold P^-1 mod q_i
    and q_i - 1 at value i (c0 and c2 of the MODSWITCH finishing pass), record
    d + 2 is zero, and record d + 4 + i holds -(P/p_k) mod q_i at value k.
    """
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    size = 1 << params.log_n
    modulus = [params.consts[m]["q"] for m in range(limbs)]
    modulus += [params.consts[q_limbs + k]["q"] for k in range(p_limbs)]
    records = table_records(limbs, alpha, p_limbs)
    table = np.zeros(-(-64 * records["count"] // size) * size, dtype=np.uint64)

    def put(record, value, number):
        table[64 * record + value] = number

    for base, own in zip(records["digit"], digit_limbs(limbs, alpha)):
        product = prod(modulus[t] for t in own)
        for value, t in enumerate(own):
            put(base, value, pow(product // modulus[t] % modulus[t], -1, modulus[t]))
            for m, p in enumerate(modulus):
                if m not in own:
                    put(base + 1 + m, value, product // modulus[t] % p)

    down = records["down"]
    special = modulus[limbs:]
    product = prod(special)
    for k, p in enumerate(special):
        put(down, k, pow(product // p % p, -1, p))
    for i, q in enumerate(modulus[:limbs]):
        put(down + 1, i, pow(product, -1, q))
        put(down + 3, i, q - 1)
        for k, p in enumerate(special):
            put(down + 4 + i, k, (q - product // p % q) % q)
    return table


def keyswitch(params, source, alpha, key):
    """KEYSWITCH of an l-limb evaluation-domain polynomial under a hybrid key.

    params is the slot's parameter set (log_n, q_limbs Q, p_limbs K and the
    constants of limbs 0 to Q + K - 1). key has shape (dnum, 2, Q + K, N): key
    polynomial (j, c) with component 0 for b and 1 for a. Returns the two
    destination polynomials of ADDR2 and ADDR3, l limbs each.
    """
    source = np.asarray(source, dtype=np.uint64)
    key = np.asarray(key, dtype=np.uint64)
    limbs, size = source.shape
    q_limbs = params.q_limbs
    p_limbs = params.p_limbs
    key_digits = check_shape(q_limbs, p_limbs, limbs, alpha)
    if key.shape != (key_digits, 2, q_limbs + p_limbs, size):
        raise ValueError(f"key shape {key.shape} does not match the slot and alpha")

    # Key limbs by the slot's Q, never by l
    slot_limbs = list(range(limbs)) + list(range(q_limbs, q_limbs + p_limbs))
    moduli = np.array([params.consts[m]["q"] for m in slot_limbs], dtype=np.uint64)[:, None]

    accumulators = np.zeros((2, limbs + p_limbs, size), dtype=np.uint64)
    for index, own in enumerate(digit_limbs(limbs, alpha)):
        extended = mod_up(params, own, source[list(own)], limbs)
        for component in range(2):
            products = mul_mod(extended, key[index, component][slot_limbs], moduli)
            accumulators[component] = (accumulators[component] + products) % moduli

    return tuple(mod_down(params, accumulators[component], limbs) for component in range(2))
