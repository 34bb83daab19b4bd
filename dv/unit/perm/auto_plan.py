"""Pass plan of the automorphism unit, checked word by word against the index rule.

The plan is modelled at the level of the hardware: per-bank addresses and the
rotation of every vector, the corner-turn orders, the lane wiring, the tags
from the per-lane table and the block term, and the Omega network with its
switch conflicts. The result is compared with the rule of the Interface
specification, section AUTOMORPHISM, computed independently in auto_ref.
"""

import random

import pytest

import auto_ref

BUILDS = {
    "full": {"banks": 64, "log_w": 8, "log_n": range(12, 17), "d": 8},
    "small": {"banks": 16, "log_w": 6, "log_n": range(12, 15), "d": 10},
}
EW = 17
EMASK = (1 << EW) - 1


def skew(row, banks):
    return (row + row // banks + row // (4 * banks)) % banks


def brv(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


def passes(build, log_n, evaluation):
    """Pass kinds in the order they run."""
    log_w = BUILDS[build]["log_w"]
    if build == "full":
        column = ["column"]
    elif log_n == 12:
        column = ["column_b"]
    else:
        column = ["column_a", "column_b"]
    plan = column + ["row"]
    return plan[::-1] if evaluation else plan


class Geometry:
    """Storage map of one pass: vectors, block lanes and the field."""

    def __init__(self, build, log_n, kind):
        cfg = BUILDS[build]
        self.banks = cfg["banks"]
        self.log_w = cfg["log_w"]
        self.w = 1 << self.log_w
        self.log_n = log_n
        self.rows = 1 << (log_n - self.log_w)
        self.log_r = log_n - self.log_w
        self.kind = kind
        self.log_t = log_n - 12
        if kind == "row":
            self.log_g = 0
            self.field_x = (0, self.log_w)
            self.field_j = (0, self.log_w)
        elif kind == "column":
            self.log_g = max(0, self.log_r - 6)
            self.field_j = (8, self.log_r)
            self.field_x = (2, self.log_r) if self.log_g == 0 else (0, self.log_r)
        elif kind == "column_b":
            self.log_g = 2
            self.field_x = (0, 6)
            self.field_j = (6, 6)
        else:
            self.log_g = 0
            self.field_x = (2, self.log_t)
            self.field_j = (12, self.log_t)

    def sigma(self, k):
        """Storage bit of block lane bit k."""
        if self.kind == "row":
            return k
        if self.kind == "column":
            if self.log_g == 0:
                return k + 6 if 2 <= k < 2 + self.log_r else k
            if self.log_g == 2:
                return k + 8
            return k + 8 if k < 7 else 0
        if self.kind == "column_b":
            return k + 6
        return k + 10 if 2 <= k < 2 + self.log_t else k

    def vector(self, index, base):
        """Per-bank rows, rotation and the storage index of the group."""
        banks = self.banks
        lane = lambda b, rot: (b - rot) % banks  # noqa: E731
        if self.kind == "row":
            rot = skew(index, banks)
            rows = [index] * banks
            j_group = index << self.log_w
        elif self.kind == "column" and self.log_g == 0:
            rot = index
            rows = [lane(b, rot) % self.rows for b in range(banks)]
            j_group = 4 * index
        elif self.kind == "column":
            v = index % (1 << self.log_g)
            k = index >> self.log_g
            rot = (k + v) % banks
            rows = [64 * v + lane(b, rot) for b in range(banks)]
            j_group = 4 * k
        elif self.kind == "column_b":
            v = index % 4
            k = (index >> 2) % 16
            g = index >> 6
            rot = (k + v + 5 * g) % banks
            rows = [64 * g + 16 * v + lane(b, rot) for b in range(banks)]
            j_group = (g << 12) + 4 * k
        else:
            t_count = 1 << self.log_t
            jj = index % t_count
            r = index >> self.log_t
            rot = (jj + skew(r, banks)) % banks
            rows = [r + 64 * (lane(b, rot) % t_count) for b in range(banks)]
            j_group = r * 64 + 4 * jj
        return [base + row for row in rows], rot, j_group

    def block_step(self):
        if self.kind == "column" and self.log_g == 1:
            return 2
        if self.log_g:
            return 1
        return 0

    def untwist(self, u):
        """Response word lane of untwisted word position u, column A only."""
        t_count = 1 << self.log_t
        return (t_count * (u >> self.log_t) + 5 * (u % t_count)) % 16


class Spad:
    """Words of the scratchpad, bank by bank."""

    def __init__(self, banks):
        self.banks = banks
        self.words = {}

    def write_row(self, row, rel, coefs):
        for k in range(self.banks):
            self.words[((k + skew(rel, self.banks)) % self.banks, row)] = coefs[4 * k:4 * k + 4]

    def read_vector(self, rows, rot):
        banks = [(rot + lane) % self.banks for lane in range(self.banks)]
        assert sorted(banks) == list(range(self.banks)), "bank conflict"
        return [self.words[(banks[lane], rows[banks[lane]])] for lane in range(self.banks)]

    def write_vector(self, rows, rot, words):
        banks = [(rot + lane) % self.banks for lane in range(self.banks)]
        assert sorted(banks) == list(range(self.banks)), "bank conflict"
        for lane, word in enumerate(words):
            self.words[(banks[lane], rows[banks[lane]])] = list(word)


def turn_gather(vectors, log_g):
    """Blocks of a group, in the order of the corner-turn buffer."""
    count = 1 << log_g
    banks = len(vectors[0])
    blocks = []
    for beta in range(count):
        block = []
        for quarter in range(4):
            c = (beta << (2 - log_g)) | (quarter >> log_g)
            v = quarter & (count - 1)
            block.extend(vectors[v][d][c] for d in range(banks))
        blocks.append(block)
    return blocks


def turn_scatter(blocks, log_g):
    count = 1 << log_g
    banks = len(blocks[0]) // 4
    vectors = [[[0] * 4 for _ in range(banks)] for _ in range(count)]
    for beta, block in enumerate(blocks):
        for quarter in range(4):
            c = (beta << (2 - log_g)) | (quarter >> log_g)
            v = quarter & (count - 1)
            for d in range(banks):
                vectors[v][d][c] = block[quarter * banks + d]
    return vectors


def omega(values, tags, log_w):
    """Destination-tag routing; a switch whose inputs want one output fails."""
    w = 1 << log_w
    data = list(zip(values, tags))
    for stage in range(log_w):
        bit = log_w - 1 - stage
        out = [None] * w
        for i in range(w // 2):
            upper, lower = data[i], data[i + w // 2]
            assert (upper[1] >> bit) & 1 != (lower[1] >> bit) & 1, "switch conflict"
            swap = (upper[1] >> bit) & 1
            out[2 * i] = lower if swap else upper
            out[2 * i + 1] = upper if swap else lower
        data = out
    assert [tag for _, tag in data] == list(range(w))
    return [value for value, _ in data]


def pass_constants(geo, multiplier, offset, evaluation, first, d):
    n = geo.log_n
    px, s = geo.field_x
    pj, _ = geo.field_j
    p_net = geo.log_w - px - s if evaluation else px
    p_e = n - pj - s if evaluation else pj
    shift = d + p_net - p_e
    assert 0 <= shift < EW
    a_shift = (multiplier << shift) & EMASK
    b_shift = (offset << shift) & EMASK
    fmask = ((1 << s) - 1) << px
    if evaluation:
        fmask = brv(fmask, geo.log_w)
    sign_bit = d + p_net + s if (first and not evaluation) else None
    terms = []
    for k in range(geo.log_w):
        bit = geo.sigma(k) if not evaluation else n - 1 - geo.sigma(geo.log_w - 1 - k)
        terms.append((a_shift << bit) & EMASK)
    table = []
    for x in range(geo.w):
        total = 0
        for k in range(geo.log_w):
            if (x >> k) & 1:
                total = (total + terms[k]) & EMASK
        table.append(total)
    return a_shift, b_shift, fmask, sign_bit, table


def inverse_mod(g, bits=17):
    """Bit-serial inverse of an odd g modulo 2^bits, as the hardware forms it."""
    x, product = 1, g
    for k in range(1, bits):
        if (product >> k) & 1:
            x |= 1 << k
            product += g << k
    return x & ((1 << bits) - 1)


def run_plan(build, log_n, evaluation, galois, source, q):
    cfg = BUILDS[build]
    banks, log_w, d = cfg["banks"], cfg["log_w"], cfg["d"]
    w = 1 << log_w
    n_coefs = 1 << log_n
    rows = n_coefs // w
    spad = Spad(banks)
    src, dst = 0, 4096
    for r in range(rows):
        spad.write_row(src + r, r, source[r * w:(r + 1) * w])
    if evaluation:
        multiplier = inverse_mod(galois)
        offset = ((multiplier - 1) >> 1) & 0xFFFF
    else:
        multiplier = galois & EMASK
        offset = 0
    for number, kind in enumerate(passes(build, log_n, evaluation)):
        geo = Geometry(build, log_n, kind)
        a_shift, b_shift, fmask, sign_bit, table = pass_constants(
            geo, multiplier, offset, evaluation, number == 0, d
        )
        read_base = src if number == 0 else dst
        count = 1 << geo.log_g
        for first_vector in range(0, rows, count):
            group = []
            headers = []
            for index in range(first_vector, first_vector + count):
                rows_r, rot, j_group = geo.vector(index, read_base)
                words = spad.read_vector(rows_r, rot)
                if kind == "column_a":
                    words = [words[geo.untwist(u)] for u in range(banks)]
                group.append(words)
                headers.append(geo.vector(index, dst))
            blocks = turn_gather(group, geo.log_g)
            out_blocks = []
            for beta, block in enumerate(blocks):
                if geo.log_g == 0:
                    block = [block[(x % 4) * banks + x // 4] for x in range(w)]
                net = [block[brv(x, log_w)] for x in range(w)] if evaluation else block
                j_block = j_group + beta * geo.block_step()
                y_base = brv(j_block, log_n) if evaluation else j_block
                e0 = (a_shift * y_base + b_shift) & EMASK
                values, tags = [], []
                for x in range(w):
                    e = (e0 + table[x]) & EMASK
                    tags.append((x & ~fmask) | ((e >> d) & fmask))
                    value = net[x]
                    if sign_bit is not None and (e >> sign_bit) & 1:
                        value = (q - value) % q
                    values.append(value)
                routed = omega(values, tags, log_w)
                back = [routed[brv(x, log_w)] for x in range(w)] if evaluation else routed
                if geo.log_g == 0:
                    back = [back[4 * (x % banks) + x // banks] for x in range(w)]
                out_blocks.append(back)
            vectors = turn_scatter(out_blocks, geo.log_g)
            for (rows_w, rot, _), words in zip(headers, vectors):
                if kind == "column_a":
                    twisted = [None] * banks
                    for u in range(banks):
                        twisted[geo.untwist(u)] = words[u]
                    words = twisted
                spad.write_vector(rows_w, rot, words)
    result = []
    for r in range(rows):
        rel = skew(r, banks)
        for k in range(banks):
            result.extend(spad.words[((k + rel) % banks, dst + r)])
    return result


CASES = [
    (build, log_n, evaluation)
    for build in BUILDS
    for log_n in BUILDS[build]["log_n"]
    for evaluation in (False, True)
]


@pytest.mark.parametrize("build,log_n,evaluation", CASES)
def test_plan(build, log_n, evaluation):
    rng = random.Random(log_n * 2 + int(evaluation))
    q = 68719403009
    n_coefs = 1 << log_n
    source = [rng.randrange(q) for _ in range(n_coefs)]
    draws = [1, 2 * n_coefs - 1, pow(5, 7, 2 * n_coefs), rng.randrange(1, 2 * n_coefs, 2)]
    for galois in draws:
        got = run_plan(build, log_n, evaluation, galois, source, q)
        want = auto_ref.automorphism(source, galois, q, evaluation)
        assert got == list(want), f"{build} N=2^{log_n} eval={evaluation} g={galois}"


def test_inverse_mod():
    for g in range(1, 1 << 17, 2):
        assert (g * inverse_mod(g)) % (1 << 17) == 1
