"""Acceptance of relinearization and rotation, and of fault containment in mid KEYSWITCH."""

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import (bconv_table, galois_conjugation, keyswitch_descriptor,
                            keyswitch_layout, keyswitch_table, make_params)
from agt_model.keys import crt_centred, evaluate, make_key, noise_bound, small_error, ternary
from agt_model.memory import BLOCK_BYTES, limb_bytes
from agt_model.ring import intt, mul_mod
from ksw_tests import (KILL_POINT, PHASE_DOUT_FIRST, KeyBuilder, Stream, Watch,
                       check_destinations, check_kill_requests, decryption_check,
                       key_error_block, keyswitch_cycles, kill_write, mid_job_keyswitch,
                       phase_cycles, serialize_apb, spec_lengths, stop_bound, wait_phase,
                       wait_victim)
from ops_tests import RING_LOG2, descriptor, outcome_failures, prepare, ring_base, settle

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT / "dv" / "model") not in sys.path:
    sys.path.insert(0, str(ROOT / "dv" / "model"))
import ksw_budget  # noqa: E402

# Simulated-time backstop; each sequence has its own watchdog in cycles
TIMEOUT_US = 4_000_000

# Ciphertexts of use case 1, (log N, Q, K, alpha, l)
CIPHER_SHAPE = (12, 8, 3, 3, 8)
LATENCY = 200
SCALE = 1 << 30
MESSAGE_BOUND = 8

# Rotation steps k of g = 5^k; negative steps rotate the other way
ROTATION_STEPS = (1, 2, 7, -1, -3)
CONJUGATION = "conjugation"


# Host side: integer polynomials, encryption and decryption


def negacyclic(first, second):
    """Product of two small integer polynomials modulo X^N + 1."""
    size = len(first)
    full = np.convolve(np.asarray(first, dtype=np.int64), np.asarray(second, dtype=np.int64))
    result = full[:size].copy()
    result[:size - 1] -= full[size:]
    return result


def automorphism(poly, element):
    """a(X) to a(X^g) by the index rule of the specification."""
    size = len(poly)
    result = np.zeros(size, dtype=np.int64)
    for index, value in enumerate(np.asarray(poly, dtype=np.int64)):
        target = element * index % (2 * size)
        if target < size:
            result[target] = value
        else:
            result[target - size] = -value
    return result


