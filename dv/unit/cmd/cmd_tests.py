"""cocotb tests of agt_cmd against the models in cmd_env."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer

from cmd_env import (CAUSE, CODE_DONE, CODE_FAULT, CODE_KILLED, EVENT_DONE, EVENT_FAULT,
                     EVENT_KILLED, NBUF, OP_ADD, OP_AUTO, OP_BCONV, OP_INTT, OP_KEYSWITCH, OP_MAC,
                     OP_MODSWITCH, OP_MUL, OP_NTT, OP_RESCALE, OP_SUB, TASK_LOAD, CmdEnv, desc_word)

TIMEOUT = dict(timeout_time=20, timeout_unit="ms")
SRC = 0x0010_0000
SRC1 = 0x0040_0000
DST = 0x0080_0000
TABLE = 0x00C0_0000


async def setup(dut, seed):
    # Reset is low before the first clock edge, so no assertion sees the random initial state
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(2, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    env = CmdEnv(dut, seed)
    await env.reset()
    return env


async def commit(env, slot, log_n, q_limbs, p_limbs=0):
    epoch = env.slots[slot].epoch
    env.commit(slot, log_n, q_limbs, p_limbs)
    await env.wait_for(lambda: env.slots[slot].epoch != epoch, 2000, f"commit of slot {slot}")


def ntt(limbs, src=SRC, dst=DST, opcode=OP_NTT, **fields):
    return desc_word(opcode, limbs, addr0=src, addr2=dst, **fields)


def op(opcode, limbs, **fields):
    fields.setdefault("addr0", SRC)
    fields.setdefault("addr1", SRC1 if opcode in (OP_ADD, OP_SUB, OP_MUL, OP_MAC) else TABLE)
    fields.setdefault("addr2", DST)
    return desc_word(opcode, limbs, **fields)


def bconv(limbs, outputs, first_source, first_dest, **fields):
    return op(OP_BCONV, limbs, alpha=outputs, galois=first_source | (first_dest << 8), **fields)


async def run_one(env, c, desc, count):
    env.put(c, desc)
    await env.wait_for(lambda: len(env.statuses(c)) >= count, 20000, f"status {count} of context {c}")
    return env.statuses(c)[count - 1]


@cocotb.test(**TIMEOUT)
async def single_ntt_job(dut):
    """One NTT job of several limbs: exact tasks, status, event and HEAD."""
    env = await setup(dut, 1)
    g = env.geo
    await commit(env, 0, 12, 6, 2)
    env.set_ring(3, 0x4_0000, 3, 0)
    limbs = 7
    status = await run_one(env, 3, ntt(limbs), 1)
    await env.wait_for(lambda: env.ctx_events(3), 100, "done event")
    await env.cycles(4)

    assert (status["code"], status["cause"], status["epoch"]) == (CODE_DONE, 0, 1), status
    assert env.ctx_events(3) == [(EVENT_DONE, 0, 0)], env.ctx_events(3)
    state = env.state(3)
    assert (state["head"], state["busy"], state["faulted"]) == (1, 0, 0), state
    job = env.job_log[0]
    assert sorted(job.store_done) == list(range(limbs))

    # Buffers taken round robin, NBUF of them, each N/W rows
    rows = [job.load[i] for i in range(limbs)]
    assert len(set(rows)) == NBUF and all(rows[i] == rows[i % NBUF] for i in range(limbs)), rows
    assert sorted(set(rows)) == [rows[0] + k * g.rows(12) for k in range(NBUF)], rows

    # Task kinds per limb in dependency order
    for limb in range(limbs):
        assert job.load_done[limb] <= job.ntt[limb] <= job.ntt_done[limb] <= job.store[limb]
    assert len(env.acquires) == 1 and len(env.releases) == 1 and len(env.job_ends) == 1
    assert env.slots[0].refcount == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def load_pairs_back_to_back(dut):
    """ADD, SUB, MUL and MAC load the operands of each limb back to back, the second behind the first."""
    env = await setup(dut, 41)
    await commit(env, 0, 12, 8)
    env.set_ring(3, 0x4_0000, 3, 0)
    jobs = [(op(OP_ADD, 7), 2), (op(OP_SUB, 3), 2), (op(OP_MUL, 8), 2), (op(OP_MAC, 5), 3)]
    for count, (desc, operands) in enumerate(jobs, 1):
        first = len(env.tasks)
        status = await run_one(env, 3, desc, count)
        assert status["code"] == CODE_DONE, status
        job = env.job_log[-1]
        loads = [(cycle, task["mem_addr"]) for cycle, _, unit, task in env.tasks[first:]
                 if unit == "strm" and task["op"] == TASK_LOAD]
        order = [env._operand_of(job, addr)[0] for _, addr in loads]
        assert order == [(k, i) for i in range(job.limbs) for k in range(operands)], (job.opcode, order)

        # The first limb's second operand goes out while its first is still loading
        assert loads[1][0] < job.load_ends[loads[0][1]], (job.opcode, loads[:2], job.load_ends)
    env.check()


@cocotb.test(**TIMEOUT)
async def many_contexts(dut):
    """Several contexts at once over every job slot, NTT and INTT, three parameter slots."""
    env = await setup(dut, 2)
    g = env.geo
    await commit(env, 0, 12, 4, 2)
    await commit(env, 1, 13, 3, 1)
    await commit(env, 2, min(14, g.log_n_max), 3, 1)
    contexts = list(range(0, g.contexts, g.contexts // 8))[:8]
    for n, c in enumerate(contexts):
        env.set_ring(c, 0x10_0000 + 0x1000 * c, 2 + n % 3, n % 3)
    for round_ in range(3):
        for n, c in enumerate(contexts):
            limbs = 1 + (n + round_) % 4
            opcode = OP_NTT if (n + round_) % 2 == 0 else OP_INTT
            env.put(c, ntt(limbs, src=SRC + 0x10_0000 * n, dst=DST + 0x10_0000 * n, opcode=opcode))
    total = 3 * len(contexts)
    await env.wait_for(lambda: len(env.status_writes) == total and env.idle(), 60000, "all jobs")
    await env.cycles(5)

    for c in contexts:
        assert [s["code"] for s in env.statuses(c)] == [CODE_DONE] * 3, env.statuses(c)
        assert env.ctx_events(c) == [(EVENT_DONE, 0, 0)] * 3
        assert env.state(c)["head"] == 3
    assert env.max_live_jobs == g.jobs, env.max_live_jobs
    assert all(s.refcount == 0 for s in env.slots)
    assert len(env.acquires) == total == len(env.releases) == len(env.job_ends)
    env.check()


@cocotb.test(**TIMEOUT)
async def doorbell_overflow(dut):
    """A TAIL past the ring size faults the context with cause DOORBELL and fetches nothing."""
    env = await setup(dut, 3)
    await commit(env, 0, 12, 2)
    env.set_ring(1, 0x2_0000, 2, 0)
    env.set_ring(2, 0x3_0000, 2, 0)
    env.doorbell(1, 5)
    for _ in range(4):
        env.put(2, ntt(1), ring=False)
    env.doorbell(2, 4)
    await env.wait_for(lambda: len(env.statuses(2)) == 4, 20000, "full ring of context 2")
    await env.cycles(5)

    assert env.ctx_events(1) == [(EVENT_FAULT, CAUSE["DOORBELL"], 0)], env.ctx_events(1)
    assert env.state(1)["faulted"] == 1
    assert not [f for f in env.fetches if f[1] == 1]
    assert [s["code"] for s in env.statuses(2)] == [CODE_DONE] * 4

    # The refused TAIL never takes effect, and after CLEAR_FAULT the ring runs from the old one
    assert env.tail(1) == 0 and env.tail(2) == 4
    env.clear(1)
    await env.cycles(3)
    assert env.state(1)["faulted"] == 0
    status = await run_one(env, 1, ntt(2), 1)
    assert status["code"] == CODE_DONE and status["index"] == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def job_check_faults(dut):
    """OPCODE, SLOT, FIELD and ALIGN faults in their order of precedence, then a good job."""
    env = await setup(dut, 4)
    g = env.geo
    await commit(env, 0, 12, 3, 2)
    c = 5
    env.set_ring(c, 0x8_0000, 4, 0)
    cases = [
        (0, desc_word(OP_KEYSWITCH, 2, addr0=SRC, addr2=DST), "FIELD", 0),
        (0, desc_word(0x7F, 2, addr0=SRC, addr2=DST), "OPCODE", 0),
        (0, ntt(0), "FIELD", 0),
        (0, ntt(6), "FIELD", 0),
        (0, ntt(2, flags=1), "FIELD", 0),
        (0, ntt(2, alpha=3), "FIELD", 0),
        (0, ntt(2, galois=5), "FIELD", 0),
        (0, ntt(2, src=SRC + 0x200), "ALIGN", SRC + 0x200),
        (0, ntt(2, dst=DST + 0x40), "ALIGN", DST + 0x40),
        (0, ntt(2, dst=1 << 48), "ALIGN", 0),
        (9, ntt(2), "SLOT", 0),
        (9, desc_word(OP_KEYSWITCH, 0, addr0=1), "SLOT", 0),
        (9, desc_word(0x0C, 0, addr0=1), "OPCODE", 0),
        (9, ntt(0, src=1), "SLOT", 0),
        (0, ntt(0, src=1), "FIELD", 0),
    ]
    for count, (slot, desc, cause, addr) in enumerate(cases, start=1):
        env.bind(c, slot)
        status = await run_one(env, c, desc, count)
        await env.wait_for(lambda: len(env.ctx_events(c)) == count, 200, "fault event")
        assert (status["code"], status["cause"]) == (CODE_FAULT, CAUSE[cause]), (count, status)
        assert not status["ran"], "a job that failed its checks issued tasks"
        assert env.ctx_events(c)[-1] == (EVENT_FAULT, CAUSE[cause], addr), env.ctx_events(c)[-1]
        assert env.state(c)["faulted"] == 1
        env.clear(c)
        await env.cycles(3)

    env.bind(c, 0)
    status = await run_one(env, c, ntt(5), len(cases) + 1)
    await env.wait_for(lambda: len(env.ctx_events(c)) == len(cases) + 1, 200, "done event")
    assert status["code"] == CODE_DONE
    assert env.state(c)["head"] == len(cases) + 1
    assert len(env.acquires) == len(env.releases) == len(cases) + 1
    assert env.slots[0].refcount == 0 and env.slots[9].refcount == 0
    assert g.part.unpack(0)["base"] == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def read_error_mid_job(dut):
    """A LOAD error aborts the job, faults the context and drops what was fetched ahead."""
    env = await setup(dut, 5)
    await commit(env, 0, 12, 8)
    c = 7
    env.set_ring(c, 0xA_0000, 3, 0)
    bad = SRC + 2 * 18 * 1024 + 3 * 1024

    def read_error(job, task):
        if task["op"] == 0 and task["limb"] == 2 and task["mem_addr"] == SRC + 2 * 18 * 1024:
            return (CAUSE["READ"], bad)
        return None

    env.task_err = read_error
    env.put(c, ntt(8))
    env.put(c, ntt(3, src=SRC + 0x40_0000))
    env.put(c, ntt(2, src=SRC + 0x80_0000))
    await env.wait_for(lambda: len(env.ctx_events(c)) == 1, 20000, "fault event")
    await env.cycles(200)

    status = env.statuses(c)
    assert len(status) == 1 and (status[0]["code"], status[0]["cause"]) == (CODE_FAULT, CAUSE["READ"])
    assert env.ctx_events(c) == [(EVENT_FAULT, CAUSE["READ"], bad)]
    job = env.job_log[0]
    assert job.abort_seen is not None
    assert len(job.store) < 8
    state = env.state(c)
    assert (state["head"], state["faulted"], state["busy"]) == (1, 1, 0), state
    fetched_before = [f for f in env.fetches if f[2] == env.desc_addr(c, 1)]
    assert env.slots[0].refcount == 0

    # After CLEAR_FAULT the next two descriptors are fetched again and run
    env.task_err = None
    env.clear(c)
    await env.wait_for(lambda: len(env.statuses(c)) == 3, 20000, "jobs after the clear")
    assert [s["code"] for s in env.statuses(c)] == [CODE_FAULT, CODE_DONE, CODE_DONE]
    refetched = [f for f in env.fetches if f[2] == env.desc_addr(c, 1)]
    assert len(refetched) == len(fetched_before) + 1, (fetched_before, refetched)
    env.check()


@cocotb.test(**TIMEOUT)
async def spad_fault_mid_job(dut):
    """An uncorrectable scratchpad word ends the job with cause ECC and no address."""
    env = await setup(dut, 6)
    await commit(env, 0, 12, 8)
    c = 2
    env.set_ring(c, 0xC_0000, 2, 0)
    env.put(c, ntt(8))
    await env.wait_for(lambda: env.job_log and len(env.job_log[0].ntt) >= 2, 20000, "second transform")
    job = [j for j in range(env.geo.jobs) if env.jobs[j] is not None][0]
    env.spad_fault(job, CAUSE["ECC"])
    await env.wait_for(lambda: env.ctx_events(c), 20000, "fault event")
    assert env.statuses(c)[0]["code"] == CODE_FAULT and env.statuses(c)[0]["cause"] == CAUSE["ECC"]
    assert env.ctx_events(c) == [(EVENT_FAULT, CAUSE["ECC"], 0)]
    env.check()


@cocotb.test(**TIMEOUT)
async def write_and_status_errors(dut):
    """A STORE error faults the job, and a status write error faults the context with cause STATUS."""
    env = await setup(dut, 7)
    await commit(env, 0, 12, 4)
    c = 4
    env.set_ring(c, 0xE_0000, 2, 0)
    env.task_err = lambda job, task: ((CAUSE["WRITE"], task["mem_addr"] + 1024)
                                      if task["op"] == 1 and task["limb"] == 1 else None)
    env.put(c, ntt(4))
    await env.wait_for(lambda: env.ctx_events(c), 20000, "write fault")
    assert env.ctx_events(c) == [(EVENT_FAULT, CAUSE["WRITE"], DST + 18 * 1024 + 1024)]
    env.task_err = None
    env.swb_err.add(env.desc_addr(c, 1))
    env.clear(c)
    env.put(c, ntt(2))
    await env.wait_for(lambda: len(env.ctx_events(c)) == 2, 20000, "status fault")
    assert env.statuses(c)[1]["code"] == CODE_DONE
    assert env.ctx_events(c)[1] == (EVENT_FAULT, CAUSE["STATUS"], env.desc_addr(c, 1))
    state = env.state(c)
    assert (state["head"], state["faulted"]) == (2, 1), state
    env.check()


@cocotb.test(**TIMEOUT)
async def kill_running_job(dut):
    """Kill aborts the running job, writes KILLED and returns the context to idle at index zero."""
    env = await setup(dut, 8)
    await commit(env, 0, 13, 8)
    c = 6
    env.set_ring(c, 0x20_0000, 3, 0)
    env.task_delay = (40, 120)
    env.put(c, ntt(8))
    env.put(c, ntt(2))
    await env.wait_for(lambda: env.job_log and len(env.job_log[0].load) >= 3, 20000, "loads")
    env.kill(c)
    await env.wait_for(lambda: env.ctx_events(c), 20000, "kill done")
    await env.cycles(50)

    assert [(s["code"], s["cause"]) for s in env.statuses(c)] == [(CODE_KILLED, CAUSE["KILL"])]
    assert env.ctx_events(c) == [(EVENT_KILLED, 0, 0)]
    assert env.job_log[0].abort_seen is not None
    state = env.state(c)
    assert (state["head"], state["busy"], state["faulted"], state["killing"]) == (0, 0, 0, 0), state
    assert env.slots[0].refcount == 0 and len(env.job_ends) == 1

    # The context starts again from index zero
    env.set_ring(c, 0x20_0000, 3, 0)
    status = await run_one(env, c, ntt(2), 2)
    assert status["code"] == CODE_DONE and status["index"] == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def abort_waits_for_reads(dut):
    """An aborted job writes its status only once its job slot has no read burst in flight.

    A job that ends normally is not held, since its slot may keep landed prefetches
    until the end.
    """
    env = await setup(dut, 26)
    g = env.geo
    await commit(env, 0, 12, 8)
    c = 5
    env.set_ring(c, 0x30_0000, 3, 0)
    env.task_delay = (40, 120)
    env.read_busy = (1 << g.jobs) - 1
    status = await run_one(env, c, ntt(2), 1)
    assert status["code"] == CODE_DONE, status

    # Kill, then a read error, each with bursts still in flight
    bad = SRC + 3 * 1024

    def read_error(job, task):
        if task["op"] == 0 and task["limb"] == 2:
            return (CAUSE["READ"], bad)
        return None

    for number, how in enumerate(("kill", "read")):
        logged = len(env.job_log)
        if how == "read":
            env.task_err = read_error
        env.put(c, ntt(8))
        await env.wait_for(lambda: len(env.job_log) > logged and
                           len(env.job_log[logged].load) >= 3, 20000, f"loads before the {how}")
        if how == "kill":
            env.kill(c)
        job = env.job_log[logged]
        await env.wait_for(lambda: job.abort_seen is not None, 20000, f"abort by the {how}")
        await env.cycles(300)
        assert len(env.statuses(c)) == number + 1, f"status of the {how} before its reads ended"
        released = env.cycle
        env.read_busy = 0
        await env.wait_for(lambda: len(env.statuses(c)) == number + 2, 2000, f"status of the {how}")
        status = env.statuses(c)[-1]
        assert status["cycle"] > released, (status, released)
        expected = (CODE_KILLED, CAUSE["KILL"]) if how == "kill" else (CODE_FAULT, CAUSE["READ"])
        assert (status["code"], status["cause"]) == expected, status
        env.task_err = None
        env.read_busy = (1 << g.jobs) - 1
        if how == "kill":
            await env.wait_for(lambda: (EVENT_KILLED, 0, 0) in env.ctx_events(c), 2000, "kill done")
            env.set_ring(c, 0x30_0000, 3, 0)
    env.read_busy = 0
    env.check()


@cocotb.test(**TIMEOUT)
async def kill_idle_context(dut):
    """Kill of an idle context completes at once, and after a fetch in flight when there is one."""
    env = await setup(dut, 9)
    await commit(env, 0, 12, 2)
    env.set_ring(8, 0x30_0000, 2, 0)
    await env.cycles(5)
    start = env.cycle
    env.kill(8)
    await env.wait_for(lambda: env.ctx_events(8), 50, "kill of an idle context")
    assert env.ctx_events(8) == [(EVENT_KILLED, 0, 0)] and env.cycle - start < 12

    # A fetch in flight is awaited and its data dropped
    env.set_ring(9, 0x31_0000, 2, 0)
    env.fetch_delay = (150, 150)
    env.put(9, ntt(1))
    await env.wait_for(lambda: [f for f in env.fetches if f[1] == 9], 100, "fetch")
    fetched = env.cycle
    env.kill(9)
    await env.wait_for(lambda: env.ctx_events(9), 400, "kill after the fetch")
    assert env.cycle - fetched >= 140
    assert env.ctx_events(9) == [(EVENT_KILLED, 0, 0)]
    assert not env.statuses(9) and not env.acquires[1:]
    env.fetch_delay = (3, 30)
    env.set_ring(9, 0x31_0000, 2, 0)
    status = await run_one(env, 9, ntt(1), 1)
    assert status["code"] == CODE_DONE and status["index"] == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def commit_pending_holds_dispatch(dut):
    """Contexts on a pending slot wait for the commit, others run, and the next job takes the new epoch."""
    env = await setup(dut, 10)
    await commit(env, 0, 12, 4)
    await commit(env, 1, 12, 8)
    env.set_ring(1, 0x40_0000, 2, 1)
    env.set_ring(2, 0x41_0000, 2, 1)
    env.set_ring(3, 0x42_0000, 2, 0)
    env.task_delay = (60, 100)
    env.put(1, ntt(8))
    await env.wait_for(lambda: env.slots[1].refcount == 1, 2000, "job on slot 1")
    env.commit(1, 13, 2)
    await env.cycles(3)
    assert env.slots[1].pending
    env.put(1, ntt(2))
    env.put(2, ntt(2))
    env.put(3, ntt(2))
    await env.wait_for(lambda: env.statuses(3), 20000, "job on slot 0")
    assert env.slots[1].pending, "the other slot's job should finish while the commit waits"
    assert len(env.acquires) == 2
    await env.wait_for(lambda: len(env.statuses(1)) == 2 and env.statuses(2), 40000, "jobs after commit")
    s1, s2 = env.statuses(1), env.statuses(2)
    assert [s["epoch"] for s in s1] == [1, 2] and s2[0]["epoch"] == 2
    assert all(s["code"] == CODE_DONE for s in s1 + s2)
    assert env.job_log[-1].log_n == 13
    env.check()


@cocotb.test(**TIMEOUT)
async def reset_mid_traffic(dut):
    """Reset under traffic, with a doorbell in the first cycle after it, then normal jobs."""
    env = await setup(dut, 13)
    await commit(env, 0, 12, 6)
    for c in range(4):
        env.set_ring(c, 0x70_0000 + 0x1000 * c, 2, 0)
        env.put(c, ntt(6))
        env.put(c, ntt(6))
    await env.wait_for(lambda: len(env.job_log) >= 2 and len(env.job_log[1].load) >= 2, 20000, "traffic")

    def first_cycle():
        env.set_ring(5, 0x78_0000, 2, 0)
        env.put(5, ntt(2))

    await env.reset_in_traffic(4, first_cycle)
    tasks_before = len(env.tasks)
    await env.cycles(2)
    assert all(env.state(c)["head"] == 0 and not env.state(c)["busy"] for c in range(4))

    # The slot is invalid after reset, so the first job faults with SLOT
    await env.wait_for(lambda: env.ctx_events(5), 2000, "first job after reset")
    assert env.statuses(5)[-1]["cause"] == CAUSE["SLOT"] and len(env.tasks) == tasks_before
    await commit(env, 0, 12, 6)
    env.clear(5)
    env.put(5, ntt(3))
    env.set_ring(1, 0x71_0000, 2, 0)
    env.put(1, ntt(4))
    await env.wait_for(lambda: len(env.ctx_events(5)) == 2 and env.ctx_events(1), 20000, "jobs after reset")
    assert env.ctx_events(5)[1] == (EVENT_DONE, 0, 0) and env.ctx_events(1) == [(EVENT_DONE, 0, 0)]
    assert env.state(1)["head"] == 1 and env.state(5)["head"] == 2
    env.check()


@cocotb.test(**TIMEOUT)
async def random_mix(dut):
    """Random jobs, bad descriptors, task and scratchpad faults, kills and clears on several contexts."""
    env = await setup(dut, 14)
    g = env.geo
    rng = env.rng
    await commit(env, 0, 12, 4)
    await commit(env, 1, 13, 3, 1)
    contexts = [1, 3, g.contexts - 1, g.contexts // 2, 5, 6]
    for n, c in enumerate(contexts):
        env.set_ring(c, 0x90_0000 + 0x1000 * c, 3, n % 2)

    def maybe_error(job, task):
        if rng.random() < 0.03:
            return (CAUSE["READ"] if task["op"] == 0 else CAUSE["WRITE"], task["mem_addr"])
        return None

    env.task_err = maybe_error

    # Each context has operands of its own, because a job that reads a block
    # another context's running job writes sees undefined data
    def own(c, opcode, limbs, **fields):
        offset = 0x0100_0000 * (1 + contexts.index(c))
        fields["addr0"] = SRC + offset
        fields["addr1"] = offset + (SRC1 if opcode in (OP_ADD, OP_SUB, OP_MUL, OP_MAC) else TABLE)
        fields["addr2"] = DST + offset
        return desc_word(opcode, limbs, **fields)

    for _ in range(60):
        c = rng.choice(contexts)
        state = env.state(c)
        roll = rng.random()
        if state["killing"]:
            pass
        elif not env.ctx[c].enable:
            env.set_ring(c, 0x90_0000 + 0x1000 * c, 3, contexts.index(c) % 2)
        elif state["faulted"]:
            env.clear(c)
        elif roll < 0.06:
            env.kill(c)
        elif roll < 0.1 and any(env.jobs):
            env.spad_fault(rng.choice([j for j in range(g.jobs) if env.jobs[j]]), CAUSE["BOUNDS"])
        elif (env.ctx[c].tail - state["head"]) % 65536 < 6:
            limbs = rng.randint(1, 4) if rng.random() > 0.1 else 0
            kind = rng.choice([OP_NTT, OP_INTT, OP_ADD, OP_MAC, OP_AUTO, OP_RESCALE, OP_MODSWITCH,
                               OP_BCONV])
            if kind in (OP_NTT, OP_INTT):
                env.put(c, own(c, kind, limbs))
            elif kind == OP_AUTO:
                env.put(c, own(c, kind, limbs, galois=rng.choice([1, 3, 5, 2 * 4096 - 1]), flags=rng.randint(0, 1)))
            elif kind == OP_BCONV:
                env.put(c, own(c, OP_BCONV, limbs, alpha=rng.randint(1, 3), galois=limbs << 8))
            elif kind in (OP_RESCALE, OP_MODSWITCH):
                env.put(c, own(c, kind, limbs, flags=rng.randint(0, 1)))
            else:
                env.put(c, own(c, kind, limbs))
        await env.cycles(rng.randint(5, 150))

    # Let everything settle, then clear what faulted
    env.task_err = None

    def settled():
        if not env.idle():
            return False
        word = int(dut.ctx_state_o.value)
        states = [g.ctx_state.element(word, c) for c in contexts]
        return all(not state["busy"] and not state["killing"] for state in states)

    for _ in range(4):
        await env.wait_for(settled, 60000, "contexts to settle")
        for c in contexts:
            if env.state(c)["faulted"]:
                env.clear(c)
        await env.cycles(300)
    await env.wait_for(settled, 60000, "contexts to settle")
    for c in contexts:
        state = env.state(c)
        assert state["faulted"] or not env.ctx[c].enable or state["head"] == env.ctx[c].tail, (c, state)
    assert all(s.refcount == 0 for s in env.slots)
    parts = int(dut.part_o.value)
    assert all(g.part.element(parts, j)["base"] == g.part.element(parts, j)["limit"] for j in range(g.jobs))
    assert len(env.acquires) == len(env.releases) == len(env.job_ends) == len(env.status_writes)
    kinds = [e[2] for e in env.events]
    dut._log.info(f"random mix: {len(env.status_writes)} jobs, {kinds.count(EVENT_DONE)} done, "
                  f"{kinds.count(EVENT_FAULT)} faults, {kinds.count(EVENT_KILLED)} kills")
    env.check()


@cocotb.test(**TIMEOUT)
async def sequencer_feeds_transform(dut):
    """Back-to-back limbs keep the transform unit busy at 200-cycle memory latency."""
    env = await setup(dut, 11)
    g = env.geo
    env.rate_model = True
    env.ready_prob = 1.0
    results = []
    for n, (log_n, limbs) in enumerate([(12, 8), (g.log_n_max, 4)]):
        await commit(env, n, log_n, limbs)
        env.set_ring(n, 0x50_0000 + 0x1000 * n, 2, n)
        env.ntt_busy, env.ntt_first = 0, None
        await run_one(env, n, ntt(limbs), 1)
        utilization = env.ntt_busy / (env.ntt_last - env.ntt_first)
        results.append(utilization)
        dut._log.info(f"CMD_NTT_FEED build={g.build} N={1 << log_n} limbs={limbs} "
                      f"utilization={100 * utilization:.1f}%")
    assert all(u >= 0.9 for u in results), results
    env.check()


@cocotb.test(**TIMEOUT)
async def partition_wait_and_capacity(dut):
    """A job whose partition does not fit waits, a job that fits passes it, and none overlap."""
    env = await setup(dut, 12)
    g = env.geo
    assert g.spad_rows < NBUF * g.rows(g.log_n_max), "needs the build with a reduced scratchpad"
    big = g.log_n_max - 1
    await commit(env, 0, big, 8)
    await commit(env, 1, 12, 8)
    await commit(env, 2, g.log_n_max, 2)
    assert 2 * NBUF * g.rows(big) > g.spad_rows >= NBUF * (g.rows(big) + g.rows(12))

    # Over the capacity
    env.set_ring(0, 0x60_0000, 2, 2)
    status = await run_one(env, 0, ntt(1), 1)
    assert (status["code"], status["cause"]) == (CODE_FAULT, CAUSE["CAPACITY"]) and not status["ran"]

    env.task_delay = (60, 120)
    env.set_ring(1, 0x61_0000, 2, 0)
    env.set_ring(2, 0x62_0000, 2, 0)
    env.set_ring(3, 0x63_0000, 2, 1)
    env.put(1, ntt(8))
    await env.wait_for(lambda: env.job_log, 2000, "first large job")
    env.put(2, ntt(2))
    # The second large job is picked and then waits for space, so it takes no reference yet
    await env.wait_for(lambda: [f for f in env.fetches if f[1] == 2], 500, "fetch of the second large job")
    await env.cycles(80)
    assert len(env.acquires) == 2 and env.statuses(1) == []
    env.put(3, ntt(2))
    await env.wait_for(lambda: len(env.statuses(3)) == 1, 40000, "small job")
    await env.wait_for(lambda: len(env.statuses(2)) == 1, 40000, "second large job")
    start = {c: min(t[0] for t in env.tasks if t[3]["ctx"] == c) for c in (1, 2, 3)}
    end_of_first = min(cycle for cycle, _ in env.job_ends if cycle > start[1])
    # The small job fits beside the first large job, so it passes the waiting one
    assert start[3] < start[2] and end_of_first < start[2], (end_of_first, start)
    assert all(s["code"] == CODE_DONE for c in (1, 2, 3) for s in env.statuses(c))
    env.check()


# Cycles a waiting job lets fitting jobs pass before it keeps its range
WAIT_AGE_MAX = 1024


@cocotb.test(**TIMEOUT)
async def waiting_job_age_bound(dut):
    """Jobs that fit pass a waiting job until its age bound, and then its range drains.

    Three contexts keep jobs of a quarter of the scratchpad's rows queued, so without
    the bound a job of two thirds of it could wait for ever. It must start within the
    bound plus two of the others' jobs, after at least one of them passed it.
    """
    env = await setup(dut, 13)
    g = env.geo
    big = g.log_n_max - 1
    assert g.spad_rows == 3 * NBUF * g.rows(big - 1) == 3 * NBUF * g.rows(big) // 2, \
        "needs the build with a reduced scratchpad"
    await commit(env, 0, big, 8)
    await commit(env, 1, big - 1, 8)
    others = (1, 2, 3)
    for c in others:
        env.set_ring(c, 0x70_0000 + 0x1_0000 * c, 3, 1)
    env.set_ring(4, 0x74_0000, 2, 0)
    env.task_delay = (20, 40)
    put = {c: 0 for c in others}
    state = {"running": True}

    async def feed():
        while state["running"]:
            for c in others:
                while put[c] - len(env.statuses(c)) < 2:
                    env.put(c, ntt(2, src=SRC + 0x10_0000 * c, dst=DST + 0x10_0000 * c))
                    put[c] += 1
            await env.cycles(8)

    feeder = cocotb.start_soon(feed())
    await env.cycles(400)
    env.put(4, ntt(8))
    await env.wait_for(lambda: [f for f in env.fetches if f[1] == 4], 500, "fetch of the large job")
    fetched = max(f[0] for f in env.fetches if f[1] == 4)
    await env.wait_for(lambda: [t for t in env.tasks if t[3]["ctx"] == 4], 40000,
                       "start of the large job")
    started = min(t[0] for t in env.tasks if t[3]["ctx"] == 4)
    await env.wait_for(lambda: len(env.statuses(4)) == 1, 40000, "end of the large job")
    state["running"] = False
    await feeder
    await env.wait_for(lambda: env.idle(), 40000, "the other jobs")
    await env.cycles(5)

    # Passing jobs, and the longest job of the others from its first task to its end
    passed = [t for t in env.tasks if t[3]["ctx"] in others and fetched < t[0] < started]
    longest = 0
    for c in others:
        previous = 0
        for ended in sorted(status["cycle"] for status in env.statuses(c)):
            first = min(t[0] for t in env.tasks if t[3]["ctx"] == c and t[0] >= previous)
            longest = max(longest, ended - first)
            previous = ended
    dut._log.info(f"CMD_WAIT_AGE build={g.build} wait={started - fetched} longest_job={longest} "
                  f"passed_tasks={len(passed)}")
    assert passed, "no job passed the waiting job"
    assert started - fetched <= WAIT_AGE_MAX + 2 * longest + 400, (started, fetched, longest)
    assert env.statuses(4)[0]["code"] == CODE_DONE, env.statuses(4)
    assert all(s["code"] == CODE_DONE for c in others for s in env.statuses(c))
    env.check()


@cocotb.test(**TIMEOUT)
async def transform_defers_last_slot(dut):
    """A transform leaves the last free job slot to another kind of job while the others transform.

    Every job slot runs a long NTT while a context whose turn comes first queues an
    NTT and the next one an ADD. When a slot frees, the ADD must start first. With no
    other kind of job the next NTT still starts once the pick has gone round.
    """
    env = await setup(dut, 16)
    g = env.geo
    await commit(env, 0, 12, 8)
    env.ntt_delay = (400, 400)
    env.task_delay = (10, 20)
    holders = list(range(1, g.jobs + 1))
    later, other = g.jobs + 1, g.jobs + 2
    for c in holders + [later, other]:
        env.set_ring(c, 0x90_0000 + 0x1_0000 * c, 2, 0)
    for c in holders:
        env.put(c, ntt(8, src=SRC + 0x10_0000 * c, dst=DST + 0x10_0000 * c))
    await env.wait_for(lambda: len({t[3]["ctx"] for t in env.tasks}) == len(holders), 2000,
                       "the holding transforms")
    env.put(later, ntt(1, src=SRC + 0x10_0000 * later, dst=DST + 0x10_0000 * later))
    env.put(other, op(OP_ADD, 1))
    await env.wait_for(lambda: {f[1] for f in env.fetches} >= {later, other}, 500,
                       "fetch of the two queued jobs")
    assert not env.job_ends, "a holding transform ended before the queued jobs were fetched"
    await env.wait_for(lambda: all(len(env.statuses(c)) == 1 for c in (later, other)), 40000,
                       "the two queued jobs")
    start = {c: min(t[0] for t in env.tasks if t[3]["ctx"] == c) for c in (later, other)}
    assert start[other] < start[later], start

    # Transforms only: the last slot still fills
    env.put(later, ntt(1, src=SRC + 0x10_0000 * later, dst=DST + 0x10_0000 * later))
    for c in holders:
        env.put(c, ntt(8, src=SRC + 0x10_0000 * c, dst=DST + 0x10_0000 * c))
    await env.wait_for(lambda: all(len(env.statuses(c)) == 2 for c in holders + [later]), 80000,
                       "transforms only")
    assert all(s["code"] == CODE_DONE for s in env.status_writes), env.status_writes
    await env.wait_for(lambda: env.idle(), 40000, "idle")
    env.check()


# A request on every cycle from the doorbell to past the dispatch meets the
# dispatcher once between its read of the descriptor and its issue of the job
SCAN_OFFSETS = range(0, 40)

# Encoding of the dispatcher's issue state
DISP_ISSUE = 3


def scan_setup(env):
    env.ready_prob = 1.0
    env.fetch_delay = (6, 6)
    env.task_delay = (30, 30)
    env.ntt_delay = (30, 30)


async def settle(env, c):
    def quiet():
        state = env.state(c)
        return env.idle() and not state["busy"] and not state["killing"]

    await env.wait_for(quiet, 5000, f"context {c} to settle")


@cocotb.test(**TIMEOUT)
async def kill_at_dispatch(dut):
    """A kill on each cycle from the dispatcher's descriptor read to past its issue: no job survives it."""
    env = await setup(dut, 15)
    scan_setup(env)
    await commit(env, 0, 12, 2)
    # The dispatcher's read and state are not on ports, so they are read inside the unit
    disp = dut.u_cmd.u_disp
    c = 4
    outcomes = []
    landed = []
    for delay in range(8):
        env.set_ring(c, 0xB0_0000, 2, 0)
        await env.cycles(3)
        events, statuses, dispatches = len(env.ctx_events(c)), len(env.statuses(c)), len(env.dispatches)
        env.put(c, ntt(2))
        await env.wait_for(lambda: int(disp.desc_rd_en_o.value) and int(disp.desc_rd_ctx_o.value) == c,
                           500, "descriptor read")
        await env.cycles(delay)
        env.kill(c)
        await env.wait_for(lambda: int(dut.kill_valid_i.value), 10, "kill pulse")
        landed.append(int(disp.state_q.value))
        await env.wait_for(lambda: len(env.ctx_events(c)) > events, 5000, f"kill after delay {delay}")
        await settle(env, c)

        new_statuses = [(s["code"], s["cause"]) for s in env.statuses(c)[statuses:]]
        dispatched = len(env.dispatches) > dispatches
        assert env.ctx_events(c)[events:] == [(EVENT_KILLED, 0, 0)], (delay, env.ctx_events(c)[events:])
        if dispatched:
            assert new_statuses == [(CODE_KILLED, CAUSE["KILL"])], (delay, new_statuses)
        else:
            assert new_statuses == [], (delay, new_statuses)
        outcomes.append(dispatched)

    # One kill met the issue cycle and cancelled it; later ones killed the job
    assert DISP_ISSUE in landed, landed
    assert not outcomes[landed.index(DISP_ISSUE)] and outcomes[-1], (landed, outcomes)
    assert env.slots[0].refcount == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def kill_around_dispatch(dut):
    """A kill on every cycle from the doorbell to past the dispatch: the job is not dispatched or ends killed."""
    env = await setup(dut, 15)
    scan_setup(env)
    await commit(env, 0, 12, 2)
    c = 4
    outcomes = []
    for offset in SCAN_OFFSETS:
        env.set_ring(c, 0xB0_0000, 2, 0)
        await env.cycles(3)
        events, statuses, dispatches = len(env.ctx_events(c)), len(env.statuses(c)), len(env.dispatches)
        env.put(c, ntt(2))
        await env.cycles(offset)
        env.kill(c)
        await env.wait_for(lambda: len(env.ctx_events(c)) > events, 5000, f"kill at offset {offset}")
        await settle(env, c)

        new_statuses = [(s["code"], s["cause"]) for s in env.statuses(c)[statuses:]]
        dispatched = len(env.dispatches) > dispatches
        assert env.ctx_events(c)[events:] == [(EVENT_KILLED, 0, 0)], (offset, env.ctx_events(c)[events:])
        if dispatched:
            assert new_statuses == [(CODE_KILLED, CAUSE["KILL"])], (offset, new_statuses)
        else:
            assert new_statuses == [], (offset, new_statuses)
        outcomes.append(dispatched)

    # The scan spans the dispatch: early kills find no job, later ones kill it
    first = outcomes.index(True) if True in outcomes else None
    assert first is not None and first > 0 and all(outcomes[first:]), outcomes
    assert env.slots[0].refcount == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def bind_at_dispatch(dut):
    """A BIND change on every cycle around the dispatch: the job runs on the binding at its dispatch."""
    env = await setup(dut, 16)
    scan_setup(env)
    await commit(env, 0, 12, 2)
    await commit(env, 1, 13, 2)
    await commit(env, 1, 13, 2)
    epochs = {0: env.slots[0].epoch, 1: env.slots[1].epoch}
    assert epochs[0] != epochs[1]
    c = 9
    env.set_ring(c, 0xC0_0000, 4, 0)
    ran_on = []
    for count, offset in enumerate(SCAN_OFFSETS, start=1):
        env.bind(c, 0)
        await env.cycles(3)
        env.put(c, ntt(2))
        await env.cycles(offset)
        env.bind(c, 1)
        await env.wait_for(lambda: len(env.statuses(c)) == count, 5000, f"job at offset {offset}")
        await settle(env, c)

        status = env.statuses(c)[-1]
        _, ctx, slot = env.dispatches[-1]
        assert ctx == c and status["code"] == CODE_DONE, (offset, status)
        assert status["epoch"] == epochs[slot], (offset, slot, status)
        assert env.job_log[-1].slot == slot and env.job_log[-1].log_n == 12 + slot, offset
        ran_on.append(slot)

    # The scan spans the dispatch: late changes find the job on the old slot
    assert ran_on[0] == 1 and ran_on[-1] == 0 and ran_on == sorted(ran_on, reverse=True), ran_on
    assert all(s.refcount == 0 for s in env.slots)
    env.check()


