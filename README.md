# Angetenar-FHE

Angetenar-FHE is a SystemVerilog IP block that runs the ring arithmetic of RNS
CKKS and BGV as memory-to-memory jobs: forward and inverse negacyclic NTT,
element-wise modular operations, Galois automorphisms, fast base conversion,
hybrid key switching, rescale and modulus switching, bit-exact. Ring degrees
from 2^12 to 2^16 and up to 48 limbs of primes below 2^36 are chosen per job.
64 tenant contexts each bind to one of 16 parameter slots, and a slot can be
rewritten while the other contexts keep running. A small build (32
butterflies, N up to 2^14, 24 limbs, one AXI port, 16 contexts) is selected
with `+define+AGT_BUILD_SMALL`.

```
      APB                                       4 x AXI4, 512 bit
       |                                                |
 +-----------+  doorbell, kill  +------------------------------------------+
 |  agt_csr  |----------------->|  agt_strm  read slots, prefetch,         |
 +-----------+                  |  write engine, pack and unpack           |
       | slot window            +------------------------------------------+
 +-----------+                      ^                  ^                 |
 | agt_param |                      |                  |                 |
 +-----------+                      |                  | streams         |
       | slot info, constants       |                  |                 |
 +-----------+                      |                  |                 |
 |  agt_cmd  |                      |                  |                 |
 |  agt_ksw  |------+  tasks        |                  |                 |
 +-----------+      +---------------+-+-------------+--|----------+      |
                                      |             |  |          |      |
                                      v             v  v          v      |
                                +-----------+  +---------+  +-----------+|
                                |  agt_ntt  |  | agt_alu |  | agt_bconv ||
                                |  agt_twid |  +---------+  +-----------+|
                                |  agt_perm |       |             |      |
                                +-----------+       |             |      |
                                      |             |             | rows |
                                +------------------------------------------+
                                |  agt_spad  banks with SECDED,            |
                                |  vector ports, partition check           |
                                +------------------------------------------+
```

The design is explained in the Architecture document and everything seen at
the ports and registers in the Interface specification, both in `doc/`.
Software sees the registers through the header `include/agt_regs.h`.

## Features that work now

Every opcode runs end to end on both builds, from the
doorbell through descriptor fetch, dispatch, limb loads, the unit tasks and
stores to the status write-back, for every ring degree of the build. The
top-level tests compare every job and the whole memory image with the
reference model, and check the new opcodes against independent computations
as well.

- agt_cmd: 64 rings (16 small), doorbells, round-robin fetch two ahead,
  dispatch over 4 job slots (2 small), job checks of every opcode with fault
  causes, the partition allocator, limb programs for NTT, INTT, ADD, SUB,
  MUL, MAC, AUTOMORPHISM, RESCALE, MODSWITCH and BCONV, status write-back,
  faults and kill
- agt_ksw: KEYSWITCH with dnum 1 to 4, l below Q, in place, input slices for
  digits and special limbs that do not fit, and the operand overlap check, run
  as a staged list of phases on the job sequencer with the scratchpad as
  staging (Key switching document)
- agt_param: 16 slots with active and shadow copies, epochs, reference counts
  and commits, with shadow writes refused while a commit is pending
- agt_csr: the register map, doorbells, kill and clear, fault records,
  completion counts and interrupts, and the C header `include/agt_regs.h`
- agt_strm: AXI4 masters, 32 read landing slots and 32 writes per port,
  demand and prefetch (off, degree one, adaptive), one stream's slot limit
  lifted at a time, a second load accepted per job slot (used only by its
  unit tests, see known issues), the slot ownership
  and write ordering rules, pack and unpack, descriptor fetch and status
  write-back
- agt_ntt, agt_twid, agt_perm: 128 butterflies (32 small) with the
  eight-stage Barrett multiplier, constant-geometry recirculation, twiddles
  derived per limb, and the corner turn
- agt_perm_auto: Galois automorphisms X to X^g in both domains, including
  conjugation, through a self-routing Omega network with no permutation
  tables, in two passes per limb (three in the small build above N = 2^12)
- agt_alu: 32 lanes (8 small) on the shared Barrett multiplier, with add,
  subtract, multiply, multiply-accumulate, constant operations and the
  rescale and mod-switch corrections, reading constants from the job's table
- agt_bconv: 256 multiply-accumulate lanes (64 small) in groups of four output
  limbs, lazy 78-bit sums and one reduction per coefficient