def slots(poly):
    """Values at the roots zeta^(5^j), j < N/2, with zeta = exp(i*pi/N)."""
    size = len(poly)
    twist = np.exp(1j * np.pi * np.arange(size) / size)
    values = size * np.fft.ifft(np.asarray(poly, dtype=np.float64) * twist)
    return values[[(pow(5, j, 2 * size) - 1) // 2 for j in range(size // 2)]]


def moduli(params, limbs):
    return [params.consts[limb]["q"] for limb in range(limbs)]


def round_div(value, divisor):
    return (2 * value + divisor) // (2 * divisor)


class Keys:
    """One secret, encryption under it, and the phase of a ciphertext, for l limbs."""

    def __init__(self, params, limbs, alpha, seed):
        self.params = params
        self.limbs = limbs
        self.alpha = alpha
        self.rng = np.random.default_rng(seed)
        self.size = 1 << params.log_n
        self.secret = ternary(self.rng, self.size)
        self.secret_eval = evaluate(self.secret, params, range(limbs))
        self.column = np.array(moduli(params, limbs), dtype=np.uint64)[:, None]

    def switching_key(self, from_secret):
        """Key from an integer secret to this secret, over every slot limb."""
        return make_key(self.rng, self.params, self.alpha, from_secret, self.secret)

    def message(self):
        return self.rng.integers(-MESSAGE_BOUND, MESSAGE_BOUND + 1, self.size)

    def encrypt(self, plain):
        """(c0, c1) in the evaluation domain with c0 + c1*s = plain + e, and plain + e."""
        column = self.column
        uniform = np.stack([self.rng.integers(0, int(q), self.size, dtype=np.uint64)
                            for q in column[:, 0]])
        noisy = np.asarray(plain, dtype=np.int64) + small_error(self.rng, self.size)
        body = (evaluate(noisy, self.params, range(self.limbs))
                + column - mul_mod(uniform, self.secret_eval, column)) % column
        return body, uniform, noisy

    def phase(self, first, second, expected_eval=None):
        """Centred c0 + c1*s, or its distance from an expected evaluation-domain value."""
        column = self.column
        value = (np.asarray(first, dtype=np.uint64)
                 + mul_mod(second, self.secret_eval, column)) % column
        if expected_eval is not None:
            value = (value + column - expected_eval) % column
        consts = self.params.consts[:self.limbs]
        coefs = intt(value, [c["q"] for c in consts], [c["psi_inv"] for c in consts])
        return crt_centred(coefs, [c["q"] for c in consts])

    def bound(self):
        return noise_bound(self.params, self.limbs, self.alpha,
                           int(np.count_nonzero(self.secret)))


def check_decryption(keys, addresses, expected_phase, scale, message, element=None):
    """The result must decrypt to the expected phase within the key-switch noise bound.

    Then the phase divided by the scale, rounded, must be the expected message
    coefficient by coefficient, and for a rotation or conjugation its slots must
    be the message's slots rotated or conjugated.
    """
    params = keys.params

    def run(memory):
        first = memory.read_limbs(addresses[0], params.log_n, keys.limbs)
        second = memory.read_limbs(addresses[1], params.log_n, keys.limbs)
        error = max(abs(v) for v in keys.phase(first, second, expected_phase))
        if error > keys.bound():
            return f"decryption error {error} above the noise bound {keys.bound()}"
        decoded = np.array([round_div(v, scale) for v in keys.phase(first, second)],
                           dtype=np.int64)
        wanted = message if element is None else automorphism(message, element)
        if not np.array_equal(decoded, wanted):
            wrong = int(np.count_nonzero(decoded != wanted))
            return f"{wrong} decrypted coefficients differ from the expected message"
        if element is not None:
            size = keys.size
            values = slots(message)
            if element == 2 * size - 1:
                rotated = np.conj(values)
            else:
                step = next(k for k in range(size // 2) if pow(5, k, 2 * size) == element)
                rotated = np.roll(values, -step)
            if not np.allclose(slots(decoded), rotated, atol=1e-6):
                return "decrypted slots differ from the message's slots rotated"
        return None
    return run


# Use case 1 plans: each sequence is one phase of jobs on one ring


class SequenceBuilder(KeyBuilder):
    """A plan builder for job sequences on ciphertexts, with the products of each sequence."""

    def __init__(self, build, seed):
        super().__init__(build, seed)
        self.plan.sequences = []

    def keyswitch_job(self, params, alpha, limbs, source, key):
        """A KEYSWITCH of a polynomial that an earlier job of the sequence writes."""
        base = self.region(params, limbs, alpha)
        addresses, _ = keyswitch_layout(params, limbs, alpha, base,
                                        gap=limb_bytes(params.log_n), fixed={"source": source})
        size = 1 << params.log_n
        self.plan.placements += [(addresses[1], keyswitch_table(params, limbs, alpha)),
                                 (addresses[4], np.asarray(key, dtype=np.uint64).reshape(-1, size))]
        return keyswitch_descriptor(limbs, alpha, addresses)

    def sequence(self, label, ctx, slot, jobs, check):
        """One phase of the given descriptors on one ring, the check on its last job."""
        self.new_phase({ctx: slot})
        for number, job in enumerate(jobs):
            last = number == len(jobs) - 1
            self.add(ctx, job, check=check if last else None,
                     name=f"{label} {d.OPCODE_NAMES[job.opcode]}")
        self.plan.sequences.append(label)


def cipher_setup(build, seed):
    builder = SequenceBuilder(build, seed)
    log_n, q_limbs, p_limbs, alpha, limbs = CIPHER_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs)
    slot = builder.slot(params)
    keys = Keys(params, limbs, alpha, seed)
    return builder, params, slot, keys


def relinearization_jobs(builder, params, keys):
    """Tensor product of two new ciphertexts by MUL and MAC, KEYSWITCH of d2, ADD into (d0, d1)."""
    log_n, _, _, alpha, limbs = CIPHER_SHAPE
    first_message, second_message = keys.message(), keys.message()
    a0, a1, first_phase = keys.encrypt(SCALE * first_message)
    b0, b1, second_phase = keys.encrypt(SCALE * second_message)
    a0, a1, b0, b1 = (builder.place(rows) for rows in (a0, a1, b0, b1))
    d0, d1, d2 = (builder.reserve(log_n, limbs) for _ in range(3))
    relin_key = keys.switching_key(negacyclic(keys.secret, keys.secret))
    switch = builder.keyswitch_job(params, alpha, limbs, d2, relin_key)
    out0, out1 = builder.reserve(log_n, limbs), builder.reserve(log_n, limbs)
    jobs = [descriptor(d.OP_MUL, limbs, a0, b0, d0),
            descriptor(d.OP_MUL, limbs, a0, b1, d1),
            descriptor(d.OP_MAC, limbs, a1, b0, d1),
            descriptor(d.OP_MUL, limbs, a1, b1, d2),
            switch,
            descriptor(d.OP_ADD, limbs, d0, switch.addr[2], out0),
            descriptor(d.OP_ADD, limbs, d1, switch.addr[3], out1)]
    expected = mul_mod(evaluate(first_phase, params, range(limbs)),
                       evaluate(second_phase, params, range(limbs)), keys.column)
    check = check_decryption(keys, (out0, out1), expected, SCALE * SCALE,
                             negacyclic(first_message, second_message))
    return jobs, check


def relinearize_plan(build):
    builder, params, slot, keys = cipher_setup(build, 801)
    jobs, check = relinearization_jobs(builder, params, keys)
    builder.sequence("relinearization", 1, slot, jobs, check)
    return builder.plan


def rotation_elements(log_n):
    two_n = 2 << log_n
    elements = [(f"rotation k={step}", pow(5, step, two_n)) for step in ROTATION_STEPS]
    return elements + [(CONJUGATION, galois_conjugation(log_n))]


def rotation_jobs(builder, params, keys, c0, c1, phase, message, element):
    """AUTOMORPHISM of both parts of (c0, c1), KEYSWITCH of c1, ADD."""
    log_n, _, _, alpha, limbs = CIPHER_SHAPE
    rotated0, rotated1 = builder.reserve(log_n, limbs), builder.reserve(log_n, limbs)
    galois_key = keys.switching_key(automorphism(keys.secret, element))
    switch = builder.keyswitch_job(params, alpha, limbs, rotated1, galois_key)
    out0 = builder.reserve(log_n, limbs)
    jobs = [descriptor(d.OP_AUTOMORPHISM, limbs, c0, 0, rotated0, d.FLAG_EVAL, element),
            descriptor(d.OP_AUTOMORPHISM, limbs, c1, 0, rotated1, d.FLAG_EVAL, element),
            switch,
            descriptor(d.OP_ADD, limbs, rotated0, switch.addr[2], out0)]
    expected = evaluate(automorphism(phase, element), params, range(limbs))
    check = check_decryption(keys, (out0, switch.addr[3]), expected, SCALE, message, element)
    return jobs, check


def rotation_plan(build):
    """Rotations by 5^k and conjugation of one ciphertext."""
    builder, params, slot, keys = cipher_setup(build, 802)
    message = keys.message()
    c0, c1, phase = keys.encrypt(SCALE * message)
    c0, c1 = builder.place(c0), builder.place(c1)
    for label, element in rotation_elements(CIPHER_SHAPE[0]):
        jobs, check = rotation_jobs(builder, params, keys, c0, c1, phase, message, element)
        builder.sequence(label, 1, slot, jobs, check)
    return builder.plan


PLANS = {"uc1_relinearize": relinearize_plan, "uc1_rotate": rotation_plan}


# Multiplier utilization as the Architecture document's budgets count it


def useful_products(build_name, params, job):
    """Butterfly, conversion and ALU products of one job; ADD and AUTOMORPHISM have none."""
    size = 1 << params.log_n
    if job.opcode in (d.OP_MUL, d.OP_MAC):
        return job.limbs * size
    if job.opcode == d.OP_KEYSWITCH:
        shape = ksw_budget.Shape(params.log_n, job.limbs, job.alpha, params.p_limbs, LATENCY)
        return sum(ksw_budget.useful_products(ksw_budget.BUILDS[build_name], shape).values())
    return 0


async def run_sequence(env, plan, phase, label):
    """Submits one sequence with one doorbell and returns its cycles to the last status write."""
    for ctx, slot in phase.binds.items():
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), slot)
    ctx = phase.jobs[0].ctx
    ends_before = len(env.ends)
    tail = env.queue_jobs(ctx, [job.descriptor for job in phase.jobs])
    await env.write(b.ctx_reg(ctx, b.CTX_TAIL), tail)
    doorbell = env.cycle
    await settle(env, phase_cycles(env.build, plan, phase), label)
    ends = env.ends[ends_before:]
    cycles = max(end[3] for end in ends) - doorbell
    seen = [(end[0], end[1].entry, end[2] if end[2] is not None else end[1].status)
            for end in ends]
    for failure in outcome_failures(phase, seen, {ctx: tail}, env.memory):
        env.error(f"{label}: {failure}")
    if env.errors:
        raise AssertionError(f"{label}: {env.errors[0]}")
    return cycles


async def run_use_case(dut, name, seed):
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(LATENCY))
    build = env.build
    plan = PLANS[name](build)
    params = plan.slots[0]
    await prepare(env, plan)
    lanes = ksw_budget.BUILDS[build.name].lanes
    lines = []
    for label, phase in zip(plan.sequences, plan.phases):
        cycles = await run_sequence(env, plan, phase, label)
        products = sum(useful_products(build.name, params, job.descriptor) for job in phase.jobs)
        jobs = "+".join(d.OPCODE_NAMES[job.descriptor.opcode] for job in phase.jobs)
        lines.append(f"UC1_UTILIZATION build={build.name} sequence={label!r} "
                     f"N=2^{params.log_n} l={CIPHER_SHAPE[4]} alpha={CIPHER_SHAPE[3]} "
                     f"K={CIPHER_SHAPE[2]} latency={LATENCY} cycles={cycles} "
                     f"useful_products={products} lanes={lanes} "
                     f"utilization={100 * products / (lanes * cycles):.1f}% jobs={jobs}")
        env.log.info(lines[-1])
    for line in lines:
        print(line)
    await env.finish()


