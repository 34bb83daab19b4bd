"""Hybrid key switching model against an independently generated switching key."""

import time
from math import prod

import numpy as np
import pytest

from agt_model.block import FULL
from agt_model.host import make_params, random_limbs
from agt_model.keys import crt_centred, make_key, noise_bound, switching_error as key_error
from agt_model.keys import ternary
from agt_model.ksw import check_shape, constant_table, digit_limbs, fast_convert, keyswitch
from agt_model.ksw import table_records
from agt_model.ring import intt, mul_mod, ntt


def switching_error(params, limbs, alpha, seed, key_layout=None):
    """Largest coefficient of d0 + d1*s2 - c*s, and the noise bound."""
    rng = np.random.default_rng(seed)
    size = 1 << params.log_n
    secret = ternary(rng, size)
    target = ternary(rng, size)
    key = make_key(rng, params, alpha, secret, target)
    if key_layout is not None:
        key = key_layout(key)
    source = random_limbs(rng, params, limbs)

    first, second = keyswitch(params, source, alpha, key)
    largest = key_error(params, source, first, second, secret, target)
    return largest, noise_bound(params, limbs, alpha, int(np.count_nonzero(target)))


SHAPES = [
    # q_limbs, p_limbs, limbs, alpha
    pytest.param(6, 6, 6, 6, id="dnum1"),
    pytest.param(8, 4, 8, 4, id="dnum2"),
    pytest.param(12, 4, 12, 4, id="dnum3"),
    pytest.param(12, 3, 12, 3, id="dnum4"),
    pytest.param(12, 4, 10, 4, id="dnum3_short_level"),
    pytest.param(12, 5, 7, 3, id="dnum4_short_level_k_over_alpha"),
    pytest.param(8, 6, 5, 6, id="dnum2_one_digit_left"),
]


@pytest.mark.parametrize("q_limbs, p_limbs, limbs, alpha", SHAPES)
def test_switch_decrypts_within_bound(q_limbs, p_limbs, limbs, alpha):
    """d0 + d1*s2 - c*s is within the noise bound of hybrid key switching.

    We make a secret s, a target secret s2 and the key that switches from s to
    s2, run the model on a random polynomial c and reconstruct the integer
    coefficients of d0 + d1*s2 - c*s modulo Q_l = q_0 ... q_(l-1) by CRT.

    Noise bound. Key digit j is b_j = -a_j*s2 + e_j + P*g_j*s modulo P*Q, where g_j
    is 1 modulo the digit's own moduli and 0 modulo the other ciphertext moduli.
    ModUp gives an integer polynomial M_j = [c]_(D_j) + v_j*D_j with v_j in
    [0, alpha_j), D_j the product of the digit's moduli below l, so M_j is below
    alpha_j*D_j and congruent to c modulo the digit's own moduli. The
    accumulators A0 and A1 then satisfy A0 + A1*s2 = P*c*s + E modulo P*Q_l, with
    E = sum_j M_j*e_j. ModDown forms conv = [A]_P + u*P with u in [0, K), so
    P*d = A - [A]_P - u*P modulo Q_l, and

        d0 + d1*s2 - c*s = (E - [A0]_P - [A1]_P*s2)/P - u0 - u1*s2  modulo Q_l.

    With h the Hamming weight of s2 and B the largest error coefficient, every
    coefficient of the right side is below

        N*B*sum_j(alpha_j*D_j)/P + 1 + h + (K - 1)*(1 + h).

    A wrong limb, digit or key address gives an error of the order of Q_l, far
    above this bound.
    """
    params = make_params(FULL, 12, q_limbs, p_limbs)
    largest, bound = switching_error(params, limbs, alpha, seed=q_limbs * 100 + limbs * 10 + alpha)
    assert largest <= bound, f"error {largest} above the bound {bound}"


def test_key_addressed_by_l_fails():
    """A key laid out by l instead of the slot's Q does not switch."""
    q_limbs, p_limbs, limbs, alpha = 12, 4, 10, 4
    params = make_params(FULL, 12, q_limbs, p_limbs)

    def by_limbs(key):
        moved = key.copy()
        moved[:, :, limbs:limbs + p_limbs] = key[:, :, q_limbs:q_limbs + p_limbs]
        return moved

    largest, bound = switching_error(params, limbs, alpha, seed=7, key_layout=by_limbs)
    assert largest > 1000 * bound


