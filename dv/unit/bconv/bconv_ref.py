"""Reference of base conversion with exact integers, from the BCONV formula."""

import random

MR_BASES = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)


def is_prime(n):
    if n < 2:
        return False
    for p in MR_BASES:
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in MR_BASES:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def primes_of_width(bits, count, step=1 << 13, largest=False, rng=None):
    """Primes of exactly `bits` bits that are 1 mod `step`, largest first or random."""
    lo, hi = 1 << (bits - 1), 1 << bits
    found = []
    if largest or rng is None:
        k = (hi - 2) // step
        while len(found) < count and k * step + 1 > lo:
            q = k * step + 1
            if is_prime(q):
                found.append(q)
            k -= 1
    else:
        tried = set()
        while len(found) < count:
            k = rng.randrange(lo // step + 1, (hi - 1) // step + 1)
            q = k * step + 1
            if lo < q < hi and q not in tried and is_prime(q):
                found.append(q)
            tried.add(q)
    assert len(found) == count, f"not enough {bits}-bit primes"
    return found


def barrett_mu(q):
    return (1 << (2 * q.bit_length())) // q


def convert(inputs, factors, p):
    """z[k] = sum_i inputs[i][k] * factors[i] mod p, for every coefficient k."""
    n = len(inputs[0])
    out = [0] * n
    for y, f in zip(inputs, factors):
        for k in range(n):
            out[k] += y[k] * f
    return [v % p for v in out]


def crt_tables(moduli, outputs):
    """q_hat^-1 mod q_i and the factors q_hat mod p_j, as the BCONV table holds them."""
    big = 1
    for q in moduli:
        big *= q
    hats = [big // q for q in moduli]
    inverse = [pow(h % q, -1, q) for h, q in zip(hats, moduli)]
    factors = [[h % p for h in hats] for p in outputs]
    return big, inverse, factors


def crt_offset(value, x, big, p, count):
    """The u in [0, count) with value = x + u*big mod p, or None."""
    for u in range(count):
        if (x + u * big) % p == value:
            return u
    return None


def random_rng(seed):
    return random.Random(seed)