def run_on_model(build, plan):
    from ops_tests import run_on_model as run
    return run(build, plan)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def uc1_relinearize(dut):
    """Relinearization of a ciphertext product on one ring, decrypted to the product."""
    await run_use_case(dut, "uc1_relinearize", 811)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def uc1_rotate(dut):
    """Rotations by several 5^k and conjugation, each on one ring, decrypted to the rotation."""
    await run_use_case(dut, "uc1_rotate", 812)


# Use case 3: a key read error or a kill in mid KEYSWITCH while another context streams


# Cycles for the stream's last jobs and the largest partition's job
RECOVERY_BUDGET = 400000

# Kills at a fraction of the clean run, as ksw_kill, while the first DOUT streams keys,
# and at the AR that takes the key reads past half of the clean run's
DOUT_DELAY = 200
KEYS_MIDDLE = "middle of the key reads"
KILL_POINTS = [(f"{KILL_POINT} of the job", "fraction", KILL_POINT),
               ("first DOUT", "phase", PHASE_DOUT_FIRST),
               (KEYS_MIDDLE, "keys", None)]


class Requests:
    """Every AR and AW that the memory accepts, with its cycle, on every port."""

    def __init__(self, env):
        self.env = env
        self.log = []
        self.on_write = None
        for port in env.ports:
            self._wrap(port)

    def _wrap(self, port):
        check = port._check_request

        def logged(kind, request):
            address, size = check(kind, request)
            self.log.append((self.env.cycle, kind, port.port, address, size))
            if kind == "aw" and self.on_write is not None:
                self.on_write(address, size)
            return address, size
        port._check_request = logged

    def touching(self, ranges, start, end):
        """Requests in the cycles [start, end) that meet any of the ranges."""
        return [entry for entry in self.log if start <= entry[0] < end
                and any(low < entry[3] + entry[4] and entry[3] < high for low, high in ranges)]


