"""Top-level tests of register, interrupt and request timing around job ends and kills."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from agt_env import AxiProfile, Env
from agt_model import block as b
from agt_model import desc as d
from agt_model.host import random_limbs
from agt_model.memory import limb_bytes
from top_tests import job_cycles, ntt_job, params_for, ready_slot, region, ring_base, rng_for

TIMEOUT_US = 20000
LATENCY = 40
OPERAND_SPAN = 4 * limb_bytes(12)

# Register timing of the Interface specification, section Job completion: the
# first read, counted from the event's edge to the edge that samples the read's
# first access cycle, that returns the new value
B_BUSY = 0
B_FAULTED = 0
B_FAULT_RECORD = 0
B_HEAD = 1
B_IRQ_STATUS = 2
B_COMPLETIONS = 0
B_IRQ_LINE = 3
FETCH_FAULTED = 1
FETCH_RECORD = 1
FETCH_IRQ_STATUS = 3
FETCH_IRQ_LINE = 4
KILL_BUSY = 0
KILL_KILLING = 1
KILL_TAIL = 1
KILL_HEAD = 2
KILL_CTRL = 3
KILL_IRQ_STATUS = 3
KILL_IRQ_LINE = 4
DOORBELL_IRQ_LINE = 3
IDLE_KILL_IRQ_LINE = 3

# Edges after the CTRL.KILL write completes within which the job raises its last request
KILL_REQUEST_STOP = 4


class Ports:
    """Requests, handshakes and interrupt lines, sampled at every falling edge.

    A falling edge's cycle number is that of the rising edge that follows it, so
    a handshake seen at falling edge k happens at rising edge k.
    """

    def __init__(self, env):
        self.env = env
        self.requests = []
        self.aw = []
        self.b = []
        self.r_errors = []
        self.irq = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        ports = range(self.env.build.axi_ports)
        fresh = {(port, kind): True for port in ports for kind in ("ar", "aw")}
        last_irq = None
        while True:
            await FallingEdge(dut.clk_i)
            cycle = self.env.cycle
            for port in ports:
                for kind in ("ar", "aw"):
                    valid = str(getattr(dut, f"m{port}_axi_{kind}valid").value) == "1"
                    if not valid:
                        fresh[port, kind] = True
                        continue
                    address = int(getattr(dut, f"m{port}_axi_{kind}addr").value)
                    if fresh[port, kind]:
                        self.requests.append((cycle, kind, address))
                    ready = str(getattr(dut, f"m{port}_axi_{kind}ready").value) == "1"
                    fresh[port, kind] = ready
                    if kind == "aw" and ready:
                        ident = int(getattr(dut, f"m{port}_axi_awid").value)
                        self.aw.append((cycle, port, ident, address))
                if (str(getattr(dut, f"m{port}_axi_rvalid").value) == "1"
                        and str(getattr(dut, f"m{port}_axi_rready").value) == "1"
                        and str(getattr(dut, f"m{port}_axi_rresp").value)[0] == "1"):
                    self.r_errors.append(cycle)
                if (str(getattr(dut, f"m{port}_axi_bvalid").value) == "1"
                        and str(getattr(dut, f"m{port}_axi_bready").value) == "1"):
                    self.b.append((cycle, port, int(getattr(dut, f"m{port}_axi_bid").value)))
            irq = str(dut.ctx_irq_o.value)
            if irq != last_irq:
                self.irq.append((cycle, int(irq.replace("x", "0").replace("X", "0"), 2)))
                last_irq = irq

    def status_aw(self, ctx, after):
        """The AW of a status write of the context's ring at or after a cycle."""
        low = ring_base(ctx)
        for entry in self.aw:
            if entry[0] >= after and low <= entry[3] < low + 0x1_0000:
                return entry
        return None

    def b_of(self, aw):
        cycle, port, ident, _ = aw
        for entry in self.b:
            if entry[0] >= cycle and entry[1] == port and entry[2] == ident:
                return entry[0]
        return None

    def irq_rise(self, ctx, after):
        for cycle, vector in self.irq:
            if cycle > after and vector >> ctx & 1:
                return cycle
        return None