def scheduled_keyswitch(params, source, alpha, key, table, slice_limbs=None, workspace=None,
                        record_start_factors=False):
    """The task order of agt_ksw, with every constant taken from the table.

    Own-limb products are added during ModDown, ModDown converts with negated
    factors, and the finishing pass is MODSWITCH, (a - b*c2)*c0, or MULC by P^-1
    where no digit wrote the accumulator limb. With slice_limbs, conversions run
    in input slices of that size. A TASK_BCONV of a slice names value
    64r + s of record r, with s the slice's first input, and takes factor i
    from value 64r + s + i. workspace gives the accumulators' initial contents
    (random for a dirty ADDR5), and the first write of a limb stores instead of
    adding, so those contents never reach a result. record_start_factors takes
    the factors from the record's start instead, the rule before the fix.
    """
    limbs, size = source.shape
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    slot_limbs = list(range(limbs)) + list(range(q_limbs, q_limbs + p_limbs))
    consts = [params.consts[m] for m in slot_limbs]
    modulus = [c["q"] for c in consts]
    records = table_records(limbs, alpha, p_limbs)

    def value(record, index):
        assert 0 <= index < 64
        return int(table[64 * record + index])

    def transform(rows, positions, inverse=False):
        moduli = [modulus[m] for m in positions]
        if inverse:
            return intt(rows, moduli, [consts[m]["psi_inv"] for m in positions])
        return ntt(rows, moduli, [consts[m]["psi"] for m in positions])

    def convert(scaled, record_of, outputs, inputs):
        """TASK_BCONVs over the inputs of one slice, consecutive from input inputs[0]."""
        offset = 0 if record_start_factors else inputs[0]
        rows = []
        for m in outputs:
            q = np.uint64(modulus[m])
            total = np.zeros(size, dtype=np.uint64)
            for i, t in enumerate(inputs):
                total = (total + mul_mod(scaled[t], value(record_of(m), offset + i), q)) % q
            rows.append(total)
        return transform(np.stack(rows), outputs)

    def slices(count):
        step = slice_limbs or count
        return [range(start, min(start + step, count)) for start in range(0, count, step)]

    # ADDR5: accumulator c, limb m, with whatever it held before the job
    if workspace is None:
        workspace = np.zeros((2, limbs + p_limbs, size), dtype=np.uint64)
    accumulators = [[row.copy() for row in workspace[c]] for c in range(2)]
    written = [set(), set()]

    def store_or_add(component, m, row):
        """MUL or store on the first write of a limb, MAC or add after it."""
        q = np.uint64(modulus[m])
        acc = accumulators[component]
        acc[m] = (row + acc[m]) % q if m in written[component] else row
        written[component].add(m)

    digits = digit_limbs(limbs, alpha)
    for base, own in zip(records["digit"], digits):
        coefs = transform(source[list(own)], list(own), inverse=True)
        scaled = [mul_mod(row, value(base, t), modulus[m]) for t, (m, row) in
                  enumerate(zip(own, coefs))]
        outputs = [m for m in range(limbs + p_limbs) if m not in own]
        for inputs in slices(len(own)):
            converted = convert(scaled, lambda m: base + 1 + m, outputs, inputs)
            for m, row in zip(outputs, converted):
                q = np.uint64(modulus[m])
                for component in range(2):
                    product = mul_mod(row, key[digits.index(own), component][slot_limbs[m]], q)
                    store_or_add(component, m, product)

    down = records["down"]
    special = list(range(limbs, limbs + p_limbs))
    digit_of = {i: j for j, own in enumerate(digits) for i in own}
    results = []
    for component in range(2):
        acc = accumulators[component]
        assert all(m in written[component] for m in special)
        coefs = transform(np.stack([acc[m] for m in special]), special, inverse=True)
        scaled = [mul_mod(row, value(down, k), modulus[m]) for k, (m, row) in
                  enumerate(zip(special, coefs))]
        pieces = slices(p_limbs)
        for inputs in pieces[:-1]:
            # A slice before the last stores or adds its -conv into the accumulator
            partial = convert(scaled, lambda i: down + 4 + i, list(range(limbs)), inputs)
            for i in range(limbs):
                store_or_add(component, i, partial[i])
        negated = convert(scaled, lambda i: down + 4 + i, list(range(limbs)), pieces[-1])
        out = np.empty((limbs, size), dtype=np.uint64)
        for i in range(limbs):
            q = np.uint64(modulus[i])
            own_key = key[digit_of[i], component][i]
            w = (mul_mod(source[i], own_key, q) + negated[i]) % q
            c0 = value(down + 1, i)
            if i in written[component]:
                # MODSWITCH, (acc - w*c2)*c0 with c2 = q - 1
                shifted = mul_mod(w, value(down + 3, i), q)
                out[i] = mul_mod((acc[i] + q - shifted) % q, c0, q)
            else:
                # MULC, w*c0, and the accumulator limb is not read
                out[i] = mul_mod(w, c0, q)
        results.append(out)
    return results