- agt_spad: 64 banks (16 small) of 7296 words with SECDED, the conflict-free
  bank map, vector ports for five clients and the partition check
- Formal proofs with SymbiYosys of the FIFO, the arbiter, the partition
  allocator, the parameter slots (unbounded) and the read slots (bounded)
- The KEYSWITCH reference model, top-level tests with a decryption check under
  a key generated in the test, and the budget of the streaming schedule that
  the utilization target needs (not built)

## Running

| Command | What it does |
|---|---|
| `make lint elab-small test formal mutants` | The CI checks: lint of both builds, elaboration of the small build, all tests, the proofs and the mutant table |
| `make lint` | Verilator `-Wall` and slang on each build, and a Verible format check |
| `make elab` | Yosys reads each build and fails on any latch, logic loop, undriven or multiply driven net (`elab-small`, `elab-full` for one) |
| `make test` | pytest over `dv/`, unit tests and top-level tests, in parallel |
| `make formal` | SymbiYosys proofs in `dv/formal` (the Formal proofs document lists each one) |
| `make mutants` | The mutant table (deliberate test bugs in copies of the RTL) against its tests |
| `make ntt-rate` | NTT rate measurement, prints `NTT_RATE` lines |
| `make alu-rate` | Rate of ADD and MUL jobs against the read bandwidth of the ports, prints `ALU_RATE` lines |
| `make strm-rate` | Rate of one job slot's load stream and prefetch efficiency in the agt_strm unit bench, prints `STRM_LOAD_RATE` lines |
| `make ksw-rate` | One KEYSWITCH per build from doorbell to status: cycles, multiplier utilization, phase lengths and prefetch efficiency, in `build/reports/ksw_rate.txt` |
| `make tenants` | Tenant load, reconfiguration, job overlap and fault tests in their long form, prints `TENANT_` lines |
| `make ksw-budget` | The key-switch schedule budget (a list schedule, not a simulation), prints `KSW_UTILIZATION` lines |
| `make model` | Murphi models of the read slot protocol with rumur (outside CI) |
| `make synth` | Synthesis and slow-corner timing on ASAP7, the small build whole and the full build unit by unit (outside CI) |
| `make synth-unit` | Synthesis and timing of datapath lanes on ASAP7 through clock tree synthesis (outside CI) |
| `make format` | Verible formatting of `rtl/` in place |
| `make clean` | Removes `build/` |

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible,
Python 3.11 with the packages of `dv/requirements.txt` (cocotb 2.1,
cocotbext-axi, cocotbext-apb, galois, NumPy, pytest, pytest-xdist),
SymbiYosys with yices, bitwuzla and ABC for `make formal`, OpenROAD-flow-scripts
for the synthesis targets, and for `make model` the Debian package `rumur`. `.ci/run` installs the Python and
Debian packages and checks the others. `make test` uses every core by
default, and `PYTEST_WORKERS=n` limits it. Every build output goes to
`build/`.

## Measured results

Each figure names the make target that measured it. Runs were made on the
development machine (8 cores), most of them while other builds shared it.