async def raw_reads(env, address, start, stop):
    """Back-to-back APB reads of one register from a cycle to a cycle.

    Returns (access, data) per read, where access is the edge that samples the
    read's first access cycle. The register model is not consulted.
    """
    dut = env.dut
    samples = []
    # The driver of the register model leaves the bus at the rising edge after its
    # last PREADY, so the bus is taken from the next falling edge on
    await FallingEdge(dut.clk_i)
    while env.cycle < start:
        await FallingEdge(dut.clk_i)
    while env.cycle < stop:
        dut.apb_paddr.value = address
        dut.apb_pwrite.value = 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        await FallingEdge(dut.clk_i)
        dut.apb_penable.value = 1
        access = env.cycle
        while True:
            await FallingEdge(dut.clk_i)
            if str(dut.apb_pready.value) == "1":
                break
        samples.append((access, int(dut.apb_prdata.value)))
        await FallingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return samples


async def raw_write(env, address, data):
    """One APB write outside the register model. Returns the edge that samples PREADY."""
    dut = env.dut
    await FallingEdge(dut.clk_i)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    dut.apb_pwrite.value = 1
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    while True:
        await FallingEdge(dut.clk_i)
        if str(dut.apb_pready.value) == "1":
            break
    done = env.cycle
    await FallingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return done


async def wait_status_aw(env, ports, ctx, after, budget):
    for _ in range(budget):
        aw = ports.status_aw(ctx, after)
        if aw is not None:
            return aw
        await FallingEdge(env.dut.clk_i)
    raise AssertionError(f"context {ctx}: no status write within {budget} cycles")


def check_edge(env, label, samples, edge, new, first_new):
    """Reads from first_new cycles after the edge on must satisfy new, and earlier ones not."""
    print(f"TIMING {label} " + " ".join(f"{access - edge:+d}:{int(bool(new(data)))}"
                                         for access, data in samples))
    for access, data in samples:
        offset = access - edge
        if (offset >= first_new) != bool(new(data)):
            env.error(f"{label}: read at {offset:+d} cycles returned 0x{data:08x}, "
                      f"new value expected from {first_new:+d}")


def check_irq_line(env, ports, ctx, edge, line, event="B"):
    """ctx_irq_o rises exactly line cycles after the event's edge."""
    rise = ports.irq_rise(ctx, edge - 8)
    if rise != edge + line:
        env.error(f"ctx_irq_o rose at {rise}, {event} at {edge}, expected {line} later")


async def start_timed(dut, seed, limbs):
    """The environment at the fixed latency, its port watch and slot 0 ready at N = 2^12."""
    env = Env(dut, seed)
    await env.start(AxiProfile.fixed(LATENCY))
    ports = Ports(env)
    params = params_for(env.build, 12, limbs)
    await ready_slot(env, 0, params)
    return env, ports, params