def outstanding(env, ranges):
    """Reads and writes of the ranges that the memory has accepted and not yet answered."""
    found = []
    for port in env.ports:
        for read in port.reads:
            low, high = read["range"]
            if any(start < high and low < end for start, end in ranges):
                found.append(("read", port.port, low))
        for low, high in port.writes:
            if any(start < high and low < end for start, end in ranges):
                found.append(("write", port.port, low))
    return found


def largest_partition_job(builder, build):
    """A BCONV whose working set is the largest partition a job can have, 7168 of 7296 rows.

    At the build's largest N a limb takes 256 rows, and 19 source limbs, two groups
    of four outputs and a one-limb table make 28 limbs.
    """
    large = make_params(build, build.log_n_max, build.q_limbs, build.p_limbs, skip=1)
    slot = builder.slot(large)
    source = builder.place(builder.residues(large, 19))
    table = builder.place(bconv_table(large, 0, 19, build.q_limbs, 2))
    job = descriptor(d.OP_BCONV, 19, source, table, builder.reserve(build.log_n_max, 2),
                     galois=d.bconv_galois(0, build.q_limbs), alpha=2)
    rows = (19 + 8 + 1) * (1 << build.log_n_max) // build.row_width
    assert rows == 7168, rows
    return large, slot, job


