"""Top-level tests of late scratchpad faults, table factors, aborted reads and the stop bound."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import ksw_tests
from agt_env import AxiProfile, Env, stall_pattern
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import bconv_table, galois_conjugation, make_params
from agt_model.memory import BLOCK_BYTES, limb_bytes
from ops_tests import (PLAIN_T, RING_LOG2, Builder, background, check_bconv, descriptor,
                       prepare, ring_base)
from ops_tests import phase_cycles as ops_phase_cycles
from ops_tests import run_phase as ops_run_phase

TIMEOUT_US = 400000
GLOBAL_IRQ_ECC_UNCORRECTABLE = 1 << 2

# Scratchpad read clients of agt_top
CLIENT_NTT = 0
CLIENT_STORE = 1
CLIENT_ALU = 2
CLIENT_AUTO = 3
CLIENT_BCONV = 4

VICTIM = 1
OTHER = 2
THIRD = 3


def late_ecc_jobs(builder, params, units):
    """One job per scratchpad read client, with the client whose last read is hit."""
    log_n = params.log_n

    def operand(count):
        return builder.place(builder.residues(params, count))

    def destination(count):
        return builder.reserve(log_n, count)

    jobs = []
    if "store" in units:
        first = operand(2)
        jobs.append(("store", CLIENT_STORE,
                     lambda: descriptor(d.OP_NTT, 2, first, 0, destination(2))))
    if "ntt" in units:
        first = operand(2)
        jobs.append(("ntt", CLIENT_NTT,
                     lambda: descriptor(d.OP_INTT, 2, first, 0, destination(2))))
    if "alu" in units:
        first, second = operand(2), operand(2)
        jobs.append(("alu", CLIENT_ALU,
                     lambda: descriptor(d.OP_MUL, 2, first, second, destination(2))))
    if "bconv" in units:
        first = operand(2)
        table = builder.place(bconv_table(params, 0, 2, 2, 3))
        jobs.append(("bconv", CLIENT_BCONV,
                     lambda: descriptor(d.OP_BCONV, 2, first, table, destination(3), alpha=3,
                                        galois=d.bconv_galois(0, 2))))
    if "auto" in units:
        first = operand(2)
        jobs.append(("auto", CLIENT_AUTO,
                     lambda: descriptor(d.OP_AUTOMORPHISM, 2, first, 0, destination(2),
                                        galois=galois_conjugation(log_n))))
    return jobs


async def wait_end(env, ctx, ends, budget, label):
    start = env.cycle
    while True:
        mine = [entry for entry in env.ends[ends:] if entry[0] == ctx]
        if mine:
            return mine[0]
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
        if env.cycle - start > budget:
            raise AssertionError(f"{label}: the job did not end within {budget} cycles")
        await ClockCycles(env.dut.clk_i, 8)


async def late_ecc(dut, seed, units):
    """A double-bit error on the last word that one unit or the store reads for a job.

    A clean run of each job counts the reads that its client makes for it. The same
    job then runs with the last of those reads hit, and must end with cause ECC and
    FAULT_ADDR zero, with ECC_UNCORRECTABLE counting the word. The job runs again
    exactly after the fault is cleared, and another context's jobs stay exact
    throughout.
    """
    dut.tb_ecc_arm_i.value = 0
    dut.tb_bounds_arm_i.value = 0
    dut.tb_ecc_read_arm_i.value = 0
    dut.tb_ecc_read_at_i.value = 0
    dut.tb_ecc_read_client_i.value = 0
    dut.tb_fault_ctx_i.value = VICTIM
    dut.tb_ecc_single_i.value = 0
    dut.tb_ecc_both_i.value = 0
    dut.tb_ecc_split_i.value = 0
    dut.tb_ecc_read_span_i.value = 0
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    builder = Builder(env.build, seed)
    params = make_params(env.build, 12, 3, 2, plain_t=PLAIN_T)
    slot = builder.slot(params)
    jobs = late_ecc_jobs(builder, params, units)
    background = (builder.place(builder.residues(params, 2)),
                  builder.place(builder.residues(params, 2)))
    await prepare(env, builder.plan)
    for ctx in (VICTIM, OTHER):
        await env.setup_ring(ctx, ring_base(ctx), log2=RING_LOG2, bind=slot)
    budget = 200000

    async def run(job, at, label):
        # The hook clears its count on a clock edge while disarmed
        dut.tb_ecc_read_arm_i.value = 0
        await ClockCycles(dut.clk_i, 2)
        dut.tb_ecc_read_at_i.value = at
        dut.tb_ecc_read_arm_i.value = 1
        ends = len(env.ends)
        await env.submit(OTHER, [descriptor(d.OP_ADD, 2, *background,
                                            builder.reserve(params.log_n, 2))])
        await env.submit(VICTIM, [job])
        model_job = env.model.contexts[VICTIM].job
        if model_job is None:
            raise AssertionError(f"{label}: the model has no job after the doorbell")
        if at:
            # The model cannot foresee a scratchpad error, so the test sets the cause
            model_job.cause, model_job.fault_addr = d.CAUSE_ECC, 0
            env.model.ignore += env.model.destination_ranges(model_job)
        end = await wait_end(env, VICTIM, ends, budget, label)
        reads = int(dut.tb_ecc_reads_o.value)
        fired = int(dut.tb_ecc_read_fired_o.value)
        dut.tb_ecc_read_arm_i.value = 0
        await wait_end(env, OTHER, ends, budget, label)
        return end, reads, fired

    for name, client, make in jobs:
        dut.tb_ecc_read_client_i.value = client
        _, reads, _ = await run(make(), 0, f"{name} clean")
        if reads == 0:
            raise AssertionError(f"{name}: client {client} made no read for the job")
        end, _, fired = await run(make(), reads, f"{name} read {reads} hit")
        if not fired:
            env.error(f"{name}: the read hook did not fire")
        status = d.decode_status(end[1].status)
        env.log.info("%s: read %d of client %d hit, status %s", name, reads, client, status)
        if (status["code"], status["cause"]) != (d.CODE_FAULT, d.CAUSE_ECC):
            env.error(f"{name}: status {status} after the last read of client {client} hit, "
                      f"intended cause ECC")
        await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_LO))
        await env.read(b.ctx_reg(VICTIM, b.CTX_FAULT_ADDR_HI))
        await env.read(b.ctx_reg(VICTIM, b.CTX_STATUS))
        env.model.global_irq_status |= GLOBAL_IRQ_ECC_UNCORRECTABLE
        count = await env.read(b.REG_ECC_UNCORRECTABLE, check=False)
        if count != 1:
            env.error(f"{name}: ECC_UNCORRECTABLE is {count}, intended 1")
        await env.write(b.REG_ECC_UNCORRECTABLE, 0)
        await env.write(b.REG_GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ECC_UNCORRECTABLE)
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_FAULT | b.IRQ_DONE)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
        await run(make(), 0, f"{name} after the fault")
        if env.errors:
            raise AssertionError(f"{name}: {env.errors[0]}")
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def late_ecc_store(dut):
    """A double-bit error on the last row of a job's last store."""
    await late_ecc(dut, 701, ("store",))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def late_ecc_units(dut):
    """A double-bit error on the last row that the last NTT, ALU, BCONV and automorphism task reads."""
    await late_ecc(dut, 702, ("ntt", "alu", "bconv", "auto"))


