"""Modular arithmetic, NTT-friendly primes and the negacyclic transforms."""

import numpy as np

HALF_BITS = 18
HALF_MASK = (1 << HALF_BITS) - 1


def is_prime(value):
    if value < 2:
        return False
    for small in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if value % small == 0:
            return value == small
    odd = value - 1
    shift = 0
    while odd % 2 == 0:
        odd //= 2
        shift += 1
    # Deterministic for every value below 3.3e24
    for base in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41):
        x = pow(base, odd, value)
        if x in (1, value - 1):
            continue
        for _ in range(shift - 1):
            x = x * x % value
            if x == value - 1:
                break
        else:
            return False
    return True


def ntt_primes(log_n, count, below=1 << 36):
    """Largest primes q < below with q = 1 mod 2N, in descending order."""
    step = 2 << log_n
    candidate = ((below - 2) // step) * step + 1
    primes = []
    while len(primes) < count:
        if candidate <= 1 << 17:
            raise ValueError("not enough NTT-friendly primes")
        if is_prime(candidate):
            primes.append(candidate)
        candidate -= step
    return primes


def barrett_mu(q):
    return (1 << (2 * q.bit_length())) // q


def primitive_root_2n(q, log_n, generator=None):
    """A primitive 2N-th root of unity modulo q."""
    order = 2 << log_n
    if (q - 1) % order:
        raise ValueError("q is not 1 mod 2N")
    candidates = [generator] if generator is not None else range(2, q)
    for base in candidates:
        psi = pow(base, (q - 1) // order, q)
        if pow(psi, order // 2, q) == q - 1:
            return psi
    raise ValueError("no primitive root found")


def limb_constants(q, log_n, psi=None):
    """The five slot constants of one limb."""
    if psi is None:
        psi = primitive_root_2n(q, log_n)
    return {
        "q": q,
        "mu": barrett_mu(q),
        "psi": psi,
        "psi_inv": pow(psi, -1, q),
        "n_inv": pow(1 << log_n, -1, q),
    }


def bit_reverse(index, bits):
    return int(format(index, f"0{bits}b")[::-1], 2) if bits else 0


def bit_reverse_table(bits):
    indices = np.arange(1 << bits, dtype=np.int64)
    reversed_indices = np.zeros_like(indices)
    for bit in range(bits):
        reversed_indices |= ((indices >> bit) & 1) << (bits - 1 - bit)
    return reversed_indices


def mul_mod(a, b, q):
    """a * b mod q for residues below 2^36 in uint64 arrays, split into 18-bit halves."""
    a = np.asarray(a, dtype=np.uint64)
    b = np.asarray(b, dtype=np.uint64)
    q = np.asarray(q, dtype=np.uint64)
    high = (a * (b >> np.uint64(HALF_BITS))) % q
    low = (a * (b & np.uint64(HALF_MASK))) % q
    return ((high << np.uint64(HALF_BITS)) % q + low) % q


def _power_table(root, count, q):
    """root^0 .. root^(count-1) mod q, doubling the table each step."""
    table = np.ones(count, dtype=np.uint64)
    filled = 1
    while filled < count:
        step = min(filled, count - filled)
        table[filled:filled + step] = mul_mod(table[:step], pow(root, filled, q), q)
        filled += step
    return table


def _twiddles_bitrev(roots, moduli, log_n):
    """Per limb, root^brv(k) for k < N, shape (limbs, N)."""
    size = 1 << log_n
    order = bit_reverse_table(log_n)
    table = np.empty((len(roots), size), dtype=np.uint64)
    for row, (root, q) in enumerate(zip(roots, moduli)):
        table[row] = _power_table(root, size, q)[order]
    return table


def ntt(coefs, moduli, psis):
    """Forward negacyclic NTT of each limb (rows), natural order in, bit-reversed out."""
    data = np.array(coefs, dtype=np.uint64, copy=True)
    if data.ndim == 1:
        data = data[None, :]
    limbs, size = data.shape
    log_n = size.bit_length() - 1
    q = np.array(moduli, dtype=np.uint64)[:, None, None]
    twiddles = _twiddles_bitrev(psis, moduli, log_n)
    span = size
    groups = 1
    while groups < size:
        span //= 2
        view = data.reshape(limbs, groups, 2, span)
        factor = twiddles[:, groups:2 * groups][:, :, None]
        upper = view[:, :, 0, :].copy()
        lower = mul_mod(view[:, :, 1, :], factor, q)
        view[:, :, 0, :] = (upper + lower) % q
        view[:, :, 1, :] = (upper + q - lower) % q
        groups *= 2
    return data


def intt(values, moduli, psi_invs):
    """Inverse of ntt: bit-reversed order in, natural order out."""
    data = np.array(values, dtype=np.uint64, copy=True)
    if data.ndim == 1:
        data = data[None, :]
    limbs, size = data.shape
    log_n = size.bit_length() - 1
    q = np.array(moduli, dtype=np.uint64)[:, None, None]
    twiddles = _twiddles_bitrev(psi_invs, moduli, log_n)
    span = 1
    groups = size // 2
    while groups >= 1:
        view = data.reshape(limbs, groups, 2, span)
        factor = twiddles[:, groups:2 * groups][:, :, None]
        upper = view[:, :, 0, :].copy()
        lower = view[:, :, 1, :].copy()
        view[:, :, 0, :] = (upper + lower) % q
        view[:, :, 1, :] = mul_mod((upper + q - lower) % q, factor, q)
        span *= 2
        groups //= 2
    n_inv = np.array([pow(size, -1, int(m)) for m in moduli], dtype=np.uint64)[:, None]
    return mul_mod(data, n_inv, np.array(moduli, dtype=np.uint64)[:, None])


def ntt_reference(coefs, q, psi):
    """Slow exact NTT by the definition, for spot checks."""
    size = len(coefs)
    log_n = size.bit_length() - 1
    result = []
    for slot in range(size):
        root = pow(psi, 2 * bit_reverse(slot, log_n) + 1, q)
        total = 0
        power = 1
        for value in coefs:
            total = (total + int(value) * power) % q
            power = power * root % q
        result.append(total)
    return result