async def sweep(env, ports, ctx, address, phase, submit):
    """Starts a job, reads one register around its status write's B and returns
    (samples, B edge)."""
    mark = env.cycle
    await submit()
    aw = await wait_status_aw(env, ports, ctx, mark, job_cycles(env, 2))
    start = aw[0] + LATENCY - 8 + phase
    samples = await raw_reads(env, address, start, start + 16)
    await ClockCycles(env.dut.clk_i, 8)
    edge = ports.b_of(aw)
    assert edge is not None, f"context {ctx}: no B for the status write"
    return samples, edge


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def register_timing(dut):
    """HEAD, COMPLETIONS, STATUS, IRQ_STATUS and the line around a done job's B."""
    env, ports, params = await start_timed(dut, 31, 1)
    rng = rng_for(env, 31)
    env.place_limbs(region(0), random_limbs(rng, params, 1))
    ctx = 1
    await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=b.IRQ_DONE)

    # One job first, so every count read below has a defined old value
    job = ntt_job(d.OP_NTT, 1, region(0), region(1))
    await env.submit(ctx, [job])
    await env.wait_idle(job_cycles(env, 1))

    checks = [
        ("HEAD", b.CTX_HEAD, 4, lambda old: lambda data: data != old["head"], B_HEAD),
        ("IRQ_STATUS", b.CTX_IRQ_STATUS, 4, lambda old: lambda data: data & b.IRQ_DONE,
         B_IRQ_STATUS),
        ("STATUS.BUSY", b.CTX_STATUS, 6, lambda old: lambda data: not data & 1, B_BUSY),
        ("COMPLETIONS", b.CTX_COMPLETIONS, 6,
         lambda old: lambda data: data != old["completions"], B_COMPLETIONS),
    ]
    for label, offset, period, new, first_new in checks:
        for phase in range(period):
            context = env.model.contexts[ctx]
            old = {"head": context.head, "completions": context.completions}
            await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_DONE)

            async def submit():
                await env.submit(ctx, [job])

            samples, edge = await sweep(env, ports, ctx, b.ctx_reg(ctx, offset), phase, submit)
            check_edge(env, label, samples, edge, new(old), first_new)
            check_irq_line(env, ports, ctx, edge, B_IRQ_LINE)
            await env.wait_idle(job_cycles(env, 1))
            if env.errors:
                raise AssertionError(env.errors[0])
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fault_timing(dut):
    """STATUS, FAULT_ADDR and the line around the B of a job that faults with READ."""
    env, ports, params = await start_timed(dut, 32, 1)
    ctx = 2
    await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=b.IRQ_FAULT)
    env.error_ranges.append((region(2), region(2) + 1024, "read"))
    job = ntt_job(d.OP_NTT, 1, region(2), region(3))
    checks = [
        ("STATUS.FAULTED", b.CTX_STATUS, 6, lambda data: data & 2, B_FAULTED),
        ("STATUS.FAULT_CAUSE", b.CTX_STATUS, 6, lambda data: data >> 8 & 0xFF == d.CAUSE_READ,
         B_FAULT_RECORD),
        ("FAULT_ADDR_LO", b.CTX_FAULT_ADDR_LO, 6, lambda data: data == region(2) & 0xFFFFFFFF,
         B_FAULT_RECORD),
    ]
    for label, offset, period, new, first_new in checks:
        for phase in range(period):
            async def submit():
                await env.submit(ctx, [job])

            samples, edge = await sweep(env, ports, ctx, b.ctx_reg(ctx, offset), phase, submit)
            check_edge(env, label, samples, edge, new, first_new)
            check_irq_line(env, ports, ctx, edge, B_IRQ_LINE)
            await env.wait_idle(job_cycles(env, 1))
            await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT)
            await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
            if env.errors:
                raise AssertionError(env.errors[0])
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def kill_timing(dut):
    """Requests after a kill write, and the registers around the killed job's B."""
    env, ports, params = await start_timed(dut, 33, 4)
    rng = rng_for(env, 33)
    env.place_limbs(region(4), random_limbs(rng, params, 4))
    env.place_limbs(region(5), random_limbs(rng, params, 4))
    ctx = 3
    await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=b.IRQ_KILLED)

    # A short job first, so HEAD is not zero when the kill starts
    short = ntt_job(d.OP_NTT, 1, region(4), region(7))
    job = d.Descriptor(opcode=d.OP_ADD, limbs=4, addr=[region(4), region(5), region(6), 0, 0, 0])
    operands = [(region(index), region(index) + OPERAND_SPAN) for index in (4, 5, 6)]
    checks = [
        ("HEAD", b.CTX_HEAD, 4, lambda data: data == 0, KILL_HEAD),
        ("STATUS.BUSY", b.CTX_STATUS, 6, lambda data: not data & 1, KILL_BUSY),
        ("STATUS.KILLING", b.CTX_STATUS, 6, lambda data: not data & 4, KILL_KILLING),
        ("CTRL.ENABLE", b.CTX_CTRL, 4, lambda data: not data & 1, KILL_CTRL),
        ("TAIL", b.CTX_TAIL, 6, lambda data: data == 0, KILL_TAIL),
        ("IRQ_STATUS", b.CTX_IRQ_STATUS, 4, lambda data: data & b.IRQ_KILLED, KILL_IRQ_STATUS),
    ]
    latest = 0
    trial = 0
    for label, offset, period, new, first_new in checks:
        for phase in range(period):
            delay = 20 + 37 * trial % 500
            trial += 1
            ends = len(env.ends)
            await env.submit(ctx, [short, job])
            while len(env.ends) == ends:
                await ClockCycles(dut.clk_i, 4)
            await ClockCycles(dut.clk_i, delay)
            if env.model.contexts[ctx].job is None:
                raise AssertionError(f"the job ended within {delay} cycles, before the kill")
            await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_KILL)
            killed = env.cycle
            aw = await wait_status_aw(env, ports, ctx, killed, job_cycles(env, 4))
            start = aw[0] + LATENCY - 8 + phase
            samples = await raw_reads(env, b.ctx_reg(ctx, offset), start, start + 16)
            await env.wait_idle(job_cycles(env, 4))
            edge = ports.b_of(aw)
            after = [entry[0] - killed for entry in ports.requests if entry[0] > killed
                     and any(low <= entry[2] < high for low, high in operands)]
            if after:
                latest = max(latest, max(after))
                if max(after) > KILL_REQUEST_STOP:
                    env.error(f"kill {delay} cycles into the job: request {max(after)} cycles "
                              f"after the kill write completed")
            check_edge(env, label, samples, edge, new, first_new)
            check_irq_line(env, ports, ctx, edge, KILL_IRQ_LINE)
            await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_KILLED)
            await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE)
            if env.errors:
                raise AssertionError(env.errors[0])
    print(f"TIMING kill request stop build={env.build.name} trials={trial} latest={latest}")
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def first_completion_read(dut):
    """COMPLETIONS read around the B of each context's first job after reset."""
    env, ports, params = await start_timed(dut, 34, 1)
    rng = rng_for(env, 34)
    env.place_limbs(region(0), random_limbs(rng, params, 1))
    job = ntt_job(d.OP_NTT, 1, region(0), region(1))
    for phase in range(6):
        ctx = 4 + phase
        await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=0)

        async def submit():
            await env.submit(ctx, [job])

        samples, edge = await sweep(env, ports, ctx, b.ctx_reg(ctx, b.CTX_COMPLETIONS), phase,
                                    submit)
        check_edge(env, "first COMPLETIONS", samples, edge, lambda data: data == 1,
                   B_COMPLETIONS)
        for access, data in samples:
            if data > 1:
                env.error(f"context {ctx}: COMPLETIONS read {access - edge:+d} cycles after "
                          f"the B of its first job returned 0x{data:08x}")
        await env.wait_idle(job_cycles(env, 1))
    await env.check_registers()
    await env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def context_fault_timing(dut):
    """Registers and the line after a DOORBELL fault, an idle kill and a FETCH fault."""
    env, ports, params = await start_timed(dut, 35, 1)

    # DOORBELL, from the edge at which the TAIL write completes. Every read that
    # follows the write sees the fault.
    ctx = 5
    await env.setup_ring(ctx, ring_base(ctx), log2=1, bind=0, irq_enable=b.IRQ_FAULT)
    await env.write(b.ctx_reg(ctx, b.CTX_TAIL), 3)
    written = env.cycle
    status = await raw_reads(env, b.ctx_reg(ctx, b.CTX_STATUS), 0, env.cycle + 2)
    irq = await raw_reads(env, b.ctx_reg(ctx, b.CTX_IRQ_STATUS), 0, env.cycle + 2)
    if status[0][1] != (d.CAUSE_DOORBELL << 8 | 2) or not irq[0][1] & b.IRQ_FAULT:
        env.error(f"DOORBELL fault not seen by reads at {status[0][0] - written:+d} and "
                  f"{irq[0][0] - written:+d} cycles: STATUS 0x{status[0][1]:x}, "
                  f"IRQ_STATUS 0x{irq[0][1]:x}")
    rise = ports.irq_rise(ctx, written - 8)
    if rise != written + DOORBELL_IRQ_LINE:
        env.error(f"ctx_irq_o rose {rise - written} cycles after the TAIL write, expected "
                  f"{DOORBELL_IRQ_LINE}")
    await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT)
    await env.write(b.ctx_reg(ctx, b.CTX_TAIL), 0)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)

    # Kill of an idle context, which ends before any read that follows the write
    ctx = 7
    await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=b.IRQ_KILLED)
    await env.write(b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_KILL)
    written = env.cycle
    for offset, killed in ((b.CTX_STATUS, lambda data: data == 0),
                           (b.CTX_IRQ_STATUS, lambda data: data == b.IRQ_KILLED),
                           (b.CTX_CTRL, lambda data: data == 0)):
        samples = await raw_reads(env, b.ctx_reg(ctx, offset), 0, env.cycle + 2)
        if not killed(samples[0][1]):
            env.error(f"idle kill: register 0x{offset:02x} read at "
                      f"{samples[0][0] - written:+d} cycles returned 0x{samples[0][1]:x}")
    rise = ports.irq_rise(ctx, written - 8)
    if rise != written + IDLE_KILL_IRQ_LINE:
        env.error(f"ctx_irq_o rose {rise - written} cycles after the kill write, expected "
                  f"{IDLE_KILL_IRQ_LINE}")
    await env.write(b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_KILLED)

    # FETCH, from the R beat with the error. The register model does not predict
    # fetch faults, so this context is driven and checked outside it.
    ctx = 6
    await env.setup_ring(ctx, ring_base(ctx), log2=6, bind=0, irq_enable=b.IRQ_FAULT)
    env.contexts_used.discard(ctx)
    checks = [
        ("STATUS.FAULTED", b.CTX_STATUS, 6, lambda data: data & 2, FETCH_FAULTED),
        ("STATUS.FAULT_CAUSE", b.CTX_STATUS, 6,
         lambda data: data >> 8 & 0xFF == d.CAUSE_FETCH, FETCH_RECORD),
        ("FAULT_ADDR_LO", b.CTX_FAULT_ADDR_LO, 6, lambda data: data != 0, FETCH_RECORD),
        ("IRQ_STATUS", b.CTX_IRQ_STATUS, 4, lambda data: data & b.IRQ_FAULT, FETCH_IRQ_STATUS),
    ]
    entry = ring_base(ctx)
    for label, offset, period, new, first_new in checks:
        for phase in range(period):
            env.error_ranges.append((entry, entry + d.DESC_BYTES, "read"))
            mark = env.cycle
            await raw_write(env, b.ctx_reg(ctx, b.CTX_TAIL), 1)
            fetch = None
            while fetch is None:
                await FallingEdge(dut.clk_i)
                fetch = next((cycle for cycle, kind, address in ports.requests
                              if cycle > mark and kind == "ar" and address == entry), None)
            start = fetch + LATENCY - 8 + phase
            samples = await raw_reads(env, b.ctx_reg(ctx, offset), start, start + 16)
            env.error_ranges.clear()
            edge = next((cycle for cycle in ports.r_errors if cycle > fetch), None)
            assert edge is not None, "no error beat for the descriptor fetch"
            check_edge(env, label, samples, edge, new, first_new)
            check_irq_line(env, ports, ctx, edge, FETCH_IRQ_LINE, "error beat")

            # Rewind TAIL so the clear leaves nothing to fetch
            await raw_write(env, b.ctx_reg(ctx, b.CTX_IRQ_STATUS), b.IRQ_FAULT)
            await raw_write(env, b.ctx_reg(ctx, b.CTX_TAIL), 0)
            await raw_write(env, b.ctx_reg(ctx, b.CTX_CTRL), b.CTRL_ENABLE | b.CTRL_CLEAR_FAULT)
            if env.errors:
                raise AssertionError(env.errors[0])
    await env.check_registers()
    await env.finish()