SCHEDULE_SHAPES = [
    # q_limbs, p_limbs, limbs, alpha, slice_limbs
    pytest.param(8, 4, 7, 4, None, id="dnum2_short"),
    pytest.param(9, 3, 9, 3, None, id="dnum3"),
    pytest.param(6, 6, 6, 6, None, id="dnum1"),
    pytest.param(8, 8, 8, 8, None, id="dnum1_use_case_1"),
    pytest.param(12, 4, 4, 4, None, id="dnum3_one_digit_left"),
    pytest.param(12, 4, 3, 4, None, id="dnum3_short_one_digit"),
    pytest.param(6, 6, 6, 6, 4, id="dnum1_sliced"),
    pytest.param(6, 6, 6, 6, 2, id="dnum1_three_slices"),
    pytest.param(8, 5, 8, 4, 3, id="dnum2_sliced"),
    pytest.param(12, 4, 3, 4, 2, id="dnum3_one_digit_sliced"),
]


def schedule_case(q_limbs, p_limbs, limbs, alpha, seed):
    params = make_params(FULL, 12, q_limbs, p_limbs)
    rng = np.random.default_rng(seed)
    size = 1 << params.log_n
    moduli = np.array([params.consts[m]["q"] for m in range(q_limbs + p_limbs)],
                      dtype=np.uint64)[:, None]
    key = rng.integers(0, 1 << 62, (-(-q_limbs // alpha), 2, q_limbs + p_limbs, size),
                       dtype=np.uint64) % moduli
    source = random_limbs(rng, params, limbs)
    source[:, 0] = moduli[:limbs, 0] - 1
    dirty = rng.integers(0, 1 << 36, (2, limbs + p_limbs, size), dtype=np.uint64)
    return params, key, source, dirty


@pytest.mark.parametrize("dirty_workspace", [False, True], ids=["clean", "dirty"])
@pytest.mark.parametrize("q_limbs, p_limbs, limbs, alpha, slice_limbs", SCHEDULE_SHAPES)
def test_schedule_arithmetic_matches_model(q_limbs, p_limbs, limbs, alpha, slice_limbs,
                                           dirty_workspace):
    """agt_ksw's reordered arithmetic gives the model's result bit for bit.

    With a dirty workspace ADDR5 starts with random 36-bit words, which the job
    must never read before it has written them.
    """
    params, key, source, dirty = schedule_case(q_limbs, p_limbs, limbs, alpha, limbs)
    expected = keyswitch(params, source, alpha, key)
    table = constant_table(params, limbs, alpha)
    assert len(table) % (1 << params.log_n) == 0
    seen = scheduled_keyswitch(params, source, alpha, key, table, slice_limbs,
                               workspace=dirty if dirty_workspace else None)
    for component in range(2):
        assert np.array_equal(seen[component], expected[component])


def test_sliced_factors_from_record_start_fail():
    """A slice that takes its factors from the record's start gives a wrong result."""
    params, key, source, _ = schedule_case(6, 6, 6, 6, 1)
    expected = keyswitch(params, source, 6, key)
    table = constant_table(params, 6, 6)
    seen = scheduled_keyswitch(params, source, 6, key, table, 3, record_start_factors=True)
    assert not np.array_equal(seen[0], expected[0])


def test_fast_convert_definition():
    """z_j = x + u*Q' modulo p_j with u in [0, l), from exact integers."""
    rng = np.random.default_rng(3)
    params = make_params(FULL, 12, 7)
    moduli = [c["q"] for c in params.consts[:7]]
    source, targets = moduli[:4], moduli[4:]
    values = np.stack([rng.integers(0, q, 64, dtype=np.uint64) for q in source])
    values[:, 0] = [q - 1 for q in source]
    values[:, 1] = 0
    converted = fast_convert(values, source, targets)
    product = prod(source)
    exact = crt_centred(values, source)
    for column, centred in enumerate(exact):
        x = centred % product
        for row, p in enumerate(targets):
            lifts = [(x + u * product) % p for u in range(len(source))]
            assert int(converted[row, column]) in lifts


@pytest.mark.parametrize("q_limbs, p_limbs, limbs, alpha", [
    (12, 4, 13, 4), (12, 4, 0, 4), (12, 3, 12, 4), (21, 5, 21, 5)])
def test_shape_rules(q_limbs, p_limbs, limbs, alpha):
    with pytest.raises(ValueError):
        check_shape(q_limbs, p_limbs, limbs, alpha)


def test_largest_shape_runtime():
    """N = 2^16, 48 limbs, dnum 3 with random operands runs in under a minute."""
    log_n, q_limbs, p_limbs, alpha = 16, 48, 16, 16
    params = make_params(FULL, log_n, q_limbs, p_limbs)
    rng = np.random.default_rng(11)
    size = 1 << log_n
    moduli = np.array([params.consts[m]["q"] for m in range(q_limbs + p_limbs)],
                      dtype=np.uint64)[:, None]
    key = rng.integers(0, 1 << 62, (3, 2, q_limbs + p_limbs, size), dtype=np.uint64) % moduli
    source = random_limbs(rng, params, q_limbs)
    # Processor time of this process, so that other jobs on the machine do not count
    start = time.process_time()
    first, second = keyswitch(params, source, alpha, key)
    elapsed = time.process_time() - start
    print(f"KSW_MODEL_SECONDS {elapsed:.1f}")
    assert first.shape == second.shape == (q_limbs, size)
    assert np.all(first < moduli[:q_limbs]) and np.all(second < moduli[:q_limbs])
    assert elapsed < 60


def test_budget_of_target_shape():
    """The schedule's budget at the target shape, with its unit totals checked by hand."""
    import ksw_budget

    build = ksw_budget.BUILDS["full"]
    shape = ksw_budget.Shape(log_n=16, limbs=48, alpha=16, special=16, latency=200)
    peak = ksw_budget.Rates(ntt_forward=1, ntt_inverse=1, bconv=1, alu=1, load={200: 1},
                            stream={200: 1})
    result = ksw_budget.evaluate(build, shape, rates=peak)
    busy = result["unit_busy"]
    assert busy["ntt"] == pytest.approx(320 * 4096)
    assert busy["bconv"] == pytest.approx(5 * 12 * 16 * 1024)
    assert busy["alu"] == pytest.approx((3 * (96 + 16) + 2 * (16 + 96)) * 2048)
    # 816 limbs of data and the one-limb constant table
    assert result["plan"].counts["limb_reads"] == 817
    assert busy["rd"] == pytest.approx(817 * 1152)
    assert sum(result["products"].values()) == 456_130_560
    print(f"KSW_BUDGET_UTILIZATION rates=peak {100 * result['utilization']:.1f}%")
    assert result["utilization"] >= 0.70


@pytest.mark.parametrize("transform_rate", [None, 0.98])
def test_budget_at_measured_rates(transform_rate):
    """The target shape at the measured unit rates, and with the transform at 98%.

    Limb loads read at the load stream's rate and the passes' key, accumulator and
    source streams at the rate of two pass streams in step. The budget must show
    73% here, which leaves room for the RTL's own losses against the 70% target.
    """
    import dataclasses

    import ksw_budget

    build = ksw_budget.BUILDS["full"]
    shape = ksw_budget.Shape(log_n=16, limbs=48, alpha=16, special=16, latency=200)
    rates = ksw_budget.MEASURED["full"]
    if transform_rate is not None:
        rates = dataclasses.replace(rates, ntt_forward=transform_rate, ntt_inverse=transform_rate)
    result = ksw_budget.evaluate(build, shape, rates=rates)
    busy = result["unit_busy"]
    # Every phase inverse transforms 16 inputs and forward transforms 48 outputs
    assert busy["ntt"] == pytest.approx(80 * 4096 / rates.ntt_inverse
                                        + 240 * 4096 / rates.ntt_forward)
    assert busy["bconv"] == pytest.approx(5 * 12 * 16 * 1024 / rates.bconv)
    # Loads are the table, 16 source limbs per digit and 16 special limbs per ModDown,
    # and the other 736 limbs are read by pass streams
    assert busy["rd"] == pytest.approx(81 * 1152 / rates.load[200]
                                       + 736 * 1152 / rates.stream[200])
    print(f"KSW_BUDGET_UTILIZATION transform={100 * rates.ntt_forward:.2f}% "
          f"loads={100 * rates.load[200]:.1f}% streams={100 * rates.stream[200]:.1f}% "
          f"{100 * result['utilization']:.1f}%")
    assert result["utilization"] >= 0.73


@pytest.mark.parametrize("build_name", ["full", "small"])
@pytest.mark.parametrize("dnum", [1, 2, 3, 4])
def test_budget_slot_pool_never_deadlocks(build_name, dnum):
    """Every largest shape schedules to the end within the job's 32 landing slots per port.

    The pool is shared by the limb loads and the read streams of the ALU passes,
    with at most two passes open. Schedule.run raises on a deadlock and on an
    over-committed pool.
    """
    import ksw_budget

    build = ksw_budget.BUILDS[build_name]
    alpha = -(-build.q_limbs // dnum)
    shape = ksw_budget.Shape(build.log_n_max, build.q_limbs, alpha, alpha, 200)
    result = ksw_budget.evaluate(build, shape)
    schedule = result["plan"].schedule
    assert schedule.low["slots"] >= 0
    assert schedule.pools == schedule.capacity
    caps = 2 * ksw_budget.PASS_SLOTS + ksw_budget.LOAD_SLOTS
    assert caps <= build.read_slots
    assert all(t.start is not None for t in schedule.tasks)


def test_budget_pass_open_until_write_stream_ends():
    """A pass's streams open only after the pass two before it has ended its write stream.

    A job slot has stream ids for two open passes, and a write stream's id is free
    only once its last B response has returned, after the pass has completed.
    """
    import ksw_budget

    build = ksw_budget.BUILDS["full"]
    shape = ksw_budget.Shape(log_n=16, limbs=48, alpha=16, special=16, latency=200)
    plan = ksw_budget.evaluate(build, shape)["plan"]
    spans = plan.pass_spans
    assert len(spans) == 3 * 96 + 2 * 96
    for (first_read, _), (_, closing) in zip(spans[2:], spans):
        if first_read is not None:
            assert first_read.start >= closing.end


def test_budget_issue_waits_for_open_streams():
    """A pass issued to the in-order ALU before its streams open costs the target shape.

    In ModDown the NTT runs ahead of the ALU, so a pass whose scratchpad operand is
    ready would reach the head of agt_alu while its streams wait for the pass two
    before it, ahead of a pass whose data has landed.
    """
    import ksw_budget

    build = ksw_budget.BUILDS["full"]
    shape = ksw_budget.Shape(log_n=16, limbs=48, alpha=16, special=16, latency=200)
    fixed = ksw_budget.evaluate(build, shape)
    early = ksw_budget.evaluate(build, shape, issue_on_inputs=True)
    print(f"KSW_BUDGET_ISSUE open={fixed['total']:.0f} inputs={early['total']:.0f}")
    assert early["total"] > fixed["total"] + 10_000
    assert fixed["utilization"] >= 0.70


def test_budget_streams_open_before_pass_issue():
    """The streams of a pass open while its producer runs, before the pass is issued.

    A kill or fault in that window leaves streams that no pass will pull, which is
    why agt_ksw discards the streams of open passes it has not issued. Every pass
    of the target shape has such a window, and together they cover most of the job.
    """
    import ksw_budget

    build = ksw_budget.BUILDS["full"]
    shape = ksw_budget.Shape(log_n=16, limbs=48, alpha=16, special=16, latency=200)
    result = ksw_budget.evaluate(build, shape)
    tasks = {task.name: task for task in result["plan"].schedule.tasks}
    windows = []
    for name, task in tasks.items():
        if name.endswith(".issue"):
            first_read = tasks.get(name[:-len("issue")] + "rd0")
            if first_read is not None and first_read.start < task.start:
                windows.append((first_read.start, task.start))
    assert len(windows) == 3 * 96 + 2 * 96
    covered = 0
    reach = 0
    for start, end in sorted(windows):
        covered += max(0, end - max(start, reach))
        reach = max(reach, end)
    print(f"KSW_BUDGET_KILL_WINDOW {100 * covered / result['total']:.1f}%")
    assert covered > result["total"] / 2


@pytest.mark.parametrize("build_name, others", [("full", 0), ("full", 1), ("full", 2),
                                                ("full", 3), ("small", 0), ("small", 1)])
def test_budget_caps_beside_other_job_slots(build_name, others):
    """The KEYSWITCH's caps leave every other job slot's load stream its base limit.

    The limits on a port add up to at most its 32 slots, as the read slot protocol
    requires, and the schedule still runs to its end. The target shape meets 70%
    only while at most one other job slot streams.
    """
    import ksw_budget

    build = ksw_budget.BUILDS[build_name]
    pass_slots = ksw_budget.pass_slots_beside(build, others)
    limits = (ksw_budget.OPEN_PASSES * pass_slots + ksw_budget.LOAD_SLOTS
              + others * build.base_limit)
    assert limits <= build.read_slots
    alpha = -(-build.q_limbs // 3)
    shape = ksw_budget.Shape(build.log_n_max, build.q_limbs, alpha, alpha, 200)
    result = ksw_budget.evaluate(build, shape, pass_slots=pass_slots)
    schedule = result["plan"].schedule
    assert all(t.start is not None for t in schedule.tasks)
    assert schedule.pools == schedule.capacity
    print(f"KSW_BUDGET_BESIDE build={build_name} others={others} caps={pass_slots} "
          f"{100 * result['utilization']:.1f}%")
    if build_name == "full":
        assert (result["utilization"] >= 0.70) == (others <= 1)


# The KEYSWITCH shapes of the top-level tests and l = 8 at dnum 1, (log N, l, alpha, K),
# with None for the build's largest N. The first four deadlocked while the last digit's
# last group, which holds special limbs, waited for ModDown.
SMALL_SHAPES = [(12, 4, 4, 4), (12, 4, 2, 2), (12, 3, 4, 4), (12, 8, 8, 8), (12, 6, 2, 3),
                (12, 8, 2, 2), (12, 4, 2, 3), (12, 10, 4, 4), (12, 6, 4, 4), (12, 12, 3, 4),
                (12, 5, 4, 4), (12, 11, 4, 4), (None, 2, 24, 24)]


@pytest.mark.parametrize("build_name", ["full", "small"])
@pytest.mark.parametrize("log_n, limbs, alpha, special", SMALL_SHAPES)
def test_budget_small_shapes_never_deadlock(build_name, log_n, limbs, alpha, special):
    """Small shapes schedule to the end, and every buffer and slot is returned."""
    import ksw_budget

    build = ksw_budget.BUILDS[build_name]
    shape = ksw_budget.Shape(log_n or build.log_n_max, limbs, alpha, special, 200)
    result = ksw_budget.evaluate(build, shape)
    schedule = result["plan"].schedule
    assert all(t.start is not None for t in schedule.tasks)
    assert schedule.pools == schedule.capacity
    assert schedule.low["slots"] >= 0


@pytest.mark.parametrize("form", ["rtl", "rtl-down"])
@pytest.mark.parametrize("build_name", ["full", "small"])
@pytest.mark.parametrize("log_n, limbs, alpha, special",
                         SMALL_SHAPES + [(None, None, alpha, alpha) for alpha in (16, 24, 48)])
def test_budget_rtl_forms_never_deadlock(form, build_name, log_n, limbs, alpha, special):
    """The RTL's form of the schedule, with its thread slots and phase steps, runs to the end."""
    import ksw_budget

    build = ksw_budget.BUILDS[build_name]
    limbs = limbs or build.q_limbs
    alpha = min(alpha, limbs)
    shape = ksw_budget.Shape(log_n or build.log_n_max, limbs, alpha, max(special, alpha), 200)
    result = ksw_budget.evaluate(build, shape, form=form)
    schedule = result["plan"].schedule
    assert all(t.start is not None for t in schedule.tasks)
    assert schedule.pools == schedule.capacity
    assert schedule.low["slots"] >= 0
    assert schedule.low["threads"] >= 0


# KEYSWITCH in the block model


def program(model, slot, params):
    from agt_model import block as b
    from agt_model.host import slot_writes
    for address, data in slot_writes(slot, params):
        assert not model.apb_write(address, data)
    assert not model.apb_write(b.slot_reg(slot, b.SLOT_COMMIT), 1)


def run_jobs(model, ctx, descriptors, ring=0x7000_0000):
    """Queues descriptors on a context and ends each job, returning the job ends."""
    from agt_model import block as b
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_BASE_LO), ring)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_RING_LOG2), 4)
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
    for entry, descriptor in enumerate(descriptors):
        model.memory.write(ring + 64 * entry, descriptor.encode())
    assert not model.apb_write(b.ctx_reg(ctx, b.CTX_TAIL), len(descriptors))
    ends = []
    while model.contexts[ctx].job is not None:
        ends.append(model.job_end(ctx))
    return ends


