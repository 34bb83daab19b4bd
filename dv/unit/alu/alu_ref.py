"""Reference results of the element-wise subops, exact integers.

Written from the subop table of the architecture document, section "Tasks of
the element-wise, permutation and conversion units".
"""


ADD, SUB, NEG, MUL, MULC, MAC, ADDC, MULADDC, RED, RESCALE, MODSWITCH = range(11)

NAMES = {
    ADD: "ADD", SUB: "SUB", NEG: "NEG", MUL: "MUL", MULC: "MULC", MAC: "MAC",
    ADDC: "ADDC", MULADDC: "MULADDC", RED: "RED", RESCALE: "RESCALE",
    MODSWITCH: "MODSWITCH",
}

# Operand rows (a, b, c) and table values (c0, c1, c2) each subop reads
OPERANDS = {
    ADD: "ab", SUB: "ab", NEG: "a", MUL: "ab", MULC: "a", MAC: "abc", ADDC: "a",
    MULADDC: "a", RED: "a", RESCALE: "ab", MODSWITCH: "ab",
}
CONSTS = {
    MULC: (0,), ADDC: (1,), MULADDC: (1, 2), RED: (1,), RESCALE: (0,), MODSWITCH: (0, 2),
}

COEF_BITS = 36


def result(op, q, a, b, c, consts):
    """Coefficient lists a, b, c and table values (c0, c1, c2) to the result list."""
    c0, c1, c2 = consts
    n = len(a)
    if op == ADD:
        return [(a[i] + b[i]) % q for i in range(n)]
    if op == SUB:
        return [(a[i] - b[i]) % q for i in range(n)]
    if op == NEG:
        return [(-a[i]) % q for i in range(n)]
    if op == MUL:
        return [(a[i] * b[i]) % q for i in range(n)]
    if op == MULC:
        return [(a[i] * c0) % q for i in range(n)]
    if op == MAC:
        return [(a[i] * b[i] + c[i]) % q for i in range(n)]
    if op == ADDC:
        return [(a[i] + c1) % q for i in range(n)]
    if op == MULADDC:
        return [(a[i] * c2 + c1) % q for i in range(n)]
    if op == RED:
        return [(a[i] % q - c1) % q for i in range(n)]
    if op == RESCALE:
        return [((a[i] - b[i]) * c0) % q for i in range(n)]
    if op == MODSWITCH:
        return [((a[i] - b[i] * c2) * c0) % q for i in range(n)]
    raise ValueError(f"unknown subop {op}")


def is_prime(n):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for base in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(base, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def random_prime(rng, bits):
    """Odd prime of exactly the given bit length, above 2^17."""
    while True:
        q = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        if q > (1 << 17) and is_prime(q):
            return q


def largest_prime(bits):
    q = (1 << bits) - 1
    while not is_prime(q):
        q -= 2
    return q


def barrett_mu(q):
    s = q.bit_length()
    return (1 << (2 * s)) // q


def operand(rng, q, n, edge_share=0.25, full_width=False):
    """Random residues with a share of the edge values 0, 1 and q - 1.

    With full_width the values are any 36-bit numbers, as RED takes them.
    """
    top = (1 << COEF_BITS) if full_width else q
    edges = [0, 1, q - 1]
    if full_width:
        edges += [q, (1 << COEF_BITS) - 1, 2 * q - 1 if 2 * q <= top else q + 1,
                  ((top - 1) // q) * q]
    values = []
    for _ in range(n):
        if rng.random() < edge_share:
            values.append(rng.choice(edges))
        else:
            values.append(rng.randrange(top))
    return values