@cocotb.test(**TIMEOUT)
async def commit_at_dispatch(dut):
    """A commit of the bound slot on every cycle around the dispatch: no job runs on a pending slot."""
    env = await setup(dut, 17)
    scan_setup(env)
    await commit(env, 0, 12, 2)
    c = 11
    env.set_ring(c, 0xD0_0000, 4, 0)
    waited = []
    for count, offset in enumerate(SCAN_OFFSETS, start=1):
        epoch = env.slots[0].epoch
        env.put(c, ntt(2))
        await env.cycles(offset)
        env.commit(0, 12, 2)
        await env.wait_for(lambda: len(env.statuses(c)) == count, 5000, f"job at offset {offset}")
        await env.wait_for(lambda: not env.slots[0].pending, 5000, f"commit at offset {offset}")
        await settle(env, c)

        # Before the commit the job holds it off; after it the job takes the new epoch
        status = env.statuses(c)[-1]
        _, _, acquired_epoch = env.acquires[-1]
        assert status["code"] == CODE_DONE and status["epoch"] == acquired_epoch, (offset, status)
        assert env.slots[0].epoch == epoch + 1, offset
        waited.append(acquired_epoch == epoch + 1)

    assert waited[0] and not waited[-1] and waited == sorted(waited, reverse=True), waited
    assert env.slots[0].refcount == 0
    env.check()