def keyswitch_setup(q_limbs, p_limbs, limbs, alpha, seed, fixed=None):
    from agt_model import block as b
    from agt_model.host import keyswitch_descriptor, keyswitch_layout, keyswitch_placements
    from agt_model.keys import SwitchingCase
    params = make_params(FULL, 12, q_limbs, p_limbs)
    case = SwitchingCase(params, alpha, seed)
    source = random_limbs(case.rng, params, limbs)
    addresses, _ = keyswitch_layout(params, limbs, alpha, 0x1000_0000, fixed=fixed)
    model = b.BlockModel(FULL)
    program(model, 0, params)
    for address, rows in keyswitch_placements(params, limbs, alpha, addresses, source, case.key):
        model.memory.write_limbs(address, rows)
    return model, params, case, source, keyswitch_descriptor(limbs, alpha, addresses)


@pytest.mark.parametrize("in_place", [None, "destination0", "destination1"])
@pytest.mark.parametrize("q_limbs, p_limbs, limbs, alpha", [(4, 2, 4, 2), (12, 4, 10, 4)])
def test_block_model_keyswitch(q_limbs, p_limbs, limbs, alpha, in_place):
    """The block runs KEYSWITCH with the key from memory, in place or not, and decrypts."""
    from agt_model import desc as d
    fixed = {in_place: 0x1000_0000} if in_place else None
    model, params, case, source, descriptor = keyswitch_setup(q_limbs, p_limbs, limbs, alpha,
                                                              limbs + alpha, fixed)
    if in_place:
        assert descriptor.addr[0] == descriptor.addr[2 if in_place == "destination0" else 3]
    (end,) = run_jobs(model, 1, [descriptor])
    assert d.decode_status(end.status)["code"] == d.CODE_DONE
    expected = keyswitch(params, source, alpha, case.key)
    first = model.memory.read_limbs(descriptor.addr[2], 12, limbs)
    second = model.memory.read_limbs(descriptor.addr[3], 12, limbs)
    assert np.array_equal(first, expected[0]) and np.array_equal(second, expected[1])
    assert case.error(source, first, second) <= case.bound(limbs)
    workspace = (descriptor.addr[5], descriptor.addr[5] + 2 * (limbs + p_limbs) * 18 * 1024)
    assert workspace in end.ignore