async def containment(dut, seed, kind):
    """A kill or a key read error in mid KEYSWITCH leaves nothing of its context behind.

    The KEYSWITCH of ksw_tests' mid-job shape runs on context 1 while context 2
    keeps its ring filled with NTT, ADD and MUL jobs. After the faulted or killed
    job's status write, no read or write of its operands is outstanding or issued,
    nor a read of its ring until software re-enables it. A BCONV that needs the
    largest partition then runs on context 3, and the same KEYSWITCH runs exactly
    on a new source written by the host, so no data the first job read ahead can
    reach it.
    """
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    serialize_apb(env)
    build = env.build
    builder = KeyBuilder(build, seed)
    params, slot, plain, plain_slot, job = mid_job_keyswitch(builder)
    log_n, limbs, alpha = params.log_n, job.limbs, job.alpha
    stream = Stream(env, builder, plain, 2)
    _, large_slot, large_job = largest_partition_job(builder, build)
    plan = builder.plan
    await prepare(env, plan)
    await env.setup_ring(2, ring_base(2), log2=RING_LOG2, bind=plain_slot)
    await env.setup_ring(3, ring_base(3), log2=RING_LOG2, bind=large_slot)
    requests = Requests(env)
    watch = Watch(env)
    victim = 1
    await env.write(b.ctx_reg(victim, b.CTX_BIND), slot)
    budget = keyswitch_cycles(build, params, plan.phases[0].jobs[0])
    lengths = spec_lengths(log_n, params.q_limbs, params.p_limbs, alpha, limbs)
    # Each operand with the blocks a prefetch may run past its end
    operands = [(address, address + length + 16 * BLOCK_BYTES)
                for address, length in zip(job.addr, lengths)]
    ring = [(ring_base(victim), ring_base(victim) + (64 << RING_LOG2))]
    case = {"params": params, "job": job, "victim": victim, "operands": operands,
            "ring": ring, "budget": budget, "large_job": large_job, "watch": watch,
            "builder": builder, "slot": slot}
    stream.start()
    await ClockCycles(dut.clk_i, 2000)

    # Clean run, for the length and the kill point
    ends = len(env.ends)
    await env.submit(victim, [job])
    doorbell = env.cycle
    end = await wait_victim(env, victim, ends, budget, "clean run")
    length = end[3] - doorbell
    env.log.info("clean KEYSWITCH: %d cycles", length)

    # Key blocks in the order of their first AR, and the number of key ARs
    key = operands[4][0], operands[4][0] + lengths[4]
    key_reads = [entry[3] for entry in requests.touching([key], doorbell, end[3])
                 if entry[1] == "ar"]
    case["key"], case["key_reads"] = key, len(key_reads)
    key_blocks = list(dict.fromkeys(key_reads))
    if not key_blocks:
        raise AssertionError("the clean run read no key block")

    if kind == "kill":
        points = KILL_POINTS
    else:
        points = [("key read", "block", key_error_block(params, job)),
                  (KEYS_MIDDLE, "block", key_blocks[len(key_blocks) // 2])]
    for label, trigger, value in points:
        await contained_run(env, requests, case, kind, label, (trigger, value), length)
    stream.stop()
    await settle(env, RECOVERY_BUDGET, "the stream's last jobs")
    for port in env.ports:
        if port.reads or port.pending_b:
            env.error(f"port {port.port} has bursts outstanding after the run")
    await env.check_registers()
    await env.finish()


async def contained_run(env, requests, case, kind, label, point, length):
    """One faulted or killed KEYSWITCH, the checks after it, and the same job again.

    A kill lands at a fraction of the clean run's length, a few cycles after
    entry to a phase of the ksw_phase probe, or at the AR that takes the job's
    key reads past half of the clean run's. A key read error hits the given block.
    A failed check is kept and the next point still runs, so that one failing
    point does not hide the others, and the test fails at its end.
    """
    dut = env.dut
    trigger, value = point
    params, job, victim, operands, ring = (case["params"], case["job"], case["victim"],
                                           case["operands"], case["ring"])
    log_n, limbs = params.log_n, job.limbs
    budget = case["budget"]
    name = f"{kind} at {label}"

    # The status write of the job's entry takes a snapshot of what is outstanding
    context = env.model.contexts[victim]
    status_line = context.entry_address(context.tail)
    snapshot = {}

    def on_write(address, size):
        if address == status_line and "cycle" not in snapshot:
            snapshot["cycle"] = env.cycle
            snapshot["outstanding"] = outstanding(env, operands)
    requests.on_write = on_write

    block = 0
    if kind == "read":
        block = value
        env.error_ranges.append((block, block + BLOCK_BYTES, "read"))
    ends = len(env.ends)
    await env.submit(victim, [job])
    doorbell = env.cycle
    if kind == "kill":
        if trigger == "phase":
            await wait_phase(env, value, budget)
            await ClockCycles(dut.clk_i, DOUT_DELAY)
        elif trigger == "keys":
            low, high = case["key"]
            seen = []

            def half_of_keys(request_kind, address):
                if request_kind == "ar" and low <= address < high:
                    seen.append(address)
                return 2 * len(seen) >= case["key_reads"]
            await case["watch"].wait(half_of_keys, budget, name)
        else:
            await env.wait_busy(victim)
            await ClockCycles(dut.clk_i, max(1, int(value * length)))
        if env.model.contexts[victim].job is None:
            env.error(f"{name}: the KEYSWITCH ended before the kill")
        killed = await kill_write(env, victim)
    # A killed job must stop within the stop bound, taken here at 1,000 cycles of
    # memory latency and doubled, so a hung kill fails in minutes
    waited = 2 * stop_bound(env.build, 1000) if kind == "kill" else budget + RECOVERY_BUDGET
    end = await wait_victim(env, victim, ends, waited, name)
    requests.on_write = None
    status = d.decode_status(end[1].status)
    intended = (d.CODE_KILLED, d.CAUSE_KILL) if kind == "kill" else (d.CODE_FAULT, d.CAUSE_READ)
    if (status["code"], status["cause"]) != intended:
        env.error(f"{name}: status {status}, intended code and cause {intended}")
    if "cycle" not in snapshot:
        env.error(f"{name}: no status write of the victim's entry was seen")
    status_cycle = snapshot.get("cycle", end[3])
    for entry in snapshot.get("outstanding", []):
        env.error(f"{name}: {entry[0]} of 0x{entry[2]:x} on port {entry[1]} still outstanding "
                  f"at the status write")
    # The monitor must have seen the job's own requests and its descriptor fetch
    if not requests.touching(operands, doorbell, status_cycle):
        env.error(f"{name}: no request of the job's operands was seen before its status write")
    if not requests.touching(ring, doorbell, status_cycle):
        env.error(f"{name}: no read of the victim's ring was seen")
    after_kill = []
    if kind == "kill":
        after_kill = check_kill_requests(env, name, operands, killed, status_cycle)
    await ClockCycles(dut.clk_i, 64)
    await env.check_registers(contexts=[victim], slots=[case["slot"]])
    if kind == "read":
        low = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_LO))
        high = await env.read(b.ctx_reg(victim, b.CTX_FAULT_ADDR_HI))
        if low | high << 32 != block:
            env.error(f"{name}: FAULT_ADDR 0x{low | high << 32:x}, intended 0x{block:x}")
        env.error_ranges.clear()

    # The largest partition, on a third context, with the stream still running
    ends = len(env.ends)
    await env.submit(3, [case["large_job"]])
    large_submit = env.cycle
    large_end = await wait_victim(env, 3, ends, RECOVERY_BUDGET,
                                  f"largest partition after {name}")
    large_status = d.decode_status(large_end[1].status)
    if large_status["code"] != d.CODE_DONE:
        env.error(f"largest partition BCONV after the {name}: status {large_status}")

    # Nothing of the victim between its status write and its re-enable
    enabled = env.cycle
    for entry in requests.touching(ring, status_cycle + 1, enabled):
        env.error(f"{name}: {entry[1]} of the victim's ring 0x{entry[3]:x} at cycle "
                  f"{entry[0] - status_cycle} after its status write")
    if kind == "read":
        await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
        await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
    else:
        await env.write(b.ctx_reg(victim, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
        await env.write(b.ctx_reg(victim, b.CTX_CTRL), b.CTRL_ENABLE)
    resubmit = env.cycle
    late = requests.touching(operands, status_cycle + 1, resubmit)
    for entry in late[:8]:
        env.error(f"{name}: {entry[1]} of 0x{entry[3]:x} on port {entry[2]} at cycle "
                  f"{entry[0] - status_cycle} after the status write")

    # The same job again on a new source, exact, with the stream still running
    builder = case["builder"]
    source = builder.residues(params, limbs)
    env.place_limbs(job.addr[0], source)
    check = decryption_check(builder.case(params, job.alpha), source, job.addr)
    ends = len(env.ends)
    await env.submit(victim, [job])
    await wait_victim(env, victim, ends, 2 * budget, f"the job after the {name}")
    message = check(env.memory)
    if message:
        env.error(f"the job after the {name}: {message}")
    check_destinations(env, job, log_n, limbs, f"the job after the {name}")
    print(f"UC3_CONTAINMENT build={env.build.name} kind={kind} point={label!r} "
          f"clean_cycles={length} status_after={status_cycle - doorbell} "
          f"outstanding_at_status={len(snapshot.get('outstanding', []))} "
          f"after_kill={len(after_kill)} late_requests={len(late)} "
          f"largest_partition_cycles={large_end[3] - large_submit}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def uc3_key_error(dut):
    """SLVERR on a key read in mid KEYSWITCH, contained to its context."""
    await containment(dut, 821, "read")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def uc3_kill(dut):
    """A kill in mid KEYSWITCH, contained to its context."""
    await containment(dut, 822, "kill")