@cocotb.test(**TIMEOUT)
async def every_opcode(dut):
    """Every opcode in both domains over several contexts, each result checked as a dataflow."""
    env = await setup(dut, 31)
    g = env.geo
    await commit(env, 0, 12, 6, 4)
    await commit(env, 1, g.log_n_max, 3, 2)
    jobs = [
        op(OP_NTT, 3), op(OP_INTT, 2), op(OP_ADD, 5), op(OP_SUB, 1), op(OP_MUL, 4), op(OP_MAC, 5),
        op(OP_AUTO, 4, galois=5), op(OP_AUTO, 3, galois=2 * 4096 - 1, flags=1),
        op(OP_RESCALE, 6), op(OP_RESCALE, 2, flags=1), op(OP_MODSWITCH, 5),
        op(OP_MODSWITCH, 3, flags=1), bconv(3, 2, 0, 4), bconv(4, 6, 6, 0), bconv(1, 1, 9, 3),
        op(OP_ADD, 10, addr2=SRC), op(OP_MAC, 3, addr1=SRC), op(OP_RESCALE, 4, addr2=SRC),
    ]
    contexts = [2, 5, 7]
    for n, c in enumerate(contexts):
        env.set_ring(c, 0x20_0000 + 0x1000 * c, 4, 0)
    for n, desc in enumerate(jobs):
        c = contexts[n % len(contexts)]
        shift = 0x100_0000 * (n % len(contexts))
        word = desc
        for k in (1, 2, 3):
            word += shift << (64 * k)
        env.put(c, word)
    await env.wait_for(lambda: len(env.status_writes) == len(jobs) and env.idle(), 200000, "all jobs")
    codes = [(s["ctx"], s["code"], s["cause"]) for s in env.status_writes]
    assert all(code == CODE_DONE for _, code, _ in codes), codes

    # The same at the largest ring degree, on another slot
    env.bind(2, 1)
    for desc in (op(OP_MAC, 3), op(OP_RESCALE, 3, flags=1), bconv(2, 3, 0, 2), op(OP_AUTO, 2, galois=3)):
        env.put(2, desc)
    await env.wait_for(lambda: len(env.status_writes) == len(jobs) + 4 and env.idle(), 200000, "large jobs")
    assert all(s["code"] == CODE_DONE for s in env.status_writes), env.status_writes[-4:]
    assert all(s.refcount == 0 for s in env.slots)
    env.check()