def test_block_model_key_read_error():
    """SLVERR on a key block gives READ at that block, destinations left out of the compare."""
    from agt_model import desc as d
    model, params, _, _, descriptor = keyswitch_setup(12, 4, 10, 4, 5)
    step = 18 * 1024
    block = descriptor.addr[4] + (2 * 1 + 1) * 16 * step + 12 * step + 3 * 1024
    model.data_errors.append((block, block + 1024, "read"))
    (end,) = run_jobs(model, 1, [descriptor])
    status = d.decode_status(end.status)
    assert (status["code"], status["cause"]) == (d.CODE_FAULT, d.CAUSE_READ)
    assert model.contexts[1].fault_addr == block
    assert (descriptor.addr[2], descriptor.addr[2] + 10 * step) in end.ignore

    # A key limb of the unread range past l gives no fault
    model, params, _, _, descriptor = keyswitch_setup(12, 4, 10, 4, 5)
    block = descriptor.addr[4] + 11 * step
    model.data_errors.append((block, block + 1024, "read"))
    (end,) = run_jobs(model, 1, [descriptor])
    assert d.decode_status(end.status)["code"] == d.CODE_DONE


def keyswitch_check_cases():
    """Descriptor changes and the cause of the Job checks and the KEYSWITCH operand ranges.

    Slot Q = 12, K = 4 at N = 2^12, l = 10, alpha = 4. Lengths are written out
    here from the specification: LB = 18 KiB, T = ceil(64*(3*15 + 14)/4096) = 1.
    """
    from agt_model import desc as d
    step = 18 * 1024
    lengths = [10 * step, 1 * step, 10 * step, 10 * step, 2 * 3 * 16 * step, 2 * 14 * step]
    region = 1 << 24
    base = [0x1_0000_0000 + region * index for index in range(6)]
    cases = [("good", {}, d.CAUSE_NONE), ("limbs_q", {"limbs": 12}, d.CAUSE_NONE),
             ("limbs_zero", {"limbs": 0}, d.CAUSE_FIELD),
             ("limbs_over_q", {"limbs": 13}, d.CAUSE_FIELD),
             ("alpha_zero", {"alpha": 0}, d.CAUSE_FIELD),
             ("alpha_over_k", {"alpha": 5}, d.CAUSE_FIELD),
             ("alpha_dnum4", {"alpha": 3}, d.CAUSE_NONE),
             ("alpha_dnum5", {"alpha": 2}, d.CAUSE_FIELD),
             ("flags", {"flags": 1}, d.CAUSE_FIELD),
             ("galois", {"galois": 1 << 31}, d.CAUSE_FIELD),
             ("field_over_align", {"flags": 1, 1: base[1] + 0x200}, d.CAUSE_FIELD),
             ("align_over_overlap", {5: base[0] + 0x40}, d.CAUSE_ALIGN)]
    for index in range(6):
        cases.append((f"align{index}", {index: base[index] + 0x200}, d.CAUSE_ALIGN))
        cases.append((f"high{index}", {index: base[index] | 1 << 48}, d.CAUSE_ALIGN))
    names = ["source", "table", "destination0", "destination1", "key", "workspace"]
    pairs = [(5, 0), (5, 1), (5, 4), (5, 2), (5, 3), (2, 3), (2, 4), (3, 4), (2, 1), (3, 1)]
    for first, second in pairs:
        label = f"{names[first]}_{names[second]}"
        # First's start in second's last block, then second's start in first's last block
        cases.append((f"overlap_{label}_end", {first: base[second] + lengths[second] - 1024},
                      d.CAUSE_FIELD))
        cases.append((f"overlap_{label}_start", {first: base[second] - lengths[first] + 1024},
                      d.CAUSE_FIELD))
        cases.append((f"touch_{label}", {first: base[second] + lengths[second]}, d.CAUSE_NONE))
    cases += [("in_place0", {2: base[0]}, d.CAUSE_NONE), ("in_place1", {3: base[0]}, d.CAUSE_NONE),
              ("partial_source", {2: base[0] + step}, d.CAUSE_NONE),
              ("key_tail_past_l", {5: base[4] + lengths[4] - 1024}, d.CAUSE_FIELD)]
    return base, cases


@pytest.mark.parametrize("name", [case[0] for case in keyswitch_check_cases()[1]])
def test_keyswitch_checks(name):
    from agt_model import block as b
    from agt_model import desc as d
    base, cases = keyswitch_check_cases()
    _, changes, cause = next(case for case in cases if case[0] == name)
    descriptor = d.Descriptor(opcode=d.OP_KEYSWITCH, limbs=10, alpha=4, addr=list(base))
    for field_name, value in changes.items():
        if isinstance(field_name, int):
            descriptor.addr[field_name] = value
        else:
            setattr(descriptor, field_name, value)
    slot = b.Slot(b.ParamSet(96, 12, 12, 4), b.ParamSet(96))
    slot.valid = True
    seen, address = b.BlockModel(FULL)._check(descriptor, slot)
    assert seen == cause
    if cause == d.CAUSE_ALIGN:
        index = next(key for key in changes if isinstance(key, int))
        assert address == descriptor.addr[index]
    else:
        assert address == 0
