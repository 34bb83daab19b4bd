"""Reference transforms for the NTT tests, written from the definition.

Slot j of the forward transform holds A[j] = sum_i a[i] * psi^(i*(2*brv(j)+1))
mod q. Two independent references: a direct evaluation of that sum (Horner's
rule at every point, NumPy with split products) and galois's cyclic NTT over
GF(q) with the negacyclic twist and the bit reversal applied here.
"""

import galois
import numpy as np

COEF_BITS = 36


def brv(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


def ntt_prime(log_n, below=1 << COEF_BITS):
    """Largest prime q < below with q = 1 mod 2N."""
    step = 2 << log_n
    q = (below - 1) // step * step + 1
    while not galois.is_prime(q):
        q -= step
    return q


def ntt_prime_random(log_n, rng):
    """A random NTT-friendly prime above 2^17, of random bit length up to 36.

    The bit length leaves room for at least 2^9 candidates of the form k*2N + 1.
    """
    step = 2 << log_n
    while True:
        bits = rng.randrange(max(18, log_n + 11), COEF_BITS + 1)
        for _ in range(4096):
            q = rng.randrange(1 << (bits - 1), 1 << bits) // step * step + 1
            if (1 << 17) < q < (1 << COEF_BITS) and galois.is_prime(q):
                return q


def barrett_mu(q):
    s = q.bit_length()
    return (1 << (2 * s)) // q


def psi_for(q, log_n):
    """psi with psi^2 equal to the root of unity galois uses for size N."""
    n_points = 1 << log_n
    g = int(galois.primitive_root(q))
    psi = pow(g, (q - 1) // (2 * n_points), q)
    assert pow(psi, n_points, q) == q - 1
    return psi


def _mulmod(a, b, q):
    """Elementwise a*b mod q for uint64 arrays below 2^36."""
    b_high = b >> np.uint64(18)
    b_low = b & np.uint64((1 << 18) - 1)
    t = (a * b_high) % q
    return ((t << np.uint64(18)) + a * b_low) % q


def forward_definition(a, q, psi):
    """A[j] = a(psi^(2*brv(j)+1)), evaluated by Horner's rule at all points."""
    n_points = len(a)
    log_n = n_points.bit_length() - 1
    qq = np.uint64(q)
    points = np.array([pow(psi, 2 * brv(j, log_n) + 1, q) for j in range(n_points)], dtype=np.uint64)
    acc = np.zeros(n_points, dtype=np.uint64)
    for coef in reversed(a):
        acc = (_mulmod(acc, points, qq) + np.uint64(coef)) % qq
    return [int(v) for v in acc]


def _field(q):
    # Pure-Python arithmetic, because the JIT kernels do not survive the
    # assertion rewriting that the test runner applies to imported modules
    return galois.GF(q, compile="python-calculate")


def forward_galois(a, q, psi):
    n_points = len(a)
    log_n = n_points.bit_length() - 1
    twisted = [(int(c) * pow(psi, i, q)) % q for i, c in enumerate(a)]
    spectrum = galois.ntt(_field(q)(twisted), size=n_points)
    spectrum = [int(v) for v in spectrum]
    return [spectrum[brv(j, log_n)] for j in range(n_points)]


def inverse_galois(values, q, psi):
    n_points = len(values)
    log_n = n_points.bit_length() - 1
    natural = [0] * n_points
    for j, v in enumerate(values):
        natural[brv(j, log_n)] = int(v)
    twisted = [int(v) for v in galois.intt(_field(q)(natural), size=n_points)]
    psi_inv = pow(psi, -1, q)
    return [(c * pow(psi_inv, i, q)) % q for i, c in enumerate(twisted)]