@cocotb.test(**TIMEOUT)
async def opcode_checks(dut):
    """FIELD, ALIGN and CAPACITY rules of every opcode, each followed by a job that runs."""
    env = await setup(dut, 32)
    g = env.geo
    await commit(env, 0, 12, 6, 4)
    await commit(env, 1, g.log_n_max, 24, 24)
    c = 6
    env.set_ring(c, 0x50_0000, 5, 0)
    n2 = 2 * 4096
    cases = [
        (0, op(OP_ADD, 11), "FIELD", 0),
        (0, op(OP_ADD, 0), "FIELD", 0),
        (0, op(OP_MUL, 2, flags=1), "FIELD", 0),
        (0, op(OP_SUB, 2, galois=3), "FIELD", 0),
        (0, op(OP_MAC, 2, addr1=SRC1 + 0x20), "ALIGN", SRC1 + 0x20),
        (0, op(OP_ADD, 2, addr0=SRC + 1), "ALIGN", SRC + 1),
        (0, op(OP_AUTO, 2, galois=4), "FIELD", 0),
        (0, op(OP_AUTO, 2, galois=n2 + 1), "FIELD", 0),
        (0, op(OP_AUTO, 2, galois=5, flags=2), "FIELD", 0),
        (0, op(OP_AUTO, 2, galois=5, alpha=1), "FIELD", 0),
        (0, op(OP_AUTO, 2, galois=n2 - 1, addr1=3), "DONE", 0),
        (0, op(OP_RESCALE, 1), "FIELD", 0),
        (0, op(OP_MODSWITCH, 7), "FIELD", 0),
        (0, op(OP_RESCALE, 2, flags=3), "FIELD", 0),
        (0, op(OP_MODSWITCH, 2, galois=1), "FIELD", 0),
        (0, op(OP_RESCALE, 3, addr1=TABLE + 0x200), "ALIGN", TABLE + 0x200),
        (0, op(OP_MODSWITCH, 6, flags=1), "DONE", 0),
        (0, bconv(2, 0, 0, 4), "FIELD", 0),
        (0, bconv(0, 2, 0, 4), "FIELD", 0),
        (0, bconv(2, 2, 9, 0), "FIELD", 0),
        (0, bconv(2, 2, 0, 9), "FIELD", 0),
        (0, bconv(3, 2, 0, 2), "FIELD", 0),
        (0, bconv(3, 2, 3, 2), "FIELD", 0),
        (0, bconv(2, 2, 0, 4, flags=1), "FIELD", 0),
        (0, bconv(2, 2, 0, 4) | (1 << 48), "FIELD", 0),
        (0, bconv(2, 2, 0, 4, addr2=DST + 0x10), "ALIGN", DST + 0x10),
        (0, bconv(3, 2, 0, 3), "DONE", 0),
        (1, bconv(49, 1, 0, 49), "FIELD", 0),
        (0, bconv(3, 2, 0, 3, addr2=SRC + 2 * 0x4800), "FIELD", 0),
        (0, bconv(3, 2, 0, 3, addr2=TABLE - 0x4800), "FIELD", 0),
        (1, bconv(20, 2, 0, 20), "DONE", 0),
        (1, bconv(19, 2, 0, 19), "DONE", 0),
        (1, bconv(40, 5, 0, 40, addr0=0x1000_0000, addr1=0x1400_0000, addr2=0x1800_0000),
         "DONE", 0),
        (1, op(OP_RESCALE, 24), "DONE", 0),
        (1, op(OP_RESCALE, 25), "FIELD", 0),
        (0, desc_word(OP_KEYSWITCH, 2, addr0=SRC, addr2=DST), "FIELD", 0),
        (0, desc_word(0x0C, 2, addr0=SRC, addr2=DST), "OPCODE", 0),
    ]
    for count, (slot, desc, cause, addr) in enumerate(cases, start=1):
        env.bind(c, slot)
        status = await run_one(env, c, desc, count)
        await env.wait_for(lambda: len(env.ctx_events(c)) == count, 400, "event")
        if cause == "DONE":
            assert status["code"] == CODE_DONE, (count, status)
            assert env.ctx_events(c)[-1] == (EVENT_DONE, 0, 0)
            continue
        assert (status["code"], status["cause"]) == (CODE_FAULT, CAUSE[cause]), (count, status)
        assert not status["ran"], "a job that failed its checks issued tasks"
        assert env.ctx_events(c)[-1] == (EVENT_FAULT, CAUSE[cause], addr), env.ctx_events(c)[-1]
        env.clear(c)
        await env.cycles(3)
    assert all(s.refcount == 0 for s in env.slots)
    env.check()