| Target | Required | Measured | Make target |
|---|---|---|---|
| NTT butterfly utilization, back-to-back limbs through the transform datapath, full build N = 2^16 | at least 90% | 95.41% forward, 95.16% inverse | `make ntt-rate` (agt_ntt unit) |
| Same, small build N = 2^14 | at least 90% | 95.93% forward, 95.09% inverse | `make ntt-rate` (agt_ntt unit) |
| NTT butterfly utilization of one 8-limb job from doorbell to status, full build N = 2^16 | at least 90% | 86.75% forward, 86.57% inverse (missed) | `make ntt-rate` (top level) |
| Same, small build N = 2^14 | at least 90% | 87.72% forward, 87.13% inverse (missed) | `make ntt-rate` (top level) |
| NTT butterfly utilization of 8 jobs of 8 limbs from 4 contexts back to back, N = 2^16 full, 2^14 small | at least 90% | 95.30% full, 95.28% small | `make tenants` |
| NTT butterfly utilization of one 48-limb job from doorbell to status, full build N = 2^16 | at least 90% | 95.79% forward, 95.58% inverse | `make ntt-rate` (top level) |
| Multiplier utilization in KEYSWITCH, N = 2^16, 48 limbs, dnum 3, 200-cycle latency | at least 70% | not measured: the full-build run of `make ksw-rate` did not finish before this landing. The staged form is expected to miss, as the small build does (row below) | `make ksw-rate` |
| Same, small build at N = 2^14, 24 limbs, α = 8, K = 8 (no target of its own) | none stated | 24.0% (1,550,512 cycles; the streaming schedule's budget gives 54.8%) | `make ksw-rate` |
| Multiplier utilization of the streaming schedule (not built) at the target shape | at least 70% | 73.9% | `make ksw-budget` (a list schedule, not a simulation) |
| Prefetch efficiency on key-switching streams | at least 90% | 99.9% small (11,546 of 11,558 prefetched blocks claimed); full build not measured | `make ksw-rate` |
| One job slot's load stream, back-to-back limbs, 200-cycle latency, share of the read bandwidth | none stated | 99.6% full (N = 2^16), 99.6% small (N = 2^14); 75.4% and 60.5% at 400 cycles | `make strm-rate` |
| Added read traffic over degree one, interleaved short streams | at most 10% | +1.8% full, +1.4% small | `make test` (agt_strm unit) |
| Throughput loss of four contexts running the load mix (NTT, MUL, AUTOMORPHISM, INTT, ADD, MAC, RESCALE) while a fifth context's slot is rewritten and committed again and again | at most 5% | 8.52% full, 5.29% small (missed) | `make tenants` |
| Same with transform loads only | at most 5% | -0.01% full, 0.00% small | `make tenants` |
| Loss of four load-mix contexts while a BCONV of 7168 rows waits for space and runs | at most 5% | 93.8% full, 87.7% small over the window (missed); 16.7% full over the wait alone | `make tenants` |
| Commit after the drain, from the holding job's last data B response | N/32 + 200 cycles | 10 cycles at every N of both builds | `make tenants` |
| Loss of other contexts while three contexts wait on a pending commit | at most 5% | 0.00% both builds | `make tenants` |
| ADD or MUL job of 8 limbs at N = 2^16, share of the ports' read bound per limb | none stated | 94.0% with no memory latency, 52.4% with 200 cycles (full); 95.9% and 84.8% at N = 2^14 (small), measured before the agt_strm slot-limit change and not rerun since | `make alu-rate` |
| agt_alu sustained coefficients per cycle, back-to-back tasks | none stated | 32.00 full, 8.00 small | `make test` (agt_alu unit, rate_add and rate_modswitch) |
| agt_bconv sustained MACs per cycle, back-to-back groups | none stated | 253.5 of 256 full, 63.8 of 64 small | `make test` (agt_bconv unit) |
| AUTOMORPHISM cycles per limb, back-to-back | none stated | 553 coefficient, 551 evaluation at N = 2^16 full; 822 both at N = 2^14 small | `make test` (agt_perm_auto unit, cycles_per_limb) |
| Butterfly lane with Barrett multiplier, ASAP7 slow corner, 2.5 ns, after clock tree synthesis | no negative slack | +316 ps | `make synth-unit` |
| Twiddle lane (Barrett multiplier), same conditions | no negative slack | +612 ps | `make synth-unit` |
| Units synthesized and timed before placement, slow corner, 2.5 ns (full build) | no negative slack | agt_alu +1152 ps, agt_perm_auto +1074 ps, agt_cmd +452 ps, agt_param +1171 ps, agt_csr +1280 ps, agt_twid +1380 ps; agt_strm +80 ps after the AXI write-address fix (-29.5 ps before); submodules of agt_bconv, agt_spad, agt_ntt and agt_perm in the Synthesis document; agt_bconv_mac, agt_bconv_red, agt_spad, agt_ntt_ring and the small-build top did not finish | `make synth` |

The mutant table holds 42 deliberate one-line test bugs, 30 from the first
draw and 12 for agt_alu, agt_bconv and the automorphism path. Rows whose
fault did not build or whose line was rewritten left the table and were
replaced by new draws, as the Verification plan's mutant section lists. In
`make mutants`, one row is proved equivalent with eqy, two are waived with
their reasons in `dv/mutants/waivers.tsv`, and every other row is killed by
its test.

The top-level rate of a single job includes loading its first limb and
storing its last one, with 200-cycle memory latency, which the transform
datapath cannot hide inside the job. Jobs of several contexts hide it, as the
`make tenants` figure shows.

## Known issues

Features not built yet:

- KEYSWITCH runs in a staged form that loads key, accumulator and source
  limbs into the scratchpad before the ALU uses them. The streaming schedule
  of the Key switching document, in which they stream from memory into the
  ALU, is not built: agt_alu has no stream ports and agt_strm no streams per
  pass. The staged form misses the 70% utilization target (see Missed
  targets).
- Coverage and `make pnr` are not set up. `make synth` did not finish
  agt_bconv_mac and agt_bconv_red (1,024 inline 18 x 18 products that cannot
  be black-boxed like agt_mulred), agt_spad whole, agt_ntt_ring (128
  butterfly lanes in one flat module) and the small-build top level, so their
  area and timing are unknown.

Missed targets and open risks:

- The NTT rate of a single 8-limb job at the top level is 86.6 to 87.7%,
  below 90%, because loading the first limb and storing the last are not
  hidden inside one job. The test `test_ntt_rate_target` stays in the suite
  as an expected failure. Jobs of several contexts back to back reach 95.3%.
- KEYSWITCH multiplier utilization is 24.0% in the small build against the
  70% target (the staged form is bound by its loads, one per thread step),
  and the full build's figure at the target shape is not yet measured. The
  streaming schedule's budget of 73.9% holds only if a KEYSWITCH owns all 32
  landing slots per port while its passes run; with caps of 12, 12 and 8 it
  falls to 69.5%, at 400-cycle latency to 54.7%. agt_strm now gives four
  streams slot limits that sum to 32 on a port, which that plan would have to
  withhold while a KEYSWITCH owns them.
- Tenant loss with the load mix during reconfiguration is 8.5% (full) and
  5.3% (small), above the 5% target, and the cause is not found. Transform
  loads lose nothing. The long-form checks are expected failures.
- A BCONV that takes 7168 of the 7296 rows stops every other context while it
  waits and runs (93.8% loss full, 87.7% small), because no load job fits in
  the rows left and the dispatcher holds every context behind a job that does
  not fit. A trial rule that let fitting jobs pass for 64 cycles lowered the
  loss over the wait from 16.7% to 6.0% (full) but not over the window, and
  is not in the design. BCONV would need slices like KEYSWITCH. The long-form
  checks are expected failures.
- ADD and MUL at 200-cycle latency were measured at 52% of the read bound per
  limb (full) before agt_strm lifted one stream's slot limit, and have not
  been measured since. The sequencer issues one load per job slot at a time.
  agt_strm accepts a second one while the first drains, but with two in
  flight a read error of the second load reported the first load's end
  address as the fault address (top-level test ops_data_errors, full
  build), so the sequencer does not use it. The agt_strm unit tests of the
  second load pass and did not catch this.
- In the full build at N = 2^12, deriving a limb's twiddle tables takes about
  300 cycles against about 200 for the limb, so small-N transforms run below
  the rate of the largest N. It was not measured.
- BCONV keeps every source limb in the scratchpad, so at the largest ring
  degree of each build it takes at most 19 source limbs and faults CAPACITY
  above that.

Known weaknesses:

- agt_strm differs from the checked pipeline model in three ways that were
  not model-checked again: eviction takes only landed slots, a prefetch that
  meets an outstanding write of its block is skipped rather than held, and
  writes and job ends act on arrival rather than in the allocate stage.
- agt_strm test T7 (all slots holding in-flight prefetches before a demand
  miss) cannot fill a port through the unit's ports and stays an expected
  failure.
- The agt_strm ready path failed by 29.5 ps at 2.5 ns before a fix. It starts at the AXI
  aw_ready input and runs through the write drop, the read lookup and
  dm_ready into the load stream's request counter. The write engine now
  issues an address only into an empty AW register, which takes aw_ready off
  the path. A new run of agt_strm has no failing endpoint (+80 ps, the
  load stream's request logic); the margin is small.
- A demand miss that evicted a landed slot could hand the slot to its stream
  one cycle before its old landing was cleared, so the stream could take the
  evicted block's data. The top-level KEYSWITCH tests found it after the
  slot limits changed, and it is fixed in agt_strm_rd_port. No unit test
  reproduces it.
- agt_strm_load grew from 6,534 to 16,667 cells per stream with the second
  load and the per-port limits (about 40,000 cells for four streams).
- agt_ksw has no unit test. Its phases are tested only through the top-level
  KEYSWITCH tests. It prepares one thread every four cycles, and a
  conversion group stays open until its third thread starts, which can keep
  agt_bconv from other jobs' groups meanwhile.
- The full build runs ksw_levels, ksw_kill and ksw_key_error only with
  `AGT_KSW_LONG=1` (about 17 minutes more), and the long sliced shape
  (l = Q = 24) has never been run. The KEYSWITCH watchdogs are six times an
  estimate, so a hang in the full sliced test takes long to detect.
- The specification does not say what an SLVERR on a workspace block that
  the job never reads causes, whether key limbs l to Q - 1 may be read (by
  the prefetcher), or whether a job that fails its checks may write its
  workspace. The model assumes no, no and no.
- The KEYSWITCH overlap check computed operand lengths with a 12-bit limb
  count times 9, which truncated keys above 455 limbs (2·dnum·(Q + K) reaches
  768). It is fixed, but no test uses a key that large.
- `dv/model/ksw_budget.py` deadlocks on some small shapes that the RTL runs
  (l = 4 with α = 4 or 2, and Q = 12, α = 4, l = 3).
- Synthesis timing is before placement with ABC's area script, which is
  pessimistic, and the multiplier lane is a black box outside its own run,
  so paths through it are not timed there. Some arrays over 4,096 bits stay
  in flip-flops (agt_twid's set FIFO, agt_perm's output FIFOs, agt_alu's row
  buffers, which are split into small RAMs, about 166 kbit in the full build).
  The Synthesis document lists them.
- The prefetch miss queue of each port holds two misses and drops a miss when
  full (74 of 275 misses on the short-stream workload in adaptive mode, full
  build, and 44 of 218 on a four-limb stream at 200-cycle latency, where
  every prefetch was still claimed). A run with 16-entry queues read 3.8%
  more than degree one against 3.1% as built.
- A fault or kill in mid-job ends the job only after its queued unit tasks
  finish (up to 3384 cycles measured); the specification sets no bound.
- A scratchpad fault that arrives after every task of its job has completed
  is dropped rather than reported.
- The reference model commits a slot at the holding job's status write
  response, while the block commits at job end, about 200 cycles earlier. A
  very short job queued behind a commit could then be reported wrongly by
  the testbench. The tenant tests avoid such sizes.
- The destination contents of a job that faults with READ or WRITE are not
  specified, and the tests leave them out of the memory comparison.
- CI runs the elaboration check on the small build only (`make elab-small`),
  because Yosys takes over half an hour on the flattened full build since
  agt_alu, agt_bconv and agt_perm_auto joined it. The small build has the
  same modules with smaller parameters. `make elab-full` runs outside CI.
- agt_bconv reports no error for a factor at or above its modulus (an
  assertion catches it in simulation), and its accumulate stage holds a RAM
  read and a 78-bit add, which has not been timed.
- `agt_fifo` drops a push accepted in the same cycle as a flush.
- The proof of agt_strm_rd_port is bounded at 12 cycles; landing, frees and
  eviction are checked only in simulation. The k-induction proofs read unit
  internals by hierarchical name.
- With Verilator's random initial state, a submodule's copy of the clock or
  reset can start at a random value, so every testbench drives clock and
  reset to zero before the first evaluation.
- agt_twid, agt_perm_auto and agt_cmd_seq are longer than 600 lines.
- The per-landing checks take far longer than the ten minutes aimed at. A
  clean run of `.ci/run` (empty HOME, 8-core development machine) took 39
  minutes and failed in `make test` (355 passed, 2 expected failures, 3
  failed): ops_data_errors on the full build, with two loads in flight per
  job slot, and the Verilator builds of the agt_strm_rd_port property harness,
  which lacked the new prefetch event ports. Both were fixed (one load per
  job slot, the ports connected). On the fixed commits the ops fault tests
  of both builds and the small build's KEYSWITCH tests passed (18), the two
  property-harness builds passed, `make formal` passed every proof and `make
  mutants` gave 39 killed, 1 proved equivalent and 2 waived. `.ci/run` as a
  whole was not run again, and the full build's KEYSWITCH tests last ran with
  two loads in flight. Most of the time is the
  Verilator builds of the full top level, the top-level tests of the new
  opcodes (the full build's sliced KEYSWITCH alone takes about 14 minutes)
  and the mutant runs.