# Conversion factors at or above their modulus


def with_value(table, index, value):
    """A copy of a table with one value replaced, the value index counted over its limbs."""
    table = np.array(table, dtype=np.uint64)
    size = table.shape[1]
    table[index // size, index % size] = value
    return table


def factor_bconv_plan(build):
    """BCONV with a factor equal to its modulus, at 2^36 - 1, and in its second group.

    Each faulting job is followed by the same job with the right table, exact.
    """
    builder = Builder(build, 711)
    params = make_params(build, 12, 4, 4, plain_t=PLAIN_T)
    slot = builder.slot(params)
    record = b.TABLE_RECORD
    values = builder.residues(params, 2)
    source = builder.place(values)
    # (name, outputs, value index, value), outputs from limb 2 on
    cases = [("bconv_factor_at_modulus", 3, record * 1 + 0, params.consts[2]["q"]),
             ("bconv_factor_top", 3, record * 3 + 1, (1 << 36) - 1),
             ("bconv_factor_second_group", 5, record * 5 + 1, params.consts[6]["q"] + 1)]
    for name, outputs, index, value in cases:
        table = bconv_table(params, 0, 2, 2, outputs)
        bad_table = builder.place(with_value(table, index, value))
        good_table = builder.place(table)
        builder.new_phase({VICTIM: slot, OTHER: slot})
        galois = d.bconv_galois(0, 2)
        builder.add(VICTIM, descriptor(d.OP_BCONV, 2, source, bad_table,
                                       builder.reserve(12, outputs), galois=galois,
                                       alpha=outputs), d.CAUSE_FIELD, name=name)
        destination = builder.reserve(12, outputs)
        builder.add(VICTIM, descriptor(d.OP_BCONV, 2, source, good_table, destination,
                                       galois=galois, alpha=outputs),
                    check=check_bconv(params, values, destination, 0, 2, outputs),
                    name=name + "_next")
        background(builder, params, OTHER, 2)
    return builder.plan


def factor_keyswitch_plan(build):
    """KEYSWITCH with a ModUp factor and a ModDown factor at their modulus, then exact."""
    builder = ksw_tests.KeyBuilder(build, 712)
    log_n, q_limbs, p_limbs, alpha, limbs = ksw_tests.FAULT_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=2)
    slot = builder.slot(params)
    record = b.TABLE_RECORD
    extended = limbs + p_limbs
    digits = -(-limbs // alpha)
    # Digit 0 to special limb 0, and special limb 0 to ciphertext limb 0
    cases = [("ksw_modup_factor", record * (1 + limbs), params.consts[q_limbs]["q"]),
             ("ksw_moddown_factor", record * (digits * (1 + extended) + 4), params.consts[0]["q"])]
    for name, index, value in cases:
        builder.new_phase({VICTIM: slot})
        job = builder.keyswitch(VICTIM, params, alpha, limbs, check=False, name=name)
        builder.phase.jobs[-1].cause = d.CAUSE_FIELD
        placements = builder.plan.placements
        number = next(n for n, (address, _) in enumerate(placements) if address == job.addr[1])
        placements[number] = (job.addr[1], with_value(placements[number][1], index, value))
        builder.keyswitch(VICTIM, params, alpha, limbs, name=name + "_next")
    return builder.plan


FACTOR_PLANS = {"factor_bconv": factor_bconv_plan, "factor_keyswitch": factor_keyswitch_plan}


async def run_plan(dut, name, seed):
    env = Env(dut, seed)
    await env.start(AxiProfile.random())
    plan = FACTOR_PLANS[name](env.build)
    await prepare(env, plan)
    for number, phase in enumerate(plan.phases):
        label = f"phase {number} of {name}"
        await ops_run_phase(env, phase, ksw_tests.phase_cycles(env.build, plan, phase), label)
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def factor_bconv(dut):
    """BCONV conversion factors at or above their modulus fault FIELD."""
    await run_plan(dut, "factor_bconv", 711)


@cocotb.test(timeout_time=TIMEOUT_US * 10, timeout_unit="us")
async def factor_keyswitch(dut):
    """KEYSWITCH conversion factors at or above their modulus fault FIELD."""
    await run_plan(dut, "factor_keyswitch", 712)


# Prefetch of unread key limbs, and jobs that fail their checks


def keyswitch_spans(job, lengths):
    """Byte ranges of the six KEYSWITCH operands of a descriptor."""
    return [(address, address + length) for address, length in zip(job.addr, lengths)]


def unread_key_spans(params, job):
    """Key limbs l to Q - 1 of every key polynomial, and the key digits the job skips."""
    step = limb_bytes(params.log_n)
    q_limbs, p_limbs = params.q_limbs, params.p_limbs
    limbs, alpha = job.limbs, job.alpha
    polynomial = (q_limbs + p_limbs) * step
    spans = []
    for number in range(2 * -(-q_limbs // alpha)):
        start = job.addr[4] + number * polynomial
        if number < 2 * -(-limbs // alpha):
            spans.append((start + limbs * step, start + q_limbs * step))
        else:
            spans.append((start, start + polynomial))
    return spans


def prefetch_plan(build):
    """A KEYSWITCH with l < Q whose unread key limbs answer SLVERR, then checked ones."""
    builder = ksw_tests.KeyBuilder(build, 713)
    log_n, q_limbs, p_limbs, alpha, limbs = ksw_tests.FAULT_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=2)
    slot = builder.slot(params)
    for mode in (2, 1):
        builder.new_phase({VICTIM: slot})
        builder.phase.pf_mode = mode
        job = builder.keyswitch(VICTIM, params, alpha, limbs, name=f"prefetch mode {mode}")
        builder.phase.errors += [(start, end, "read") for start, end in
                                 unread_key_spans(params, job)]
    return builder.plan, params


def checked_plan(build):
    """KEYSWITCH jobs that fail FIELD, ALIGN and the overlap check, with a filled workspace."""
    builder = ksw_tests.KeyBuilder(build, 714)
    log_n, q_limbs, p_limbs, alpha, limbs = ksw_tests.FAULT_SHAPE
    params = builder.shape_params(log_n, q_limbs, p_limbs, skip=2)
    slot = builder.slot(params)
    builder.new_phase({VICTIM: slot})
    good = builder.keyswitch(VICTIM, params, alpha, limbs, name="keyswitch after the faults")
    last = builder.phase.jobs.pop()
    lengths = ksw_tests.spec_lengths(log_n, q_limbs, p_limbs, alpha, limbs)
    size = 1 << log_n
    workspace = builder.rng.integers(0, 1 << 30, (lengths[5] // limb_bytes(log_n), size),
                                     dtype=np.uint64)
    builder.plan.placements.append((good.addr[5], workspace))
    cases = [("limbs_over_q", {"limbs": q_limbs + 1}, d.CAUSE_FIELD, 0),
             ("align_table", {1: good.addr[1] + 0x200}, d.CAUSE_ALIGN, good.addr[1] + 0x200),
             ("alpha_over_k", {"alpha": p_limbs + 1}, d.CAUSE_FIELD, 0),
             ("overlap_workspace_key", {5: good.addr[4]}, d.CAUSE_FIELD, 0),
             ("overlap_workspace_destination", {5: good.addr[2] + 4 * 1024}, d.CAUSE_FIELD, 0)]
    builder.plan.phases.pop()
    for name, changes, cause, fault_addr in cases:
        builder.new_phase({VICTIM: slot})
        job = d.Descriptor(**{**good.__dict__, "addr": list(good.addr)})
        for key, value in changes.items():
            if isinstance(key, int):
                job.addr[key] = value
            else:
                setattr(job, key, value)
        builder.add(VICTIM, job, cause, fault_addr, name=name)
    builder.new_phase({VICTIM: slot})
    builder.phase.jobs.append(last)
    return builder.plan, keyswitch_spans(good, lengths)


async def logged_traffic(env):
    """Every burst the memory accepts, as (cycle, kind, address, size)."""
    log = []
    read_response, write_response = env.read_response, env.write_response

    def read(address, size):
        log.append((env.cycle, "read", address, size))
        return read_response(address, size)

    def write(address, size):
        log.append((env.cycle, "write", address, size))
        return write_response(address, size)

    env.read_response, env.write_response = read, write
    return log


@cocotb.test(timeout_time=TIMEOUT_US * 10, timeout_unit="us")
async def prefetch_key_limbs(dut):
    """Prefetch may read key limbs l to Q - 1, and their errors fault no job."""
    env = Env(dut, 713)
    await env.start(AxiProfile.random())
    plan, params = prefetch_plan(env.build)
    await prepare(env, plan)
    log = await logged_traffic(env)
    for number, phase in enumerate(plan.phases):
        label = f"phase {number} of prefetch_key_limbs"
        await env.write(b.REG_PF_MODE, phase.pf_mode)
        first = len(log)
        await ops_run_phase(env, phase, ksw_tests.phase_cycles(env.build, plan, phase), label)
        job = phase.jobs[0].descriptor
        unread = unread_key_spans(params, job)
        log_n, q_limbs, p_limbs, alpha, limbs = ksw_tests.FAULT_SHAPE
        spans = keyswitch_spans(job, ksw_tests.spec_lengths(log_n, q_limbs, p_limbs, alpha,
                                                            limbs))
        ring = (ring_base(VICTIM), ring_base(VICTIM) + (64 << RING_LOG2))
        for cycle, kind, address, size in log[first:]:
            inside = any(start <= address and address + size <= end
                         for start, end in spans + [ring])
            if kind == "read" and not inside:
                env.error(f"{label}: read of 0x{address:x} at cycle {cycle} outside the "
                          f"job's operands")
        hits = [entry for entry in log[first:] if entry[1] == "read" and any(
            start < entry[2] + entry[3] and entry[2] < end for start, end in unread)]
        env.log.info("%s: PF_MODE %d, %d reads of unread key limbs", label, phase.pf_mode,
                     len(hits))
        print(f"PREFETCH_UNREAD_KEY build={env.build.name} pf_mode={phase.pf_mode} "
              f"reads={len(hits)}")
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US * 10, timeout_unit="us")
async def checked_no_workspace(dut):
    """A KEYSWITCH that fails its checks reads and writes none of its operands."""
    env = Env(dut, 714)
    await env.start(AxiProfile.random())
    plan, spans = checked_plan(env.build)
    await prepare(env, plan)
    log = await logged_traffic(env)
    for number, phase in enumerate(plan.phases):
        label = f"phase {number} of checked_no_workspace"
        first = len(log)
        await ops_run_phase(env, phase, ksw_tests.phase_cycles(env.build, plan, phase), label)
        touched = [entry for entry in log[first:] if any(
            start < entry[2] + entry[3] and entry[2] < end for start, end in spans)]
        if number < len(plan.phases) - 1:
            for cycle, kind, address, _ in touched:
                env.error(f"{label}: {kind} of 0x{address:x} at cycle {cycle} by a job that "
                          f"failed its checks")
        elif not [entry for entry in touched if entry[1] == "write"]:
            env.error(f"{label}: the exact job wrote no operand")
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
    await env.finish()


# Stop time of a kill with the most work queued


def stop_bound(build, log_n, inputs, latency):
    """The Interface specification's stop bound of a BCONV, with every job at one N.

    Up to three conversion groups wait in agt_bconv and one more per sequencer,
    each of 4·inputs + 16 cycles per row plus 64, then the memory answers the
    bursts in flight and the status is written.
    """
    rows = (1 << log_n) // build.row_width
    group = (4 * inputs + 16) * rows + 64
    return 64 + (3 + build.job_slots) * group + latency + 512


STOP_LATENCY = 200


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def stop_bound_bconv(dut):
    """A kill when two conversion groups of the largest BCONV wait in agt_bconv."""
    env = Env(dut, 715)
    await env.start(AxiProfile.fixed(STOP_LATENCY))
    build = env.build
    builder = Builder(build, 715)
    log_n, inputs, outputs = build.log_n_max, 19, 8
    params = make_params(build, log_n, build.q_limbs, build.p_limbs, skip=1)
    slot = builder.slot(params)
    values = builder.residues(params, inputs)
    source = builder.place(values)
    table = builder.place(bconv_table(params, 0, inputs, build.q_limbs, outputs))
    destination = builder.reserve(log_n, outputs)
    job = descriptor(d.OP_BCONV, inputs, source, table, destination,
                     galois=d.bconv_galois(0, build.q_limbs), alpha=outputs)
    builder.new_phase({VICTIM: slot})
    builder.add(VICTIM, job)
    await prepare(env, builder.plan)
    await env.write(b.ctx_reg(VICTIM, b.CTX_BIND), slot)
    bound = stop_bound(build, log_n, inputs, STOP_LATENCY)
    budget = 4000000

    # The kill goes in as soon as both groups are held and the second is closed
    ends = len(env.ends)
    await env.submit(VICTIM, [job])
    start = env.cycle
    while int(dut.tb_bconv_groups_o.value) < 2:
        if env.cycle - start > budget:
            raise AssertionError("agt_bconv never held two groups of the BCONV")
        await ClockCycles(dut.clk_i, 1)
    groups = int(dut.tb_bconv_groups_o.value)
    await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_KILL)
    killed = env.cycle
    end = await wait_end(env, VICTIM, ends, budget, "kill with groups queued")
    stop = end[3] - killed
    status = d.decode_status(end[1].status)
    if (status["code"], status["cause"]) != (d.CODE_KILLED, d.CAUSE_KILL):
        env.error(f"status {status} after the kill")
    print(f"STOP_BOUND build={build.name} opcode=BCONV log_n={log_n} inputs={inputs} "
          f"groups_at_kill={groups} stop_cycles={stop} bound={bound}")
    if stop > bound:
        env.error(f"the kill took {stop} cycles to the status write, above the bound {bound}")
    await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
    await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE)

    # The same job again, exact
    ends = len(env.ends)
    again = builder.reserve(log_n, outputs)
    job.addr[2] = again
    await env.submit(VICTIM, [job])
    await wait_end(env, VICTIM, ends, budget, "the job after the kill")
    message = check_bconv(params, values, again, 0, build.q_limbs, outputs)(env.memory)
    if message:
        env.error(message)
    await env.finish()


# An aborted job's status waits for its read bursts


class BurstWatch:
    """Read bursts and write addresses on every AXI port, by the cycle of their handshakes."""

    def __init__(self, env):
        self.env = env
        self.bursts = []
        self.writes = []
        self.open = {}
        self.tasks = [cocotb.start_soon(self._watch(port)) for port in range(env.build.axi_ports)]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _watch(self, port):
        dut = self.env.dut

        def signal(name):
            return getattr(dut, f"m{port}_axi_{name}")

        ar_valid, ar_ready, ar_id, ar_addr, ar_len = (signal(name) for name in
                                                      ("arvalid", "arready", "arid", "araddr",
                                                       "arlen"))
        r_valid, r_ready, r_id, r_last = (signal(name) for name in
                                          ("rvalid", "rready", "rid", "rlast"))
        aw_valid, aw_ready, aw_addr, aw_len = (signal(name) for name in
                                               ("awvalid", "awready", "awaddr", "awlen"))
        while True:
            await RisingEdge(dut.clk_i)
            cycle = self.env.cycle
            if r_valid.value == 1 and r_ready.value == 1 and r_last.value == 1:
                burst = self.open.pop((port, int(r_id.value)), None)
                if burst is not None:
                    burst["last"] = cycle
            if ar_valid.value == 1 and ar_ready.value == 1 and int(ar_len.value):
                burst = {"port": port, "address": int(ar_addr.value), "issued": cycle,
                         "last": None}
                self.open[(port, int(ar_id.value))] = burst
                self.bursts.append(burst)
            if aw_valid.value == 1 and aw_ready.value == 1:
                self.writes.append((cycle, int(aw_addr.value), int(aw_len.value) + 1))


def drain_failures(watch, since, spans, ring):
    """Read bursts of a job's operands that are not answered before its status AW.

    Returns the failures, the status AW cycle and the job's bursts.
    """
    status = [cycle for cycle, address, beats in watch.writes
              if cycle >= since and beats == 1 and ring[0] <= address < ring[1]]
    if not status:
        return ["no status write of the job was seen"], None, []
    at = status[0]
    mine = [burst for burst in watch.bursts if burst["issued"] >= since and any(
        start <= burst["address"] < end for start, end in spans)]
    failures = []
    for burst in mine:
        if burst["issued"] >= at:
            failures.append(f"read of 0x{burst['address']:x} issued at cycle {burst['issued']}, "
                            f"after the status AW at {at}")
        elif burst["last"] is None or burst["last"] >= at:
            seen = "never" if burst["last"] is None else f"at {burst['last']}"
            failures.append(f"read of 0x{burst['address']:x} issued at cycle {burst['issued']} "
                            f"has its last beat {seen}, status AW at {at}")
    return failures, at, mine


def drain_plan(build, seed, rounds=3):
    """ADD jobs of one to three limbs whose second operand fails on its first block.

    Each faulting ADD runs beside an NTT and a MUL of two other contexts. In the
    last round each is followed by the same ADD, exact, once the fault is cleared.
    """
    builder = Builder(build, seed)
    params = make_params(build, 12, 3, 2, plain_t=PLAIN_T)
    slot = builder.slot(params)
    step = limb_bytes(params.log_n)
    binds = {VICTIM: slot, OTHER: slot, THIRD: slot}
    source = builder.place(builder.residues(params, 2))
    faulting = []
    for number in range(rounds):
        for limbs in (1, 2, 3):
            first = builder.place(builder.residues(params, limbs))
            second = builder.place(builder.residues(params, limbs))
            spans = [(first, first + limbs * step), (second, second + limbs * step)]
            phase = builder.new_phase(binds, [(second, second + BLOCK_BYTES, "read")])
            faulting.append((phase, spans))
            job = descriptor(d.OP_ADD, limbs, first, second, builder.reserve(params.log_n, limbs))
            builder.add(VICTIM, job, d.CAUSE_READ, second, name=f"add of {limbs} limbs")
            builder.add(OTHER, descriptor(d.OP_NTT, 2, source, 0,
                                          builder.reserve(params.log_n, 2)))
            builder.add(THIRD, descriptor(d.OP_MUL, 2, source, source,
                                          builder.reserve(params.log_n, 2)))
            if number == rounds - 1:
                builder.new_phase(binds)
                again = d.Descriptor(**{**job.__dict__, "addr": list(job.addr)})
                again.addr[2] = builder.reserve(params.log_n, limbs)
                builder.add(VICTIM, again, name=f"add of {limbs} limbs again")
    return builder.plan, faulting


DRAIN_LATENCY = (15, 33)
DRAIN_AR_STALL = 0.39


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_error_drain(dut):
    """A job faulted by a read error writes its status after its last read beat."""
    env = Env(dut, 716)
    await env.start(AxiProfile(latency=DRAIN_LATENCY, interleave=True))
    for port in env.ports:
        port.ar.set_pause_generator(stall_pattern(port.rng, DRAIN_AR_STALL))
    plan, faulting = drain_plan(env.build, 716)
    await prepare(env, plan)
    await env.write(b.REG_PF_MODE, 2)
    watch = BurstWatch(env)
    ring = (ring_base(VICTIM), ring_base(VICTIM) + (64 << RING_LOG2))
    spans_of = {id(phase): spans for phase, spans in faulting}
    for number, phase in enumerate(plan.phases):
        label = f"phase {number} of read_error_drain"
        since = env.cycle
        await ops_run_phase(env, phase, ops_phase_cycles(env.build, plan, phase), label)
        spans = spans_of.get(id(phase))
        if spans is None:
            continue
        failures, at, mine = drain_failures(watch, since, spans, ring)
        latest = max((burst["last"] or 0 for burst in mine), default=0)
        print(f"READ_ERROR_DRAIN build={env.build.name} phase={number} bursts={len(mine)} "
              f"last_beat={latest} status_aw={at} failures={len(failures)}")
        for failure in failures:
            env.error(f"{label}: {failure}")
    watch.stop()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def kill_drain(dut):
    """A killed job writes its status after its last read beat, at several times into the job."""
    env = Env(dut, 717)
    await env.start(AxiProfile(latency=DRAIN_LATENCY, interleave=True))
    for port in env.ports:
        port.ar.set_pause_generator(stall_pattern(port.rng, DRAIN_AR_STALL))
    builder = Builder(env.build, 717)
    params = make_params(env.build, 12, 3, 2, plain_t=PLAIN_T)
    slot = builder.slot(params)
    step = limb_bytes(params.log_n)
    first = builder.place(builder.residues(params, 3))
    second = builder.place(builder.residues(params, 3))
    source = builder.place(builder.residues(params, 2))
    spans = [(first, first + 3 * step), (second, second + 3 * step)]
    builder.new_phase({VICTIM: slot, OTHER: slot, THIRD: slot})
    for ctx in (VICTIM, OTHER, THIRD):
        builder.add(ctx, descriptor(d.OP_ADD, 1, source, source, 0))
    await prepare(env, builder.plan)
    for ctx in (VICTIM, OTHER, THIRD):
        await env.write(b.ctx_reg(ctx, b.CTX_BIND), slot)
    await env.write(b.REG_PF_MODE, 2)
    watch = BurstWatch(env)
    ring = (ring_base(VICTIM), ring_base(VICTIM) + (64 << RING_LOG2))
    killed = 0
    for delay in (0, 300, 800, 1500, 2500):
        label = f"kill {delay} cycles into the job"
        ends = len(env.ends)
        since = env.cycle
        await env.submit(OTHER, [descriptor(d.OP_NTT, 2, source, 0,
                                            builder.reserve(params.log_n, 2))])
        await env.submit(THIRD, [descriptor(d.OP_MUL, 2, source, source,
                                            builder.reserve(params.log_n, 2))])
        await env.submit(VICTIM, [descriptor(d.OP_ADD, 3, first, second,
                                             builder.reserve(params.log_n, 3))])
        await env.wait_busy(VICTIM)
        await ClockCycles(dut.clk_i, delay)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_KILL)
        if not await env.wait_idle(100000):
            raise AssertionError(f"{label}: {env.errors[0]}")
        mine = [entry for entry in env.ends[ends:] if entry[0] == VICTIM]
        status = d.decode_status(mine[0][1].status) if mine else {}
        if status.get("code") == d.CODE_KILLED:
            killed += 1
            failures, at, bursts = drain_failures(watch, since, spans, ring)
            latest = max((burst["last"] or 0 for burst in bursts), default=0)
            print(f"KILL_DRAIN build={env.build.name} delay={delay} bursts={len(bursts)} "
                  f"last_beat={latest} status_aw={at} failures={len(failures)}")
            for failure in failures:
                env.error(f"{label}: {failure}")
        await env.write(b.ctx_reg(VICTIM, b.CTX_IRQ_STATUS), b.IRQ_KILLED | b.IRQ_DONE)
        await env.write(b.ctx_reg(VICTIM, b.CTX_CTRL), b.CTRL_ENABLE)
        if env.errors:
            raise AssertionError(f"{label}: {env.errors[0]}")
    if killed < 3:
        env.error(f"only {killed} of the kills met a running job")
    watch.stop()
    await env.finish()