@cocotb.test(**TIMEOUT)
async def bconv_groups(dut):
    """Conversions with one to nine outputs: groups of four, their last flags and two output groups in flight."""
    env = await setup(dut, 33)
    g = env.geo
    await commit(env, 0, 12, 20, 20)
    env.set_ring(3, 0x60_0000, 4, 0)
    env.set_ring(4, 0x61_0000, 4, 0)
    env.aux_delay["bconv"] = (5, 30)
    shapes = [(5, 9, 0, 5), (2, 1, 30, 0), (7, 4, 10, 20), (1, 8, 39, 0), (12, 5, 0, 12)]
    for n, (limbs, outputs, first_source, first_dest) in enumerate(shapes):
        env.put(3 + n % 2, bconv(limbs, outputs, first_source, first_dest,
                                 addr0=SRC + 0x100_0000 * n, addr2=DST + 0x100_0000 * n))
    await env.wait_for(lambda: len(env.status_writes) == len(shapes) and env.idle(), 200000, "conversions")
    assert all(s["code"] == CODE_DONE for s in env.status_writes), env.status_writes
    for job in env.job_log:
        flags = [t[3]["subop"] & 1 for t in env.tasks if t[2] == "bconv" and t[3]["ctx"] == job.ctx
                 and job.alpha == len([1 for u in env.tasks if u[2] == "bconv" and u[3]["ctx"] == job.ctx])]
        assert not flags or sum(flags) == -(-job.alpha // 4), (job.alpha, flags)
    env.check()


@cocotb.test(**TIMEOUT)
async def degree_switch_back_to_back(dut):
    """One context runs a job at the largest N and, right behind it, a job at N = 2^12 on another slot."""
    env = await setup(dut, 34)
    g = env.geo
    await commit(env, 0, g.log_n_max, 3)
    await commit(env, 1, 12, 3)
    epochs = {slot: env.slots[slot].epoch for slot in (0, 1)}
    c = 3
    env.set_ring(c, 0xE0_0000, 2, 0)
    env.put(c, ntt(3))
    env.put(c, ntt(2, src=SRC + 0x10_0000, dst=DST + 0x10_0000, opcode=OP_INTT))
    await env.wait_for(lambda: env.dispatches, 2000, "dispatch of the first job")
    env.bind(c, 1)
    await env.wait_for(lambda: len(env.statuses(c)) == 2, 40000, "both jobs")
    await env.cycles(5)

    assert [(s["code"], s["epoch"]) for s in env.statuses(c)] == [(CODE_DONE, epochs[0]),
                                                                  (CODE_DONE, epochs[1])]
    assert [(job.slot, job.log_n) for job in env.job_log] == [(0, g.log_n_max), (1, 12)]
    assert [slot for _, _, slot in env.dispatches] == [0, 1]
    assert all(s.refcount == 0 for s in env.slots)
    env.check()


@cocotb.test(**TIMEOUT)
async def every_degree_both_directions(dut):
    """An NTT and an INTT job at every N of the build, each context on a slot of its own N."""
    env = await setup(dut, 35)
    g = env.geo
    degrees = list(range(12, g.log_n_max + 1))
    for slot, log_n in enumerate(degrees):
        await commit(env, slot, log_n, 2)
    contexts = [1 + slot for slot in range(len(degrees))]
    for slot, c in enumerate(contexts):
        env.set_ring(c, 0xF0_0000 + 0x1000 * c, 2, slot)
        offset = 0x100_0000 * c
        env.put(c, ntt(2, src=SRC + offset, dst=DST + offset))
        env.put(c, ntt(2, src=DST + offset, dst=SRC1 + offset, opcode=OP_INTT))
    await env.wait_for(lambda: all(len(env.statuses(c)) == 2 for c in contexts) and env.idle(),
                       80000, "jobs at every N")
    await env.cycles(5)

    for slot, c in enumerate(contexts):
        assert [s["code"] for s in env.statuses(c)] == [CODE_DONE] * 2, (c, env.statuses(c))
        ran = [(job.opcode, job.log_n) for job in env.job_log if job.ctx == c]
        assert ran == [(OP_NTT, degrees[slot]), (OP_INTT, degrees[slot])], (c, ran)
    assert all(s.refcount == 0 for s in env.slots)
    env.check()


@cocotb.test(**TIMEOUT)
async def fetch_errors(dut):
    """An error on a descriptor fetch faults the context with cause FETCH and consumes nothing.

    The first case fetches the first descriptor of an idle context. In the
    second, the next descriptor's fetch fails while the context's job runs, and
    that job still finishes with its own status. After CLEAR_FAULT the failed
    descriptors are fetched again and run.
    """
    env = await setup(dut, 36)
    await commit(env, 0, 12, 4)
    c = 5
    env.set_ring(c, 0xA0_0000, 2, 0)

    # Idle context
    env.fetch_err.add(env.desc_addr(c, 0))
    env.put(c, ntt(2))
    await env.wait_for(lambda: env.ctx_events(c), 2000, "fetch fault")
    await env.cycles(20)
    assert env.ctx_events(c) == [(EVENT_FAULT, CAUSE["FETCH"], env.desc_addr(c, 0))], env.ctx_events(c)
    state = env.state(c)
    assert (state["head"], state["busy"], state["faulted"]) == (0, 0, 1), state
    assert not env.statuses(c) and not env.dispatches

    env.fetch_err.clear()
    env.clear(c)
    await env.wait_for(lambda: env.statuses(c), 20000, "the failed descriptor after the clear")
    status = env.statuses(c)[0]
    assert status["code"] == CODE_DONE and status["index"] == 0, status

    # Fetch ahead of a running job
    env.task_delay = (60, 100)
    env.put(c, ntt(4, src=SRC + 0x20_0000))
    await env.wait_for(lambda: len(env.dispatches) == 2, 2000, "dispatch of the running job")
    env.fetch_err.add(env.desc_addr(c, 2))
    env.put(c, ntt(2, src=SRC + 0x30_0000))
    await env.wait_for(lambda: len(env.statuses(c)) == 2 and len(env.ctx_events(c)) == 4, 20000,
                       "running job and fetch fault")
    await env.cycles(50)
    assert sorted(env.ctx_events(c)[2:]) == sorted([(EVENT_DONE, 0, 0),
                                                    (EVENT_FAULT, CAUSE["FETCH"], env.desc_addr(c, 2))])
    assert env.statuses(c)[1]["code"] == CODE_DONE and env.statuses(c)[1]["index"] == 1
    state = env.state(c)
    assert (state["head"], state["busy"], state["faulted"]) == (2, 0, 1), state
    assert len(env.dispatches) == 2

    env.fetch_err.clear()
    env.clear(c)
    await env.wait_for(lambda: len(env.ctx_events(c)) == 5, 20000, "the failed descriptor after the clear")
    assert env.ctx_events(c)[4] == (EVENT_DONE, 0, 0), env.ctx_events(c)
    assert env.statuses(c)[2]["code"] == CODE_DONE and env.statuses(c)[2]["index"] == 2
    assert env.state(c)["head"] == 3
    assert all(s.refcount == 0 for s in env.slots)
    env.check()


@cocotb.test(**TIMEOUT)
async def clear_meets_context_fault(dut):
    """CLEAR_FAULT in each cycle around a FETCH, DOORBELL or job fault.

    A fault is decided in the cycle before its event. A clear in that cycle or
    earlier leaves the context faulted, and a later one clears it, so the state
    agrees with the record that agt_csr keeps from the event.
    """
    env = await setup(dut, 38)
    await commit(env, 0, 12, 2)
    delay = 12
    env.fetch_delay = (delay, delay)
    env.swb_delay = (delay, delay)
    c = 6
    env.set_ring(c, 0xB0_0000, 2, 0)
    outcomes = {}

    def clears():
        return [cycle for cycle, index in env.clears if index == c]

    def faults():
        return [e[0] for e in env.events if e[1] == c and e[2] == EVENT_FAULT]

    async def judge(kind, lead, clears_before, faults_before):
        await env.wait_for(lambda: len(faults()) > faults_before and len(clears()) > clears_before, 4000,
                           f"{kind} fault and clear at lead {lead}")
        await env.cycles(20)
        fault, clear = faults()[faults_before], clears()[clears_before]
        faulted = env.state(c)["faulted"]
        assert faulted == int(clear < fault), (kind, lead, clear, fault, env.state(c))
        outcomes.setdefault(kind, set()).add(faulted)
        if faulted:
            assert not [f for f in env.fetches if f[1] == c and f[0] > fault], "fetch while faulted"
            env.clear(c)
            await env.cycles(5)

    # A descriptor fetch answered with an error, the clear placed from its response
    for lead in range(-3, 5):
        done = len(env.statuses(c))
        addr = env.desc_addr(c, env.ctx[c].tail)
        env.fetch_err.add(addr)

        def on_fetch(cycle, index, fetched, lead=lead, addr=addr):
            if index == c and fetched == addr and addr in env.fetch_err:
                env.fetch_err.discard(addr)
                env.at(cycle + delay + 1 + lead, "clear", c)

        env.on_fetch = on_fetch
        before = (len(clears()), len(faults()))
        env.put(c, ntt(1))
        await judge("FETCH", lead, *before)
        await env.wait_for(lambda: len(env.statuses(c)) == done + 1, 4000, "the descriptor after its clear")
        assert env.statuses(c)[-1]["code"] == CODE_DONE
    env.on_fetch = None

    # A TAIL past the ring, judged in the cycle after its doorbell
    for lead in range(-1, 5):
        tail = env.ctx[c].tail
        start = env.cycle + 4
        before = (len(clears()), len(faults()))
        env.at(start, "doorbell", (c, tail + 5))
        env.at(start + lead, "clear", c)
        await judge("DOORBELL", lead, *before)
        assert env.tail(c) == tail

    # A job that fails its checks, the clear placed from its status write
    for lead in range(-2, 9):
        done = len(env.statuses(c))

        def on_status(cycle, index, lead=lead):
            if index == c:
                env.at(cycle + delay + 1 + lead, "clear", c)

        env.on_status = on_status
        before = (len(clears()), len(faults()))
        env.put(c, ntt(2, flags=1))
        await judge("FIELD", lead, *before)
        assert env.statuses(c)[done]["cause"] == CAUSE["FIELD"]
    env.on_status = None

    assert all(seen == {0, 1} for seen in outcomes.values()) and len(outcomes) == 3, outcomes
    status = await run_one(env, c, ntt(1), len(env.statuses(c)) + 1)
    assert status["code"] == CODE_DONE
    env.check()
