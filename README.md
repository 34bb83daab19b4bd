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
  dispatch over 4 job slots (2 small) with a waiting job that smaller jobs
  pass under an age bound, job checks of every opcode with fault
  causes, the partition allocator, limb programs for NTT, INTT, ADD, SUB,
  MUL, MAC, AUTOMORPHISM, RESCALE, MODSWITCH and BCONV, status write-back,
  faults and kill
- agt_ksw: KEYSWITCH with dnum 1 to 4, l below Q, in place, input slices for
  digits and special limbs that do not fit, and the operand overlap check.
  Key, accumulator, source and destination limbs stream between memory and
  agt_alu through pass streams that agt_ksw_pass opens, issues once open,
  discards on a kill or fault and retires after their end records, with the
  landing-slot caps of the overlap rules (Key switching document, which lists
  where the RTL differs from the streaming schedule). agt_ksw steps the
  phases by dependency rather than one after another: the next digit's or
  ModDown component's inputs load once the last conversion of the phase
  before has completed, while its transforms and passes drain, and the last
  digit converts its special limbs first so that ModDown starts behind them.
  DOUT and MOUT start once their inputs are scaled, with their passes held
  behind older threads, and the last conversion group's transforms yield to
  the next phase's inverse transforms. The own-limb products are added in
  ModDown from source and key streams, as the streaming schedule does, so
  the target shape moves 1201 limbs. Conversion groups issue only whole, so
  a kill or fault always closes them. Concurrent assertions check the
  hazards of two phases in flight. BCONV of more than 16 source limbs runs
  in slices
- agt_param: 16 slots with active and shadow copies, epochs, reference counts
  and commits, with shadow writes refused while a commit is pending
- agt_csr: the register map, doorbells, kill and clear, fault records,
  completion counts and interrupts, and the C header `include/agt_regs.h`
- agt_strm: AXI4 masters, 32 read landing slots and 32 writes per port,
  demand and prefetch (off, degree one, adaptive), one stream's slot limit
  lifted at a time, a second load queued per job slot (used by the
  sequencers), the slot ownership
  and write ordering rules, pack and unpack, descriptor fetch and status
  write-back, and pass streams: four read stream engines per job slot with
  pull ports, a landing-slot cap per stream, adaptive prefetch, error fill,
  discards and one slot budget of 32 per port, beside up to six pass write
  streams per job slot. A pass write stream's run is parked at the end of a
  nine-block group while a store of another job slot waits
- agt_ntt, agt_twid, agt_perm: 128 butterflies (32 small) with the
  eight-stage Barrett multiplier, constant-geometry recirculation in which
  the passes of two limbs alternate, four limb contexts so that the next
  limbs' twiddle tables are built while two limbs share the ring, one twiddle
  set per x shared by its blocks, twelve queued sets in both builds, table
  rounds that borrow the idle product lanes, and the corner turn. The twiddle set FIFO,
  the corner-turn output FIFOs and the ALU row buffers are behind the RAM
  wrapper
- agt_perm_auto: Galois automorphisms X to X^g in both domains, including
  conjugation, through a self-routing Omega network with no permutation
  tables, in two passes per limb (three in the small build above N = 2^12)
- agt_alu: 32 lanes (8 small) on the shared Barrett multiplier, with add,
  subtract, multiply, multiply-accumulate, constant operations and the
  rescale and mod-switch corrections, reading constants from the job's table,
  and any operand from a read stream or the result to a write stream
- agt_bconv: 256 multiply-accumulate lanes (64 small) in groups of four output
  limbs, lazy 78-bit sums and one reduction per coefficient, and a FIELD
  fault for a conversion factor at or above its modulus
- agt_spad: 64 banks (16 small) of 7296 words with SECDED, the conflict-free
  bank map, vector ports for five clients granted in turn, the partition
  check, and a
  busy flag per job slot so that a job ends only after its last access is
  checked
- Formal proofs with SymbiYosys of the FIFO, the arbiter, the partition
  allocator, the parameter slots and the routing of read landing slots to the
  load and pass streams that issued them, eviction included (all unbounded),
  with the routing and delivery checks also bound into the agt_strm unit
  benches as concurrent assertions
- The KEYSWITCH reference model, top-level tests with a decryption check under
  a key generated in the test, and the budget of the streaming schedule and
  of the RTL's own form, with the faults of its review. Tests of two phases
  in flight: a kill and an SLVERR on a key read timed from the AXI read
  addresses where the next digit's source loads come beside the key reads of
  the digit before, in-place ModDown at dnum 1 to 4, and two KEYSWITCH jobs
  of different contexts at once. Strikes in place, beside a second context's
  KEYSWITCH, at dnum 4, with l < Q, at a slice boundary and behind held
  special-limb writes (`dv/tests/ksw_strike_tests.py`). A bench of agt_cmd's KEYSWITCH tasks and
  streams against a model of the dependency rules, and a bench of agt_ksw's
  phase plan and step rule (`dv/unit/ksw`)
- The acceptance tests of use case 1 (relinearization and rotations by 5^k
  and conjugation at N = 2^12, decrypted in the test) and use case 3 (an
  SLVERR on a key read and a kill in mid-KEYSWITCH, with nothing of the
  context left at the ports afterwards). Use case 1 also runs with every job
  slot on its own sequence at once (`make uc1-rate`)

## Running

| Command | What it does |
|---|---|
| `make ci` | The CI checks, which `.ci/run` runs after installing the tools: `lint`, `elab-small`, `coverage`, `formal` and `mutants-ci` side by side |
| `make lint` | Verilator `-Wall` and slang on each build, and a Verible format check |
| `make elab` | Yosys reads each build and fails on any latch, logic loop, undriven or multiply driven net (`elab-small`, `elab-full` for one) |
| `make test` | The per-landing tests: pytest over `dv/`, unit and top-level tests in parallel, every test that `dv/conftest.py` does not mark long |
| `make coverage` | The per-landing tests on coverage builds, with line, branch and cover-point figures per unit in `build/coverage/report.txt`. A unit below 90% of lines or of branches, a cover point not hit, a failed test or a missing report section fails the target |
| `make test-long` | Every long form: `ksw-long`, `ops-long`, `full-long`, `unit-long`, `tenants` and `strm-rate` |
| `make full-long` | The full build's fault, data and commit tests that CI runs on the small build only |
| `make ksw-long` | The KEYSWITCH and use-case tests of both builds with `AGT_KSW_LONG=1` |
| `make unit-long` | The full build's unit benches other than those of agt_strm and agt_cmd, and every Galois element at N = 2^12 in both builds' automorphism benches |
| `make ops-long` | The full build's AUTOMORPHISM, RESCALE, MODSWITCH, element-wise and field fault tests, with the sweeps over every N |
| `make formal` | SymbiYosys proofs in `dv/formal` (the Formal proofs document lists each one) |
| `make mutants` | The rows of the mutant table (deliberate test bugs in copies of the RTL) whose recorded run in `dv/mutants/runs.tsv` no longer stands (a new row, a changed fault or test, or a change to the mutated file or the test's folder since the recorded commit); the others are reported from their records |
| `make mutants-all` | Every row of the mutant table, recorded in `dv/mutants/runs.tsv` |
| `make mutants-ci` | 30 rows of the mutant table, every unit with rows, 15 in control logic, each against a unit bench |
| `make ntt-rate` | NTT rate measurement, prints `NTT_RATE` lines |
| `make alu-rate` | Rate of ADD and MUL jobs against the read bandwidth of the ports, prints `ALU_RATE` lines |
| `make strm-rate` | Rate of one job slot's load stream and prefetch efficiency in the agt_strm unit bench, prints `STRM_LOAD_RATE` lines |
| `make uc1-rate` | Use case 1 one context at a time and with every job slot busy, both builds: cycles and multiplier utilization per context and overall, from counts at the unit boundaries, in `build/reports/uc1_rate.txt` (`UC1_RATE` lines) |
| `make ksw-rate` | One KEYSWITCH per build from doorbell to status: cycles, multiplier utilization, phase lengths and prefetch efficiency, in `build/reports/ksw_rate.txt` |
| `make ksw-largest` | KEYSWITCH at N = 2^16 with 48 limbs at dnum 1 and 2 against the model (several hours each) |
| `make tenants` | Tenant load, reconfiguration, job overlap and fault tests in their long form, prints `TENANT_` lines |
| `make ksw-budget` | The key-switch schedule budget (a list schedule, not a simulation), prints `KSW_UTILIZATION` lines |
| `make model` | Murphi models of the read slot protocol with rumur (outside CI) |
| `make synth` | Synthesis and slow-corner timing on ASAP7, the small build whole and the full build unit by unit (outside CI) |
| `make synth-unit` | Synthesis and timing of datapath lanes on ASAP7 through clock tree synthesis (outside CI) |
| `make pnr` | Layout of every planned unit of both builds through the stock OpenROAD flow on ASAP7, with `syn/pnr_check.py` failing any open, router DRC violation, negative setup or hold slack at WC or BC, or missing report (outside CI; `PNR_JOBS`, `PNR_CORES` and `PNR_MEMORY_CAP` set its runs) |
| `make pnr-unit UNIT=<module> BUILD=small\|full` | One layout run of that plan |
| `make netlist-check` | The small build's synthesized netlist: one NTT job against the model in Verilator, and a reset from X in Icarus with every control output read in the first cycles (outside CI) |
| `make format` | Verible formatting of `rtl/` in place |
| `make clean` | Removes `build/` |

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible,
Python 3.11 with the packages of `dv/requirements.txt` (cocotb 2.1,
cocotbext-axi, cocotbext-apb, galois, NumPy, pytest, pytest-xdist),
SymbiYosys with yices, bitwuzla and ABC for `make formal`, OpenROAD-flow-scripts
for the synthesis targets, and for `make model` the Debian package `rumur`. `.ci/run` installs the Python and
Debian packages and checks the others. The test targets use as many
workers as the cores they may run on (`nproc`, so `taskset` limits them).
`PYTEST_WORKERS`, `AGT_BUILD_JOBS` and `MUTANT_JOBS` set the workers, compile
jobs and mutant copies. Where ccache is installed (`.ci/run` installs it), the
Verilator builds compile through it, so the runtime library that every model
links is compiled once per set of flags. Each test's CPU seconds, its builds
included, are kept as the property `cpu_seconds` in the JUnit results.
`AGT_SIM_THREADS=2` builds the top level as a two-thread Verilator model in
its own folder, `build/top_<build>_threads2`, for long runs on two free
cores; on the full build's ksw_digits it ran at 611 cycles a second against
443 without threads. Every build output goes to `build/`.

CI does not run the following, each of which has its own target.

| Not in CI | Target |
|---|---|
| Full build ksw_sliced, ksw_levels, ksw_kill, ksw_late_accumulator, ksw_kill_alu_wait and ksw_kill_transform; ksw_key_error and the three injected mid-job faults on both builds; ksw_sliced_long; the full build's uc1_rotate, ksw_field_faults, ksw_beside_ntt and use case 3 tests; the small build's uc3_key_error; the small build's review cases ksw_review_digits_alone, ksw_review_edge_shapes and ksw_review_table_limbs; the full build's digit overlap, in-place ModDown and two-at-once tests; the full build's KEYSWITCH schedule tests (`dv/tests/ksw_sched_tests.py`), the small build's ksw_sliced_single and the sliced form of the overlap-rule review tests; every strike test of the full build and the small build's slice, held, beside key error, dnum 4 kill and l < Q key error strikes; and with `AGT_KSW_LONG=1` the overlap at digit 1, ksw_sliced_late_inputs, the longer random draw and the longer shape lists | `make ksw-long` |
| Full build rescale_both_domains, modswitch_both_domains, auto_coefficient, alu_every_degree, alu_wide_and_top, bconv_shapes, ops_field_faults | `make ops-long` |
| The full build's unit benches of agt_alu, agt_bconv, agt_ntt, agt_perm, agt_spad, agt_csr and agt_ksw_pass, the narrow agt_cmd bench and the drop and eviction benches of agt_strm, the full build's KEYSWITCH rules and plan benches and the small build's long set of the rules bench; every Galois element at N = 2^12 | `make unit-long` |
| large_job_waiting of both builds, the short forms of the full build's tenant tests other than fault_containment, and the tenant throughput targets | `make tenants` |
| Full build stop_bound_bconv, factor_keyswitch, prefetch_key_limbs, late_ecc_units, checked_no_workspace, many_contexts, stale_prefetch and mixed_set_refused | `make full-long` |
| agt_strm load-rate benches | `make strm-rate` |
| The mutant table's rows outside CI's 30 | `make mutants`, `make mutants-all` |
| Use case 1 with every job slot busy | `make uc1-rate` |
| KEYSWITCH at N = 2^16 with 48 limbs | `make ksw-largest` |
| Rate measurements at the largest shapes, the agt_ntt rate benches of both builds among them | `make ntt-rate`, `make alu-rate`, `make ksw-rate` |
| Full-build elaboration | `make elab-full` |
| Layout and the netlist checks | `make pnr`, `make netlist-check` |

## Measured results

Each figure names the make target that measured it. Runs were made on the
development machine (8 cores), most of them while other builds shared it.

| Target | Required | Measured | Make target |
|---|---|---|---|
| NTT butterfly utilization, 6 back-to-back limbs under different moduli through the transform datapath, full build N = 2^16 | at least 90% | 99.07% forward, 98.85% inverse (99.91% and 100.01% in steady state) | `make ntt-rate` (agt_ntt unit) |
| Same, small build N = 2^14 | at least 90% | 98.98% forward, 98.76% inverse (99.75% and 99.72% in steady state) | `make ntt-rate` (agt_ntt unit) |
| Same, 8 limbs, full build N = 2^12 (use case 1's degree) | at least 90%, for use case 1 | 85.24% forward, 83.34% inverse over the whole run (missed after two attempts), 95.05% and 94.89% in steady state; 80.55% and 80.25% in the first form of four limb contexts, 68.15% and 62.87% with two | `make ntt-rate` (agt_ntt unit) |
| Same, 8 limbs, small build N = 2^12 | none stated | 97.22% forward, 96.54% inverse | `make ntt-rate` (agt_ntt unit) |
| NTT butterfly utilization of one 8-limb job from doorbell to status, full build N = 2^16 | at least 90% | 90.77% forward, 90.94% inverse (99.61% per limb without the job's fill and drain) | `make ntt-rate` (top level) |
| Same, small build N = 2^14 | at least 90% | 89.36% forward, 87.32% inverse (missed), 99.75% per limb | `make ntt-rate` (top level) |
| NTT butterfly utilization of 8 jobs of 8 limbs from 4 contexts back to back, N = 2^16 full, 2^14 small | at least 90% | 96.21% full, 95.47% small | `make tenants` |
| NTT butterfly utilization of one 48-limb job from doorbell to status, full build N = 2^16 | at least 90% | 98.33% forward, 98.37% inverse | `make ntt-rate` (top level) |
| Multiplier utilization in KEYSWITCH, N = 2^16, 48 limbs, dnum 3, 200-cycle latency | at least 70% | 65.5% (1,673,522 cycles) with the own-limb products in ModDown and the phase steps (missed), against 69.8% (1,570,597 cycles) in the budget of the RTL's form and 74.8% (1,466,407 cycles) in the plan's schedule; 60.9% with the own-limb products added during the digits, 59.8% with the phase barrier and 28.2% on the staged form. Digits 0 to 2 took 301,363, 335,187 and 348,384 cycles (RTL-form budget 390,344, 314,514 and 321,353), the ModDown components 331,763 and 356,589 (307,653 and 236,734) | `make ksw-rate` |
| Same, small build at N = 2^14, 24 limbs, α = 8, K = 8 (no target of its own) | none stated | 47.1% (790,116 cycles) with the own-limb products in ModDown and the phase steps, against 46.1% (806,471 cycles) in the budget of the RTL's form and 49.3% (754,546 cycles) in the plan's schedule; 44.7% with the own-limb products added during the digits and 42.2% with the phase barrier. Beside one context's NTT jobs 43.8% (849,132 cycles), the NTT context losing 65.9% | `make ksw-rate` |
| Same full-build KEYSWITCH beside one context's NTT jobs (no target of its own) | none stated | 1,701,238 cycles, 64.5%, against 67.6% in the budget of the RTL's form and 71.5% in the plan's; the NTT context lost 76.4% (81.3% with the phase barrier) | `make ksw-rate` |
| Other contexts' loss beside a KEYSWITCH at N = 2^12, l = Q = 4, dnum 2 (ksw_beside_ntt, review row T2) | none stated | 19.6% to 22.5% full (three NTT contexts), 25.0% small (one), on the staged form and not read again on the streaming form, where the test passes in both builds | `make test` (small), `make ksw-long` (full) (ksw_beside_ntt) |
| Wait of another context's queued ADD behind a stalled or failing KEYSWITCH pass, beyond its time alone, small build N = 2^12 | within the bound of a stalled pass in the Key switching document (section Streams), 8,448 cycles here | 855 cycles with an SLVERR on the pass's accumulator stream, 589 with a kill while the pass waits on a block answered 20,000 cycles late | `make test` (ksw_review_accumulator_error, ksw_review_stalled_kill) |
| Kill and key read error where digit 2's source loads come beside digit 1's key reads, N = 2^12, 200-cycle latency, to the status write | the Interface specification's stop bound, 36,936 cycles small, 24,520 full | kill 772 small, 328 full; key read error 688 small, 351 full (RTL of the dependency steps before the fix of review row R1) | `make test` (small), `make ksw-long` (full) (ksw_overlap tests, `KSW_OVERLAP_FAULT` lines) |
| Store of another job slot behind a pass write stream at the full vector rate | the bound in the Memory streaming document | 55 cycles full, 195 small | `make test` (agt_strm unit, store_behind_write_stream) |
| Multiplier utilization of the plan's streaming schedule at the target shape (the RTL differs, see Known issues) | at least 70%, and 73% in the budget | 74.8% (1,466,407 cycles) at the measured unit rates (transforms 98.09% and 98.08%, limb loads 99.6% and two pass streams in step 97.4% of the read ports); 71.5% while one other job slot streams | `make ksw-budget` (a list schedule, not a simulation), test_budget_at_measured_rates |
| Multiplier utilization of use case 1 at N = 2^12, 8 limbs, dnum 3, 200-cycle latency (no target of its own) | none stated | one context at a time: 11.8% full (92,740 cycles a context; relinearization 51,985 cycles, each rotation or conjugation 40,755), 20.5% small (317,301 cycles; 122,817 and 97,242). Every job slot busy at once: 23.0% full over 4 contexts (190,614 cycles, 5.7% to 6.0% each), 1.95 times the one-at-a-time rate; 23.5% small over 2 (553,138 cycles), 1.15 times. Every result exact and decrypted | `make uc1-rate` (commit 2b2282d) |
| KEYSWITCH at N = 2^16, l = Q = 48, in slices, full build, doorbell to status | runs to the end, exact against the model and decrypted within the noise bound | both passed: dnum 1 (α = K = 48, 200-cycle latency) in 3,071,101 cycles, dnum 2 (α = K = 24, random latency and stalls) in 3,064,861 cycles, 72 and 99 minutes of simulation on two threads each, on the RTL of commit 14da128 | `make ksw-largest` (with `AGT_SIM_THREADS=2`) |
| Prefetch efficiency on key-switching streams | at least 90% | 100.0% full (144,831 of 144,835 prefetched blocks claimed), 99.5% small (13,329 of 13,392), degree at its cap of 16 in both | `make ksw-rate` |
| One job slot's load stream, back-to-back limbs, 200-cycle latency, share of the read bandwidth | none stated | 99.6% full (N = 2^16), 99.6% small (N = 2^14); 75.4% and 60.5% at 400 cycles | `make strm-rate` |
| Pass read streams at 200-cycle latency, coefficients per cycle per stream | none stated | one stream 32.00 full and 8.00 small (100% of the pull rate); two in step 27.70 full (97.4% of the read ports) and 5.56 small (78.1% of its port) | `make strm-rate` (STRM_READ_RATE) |
| Line and branch coverage of the per-landing tests (unit benches and the small build's top level) | at least 90% of lines and of branches per unit, every cover point hit | every unit met, 97.8% of lines and 98.6% of branches in all, lowest agt_perm 92.9% / 95.7% and agt_ntt 95.5% / 97.0%; all 25 cover points hit | `make coverage` (the final CI run, commit 057a0ba) |
| CI time, `.ci/run` from a clean clone with an empty HOME | about 30 minutes on 8 cores, well inside 120 minutes on 2 | 20 minutes (1,199 s, about 7,750 CPU-seconds; 544 passed and 2 expected failures; the 30 mutants of `make mutants-ci` killed in 1,064 CPU-seconds) on 8 cores for commit 057a0ba, with a rate simulation beside it; 50 minutes (3,025 s, 5,650 CPU-seconds) on 2 cores, limited with `taskset` while other jobs ran on the other six, for the older commit dc2fa40. The final tree was not run on 2 cores; from its CPU time it should take about 65 to 70 minutes there | `.ci/run` (`make ci`) |
| Added read traffic over degree one, interleaved short streams | at most 10% | +3.1% full (459 against 445 bursts), +1.4% small (222 against 219) | `make test` (agt_strm unit) |
| Throughput loss of four contexts running the load mix (NTT, MUL, AUTOMORPHISM, INTT, ADD, MAC, RESCALE) while a fifth context's slot is rewritten and committed again and again | at most 5% | -0.96% full (a gain), 3.93% small | `make tenants` |
| Same with a KEYSWITCH load context added | at most 5% | -12.25% full (a gain), 1.70% small, with the KEYSWITCH of the staged form | `make tenants` |
| Same with transform loads only | at most 5% | -0.82% full, 0.00% small | `make tenants` |
| Loss of four load-mix contexts while a BCONV of 19 limbs (6912 rows, in slices of 16 and 3) waits for space and runs | at most 5% | 81.2% small over the window, 10.2% over the wait alone; 65.5% and 19.7% full (missed) | `make tenants` |
| Same while a 7-limb job of 4096 rows at the build's largest N waits and runs | at most 5% | 43.6% small and 15.1% full over the window, 9.5% and 15.5% over the wait alone (missed) | `make tenants` |
| Commit after the drain, from the holding job's last data B response | N/32 + 200 cycles | 10 cycles at every N of both builds | `make tenants` |
| Kill of a BCONV of 19 source limbs into 8 at the build's largest N while agt_bconv holds both its conversion groups, 200-cycle latency, kill to status write | the Interface specification's stop bound, 118,856 cycles small, 166,088 full (N = 2^16) | 38,984 cycles in both builds | `make test` (fault_tests stop_bound_bconv) |
| Loss of other contexts while three contexts wait on a pending commit | at most 5% | 0.02% full, 0.00% small | `make tenants` |
| ADD or MUL job of 8 limbs at N = 2^16, share of the ports' read bound per limb, whole job from doorbell to status | none stated | 82.4% with no memory latency, 80.2% with 200 cycles (full); 82.1% and 78.8% at N = 2^14 (small), with each thread's operands loaded back to back. With the next thread's first operand loaded second: 80.4% and 77.0% (full), 80.3% and 76.4% (small). With one load in flight: 80.7% and 47.3% (full), 81.5% and 72.9% (small) | `make alu-rate` |
| Same, steady state (the 8-limb job less a 6-limb job) | none stated | 96.5% with no memory latency and 96.5% with 200 cycles (full), 96.5% and 94.7% (small). With the next thread's first operand second: 87.8% and 89.7% (small, full not recorded). With one load in flight: 94.0% and 52.4% (full), 95.9% and 84.8% (small) | `make alu-rate` |
| agt_alu back-to-back stream passes, coefficients per cycle | none stated | 32.00 full, 8.00 small (32.04 and 8.00 alternating with scratchpad passes) | `make test` (agt_alu unit, rate_stream and rate_stream_mixed) |
| agt_alu sustained coefficients per cycle, back-to-back tasks | none stated | 32.00 full, 8.00 small | `make test` (agt_alu unit, rate_add and rate_modswitch) |
| agt_bconv sustained MACs per cycle, back-to-back groups | none stated | 253.5 of 256 full, 63.8 of 64 small | `make test` (agt_bconv unit) |
| AUTOMORPHISM cycles per limb, back-to-back | none stated | 553 coefficient, 551 evaluation at N = 2^16 full; 822 both at N = 2^14 small | `make test` (agt_perm_auto unit, cycles_per_limb) |
| Butterfly lane with Barrett multiplier, ASAP7 slow corner, 2.5 ns, after clock tree synthesis | no negative slack | +316 ps | `make synth-unit` |
| Twiddle lane (Barrett multiplier), same conditions | no negative slack | +612 ps | `make synth-unit` |
| Units synthesized and timed before placement, slow corner, 2.5 ns (full build) | no negative slack | agt_strm +11 ps; agt_cmd +480 ps; agt_ntt whole +477 ps (butterfly lanes boxed, before the four limb contexts); agt_perm whole +1308 ps (810 register-file macros); agt_twid +1048 ps with four limb contexts and the table rounds on the product lanes (+1276 ps with two limb contexts); agt_alu whole +1054 ps with its row buffers in RAM; agt_top's own logic 16 cells at +1941 ps; agt_perm_auto +1074 ps, agt_param +1171 ps, agt_csr +1280 ps; agt_ntt_ring +677 ps, butterfly lane +594 ps, conversion product lane +877 ps; agt_bconv whole +1244 ps; agt_spad +834 ps (full) and +972 ps (small). Small build: agt_ntt +466 ps and agt_twid +853 ps with four limb contexts, agt_perm +1368 ps; the small-build top level synthesized whole (next row). Other submodules in the Synthesis document | `make synth` (some rows by hand with syn/run.sh) |
| Full build, sum of the unit runs with each black box counted per instance, every unit counted | none stated | 16,004,203 cells, 5.39 mm², 11,199 fakeregfile_128x64 and 4,144 fakeregfile_32x46 macros; lowest unit slack +11 ps (agt_strm), next +477 ps (agt_ntt) | `make synth` (read from its unit runs, Synthesis document) |
| Layout at 400 MHz, ASAP7, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 33 of 89 planned runs routed and passed, each with no open, no DRC violation and positive setup and hold slack at both corners, among them the Barrett butterfly lane agt_ntt_bfly (27,631 cells, +359 ps WC setup, +55 ps WC hold, 87 minutes, 8.3 GB), agt_ntt_addr (full, 10,608 cells, +77 ps WC setup), agt_cmd_plan of both builds, and agt_strm_ctrl, agt_cmd_alloc and agt_cmd_end of both builds and the intakes of agt_bconv and agt_perm_auto on fixed dies (165 to 27,631 cells; worst WC setup +71 ps, worst hold +2 ps). agt_strm_swb (small) failed hold after clock tree synthesis and passed (+47 ps WC hold) once the input delays were counted from a register's clock; the full build's agt_bconv_wbuf stopped at pin placement, the small build's is over the cell limit and the small ALU row buffer was stopped in detailed route; 53 runs not started (missed) | `make pnr` (run by run with `syn/pnr.sh`) |
| Small-build top level synthesized whole and timed, slow corner, 2.5 ns | no negative slack | 2,482,384 cells and 1.14 mm² with its lanes boxed (4,778,624 cells and 1.43 mm² with them); timing in OpenROAD stopped for memory at 9.9 GB; OpenSTA alone, without buffer trees, gives -3180 ps on unbuffered high-fanout nets, which is not a sign-off figure (missed) | `syn/run.sh agt_top small` with `syn/sta.tcl` |
| Netlist of the whole top level, an NTT job from doorbell to status and a reset from X | passes | not passed: the reduced build, now with one job slot, two contexts and 1,024 rows a bank, gives a netlist of 1,703,713 cells (227 MB, 80 minutes to make), which runs Icarus (reset test) and Verilator (NTT job) out of a 10 GB cap while compiling; its RTL passes the NTT job (missed) | `make netlist-check` (step by step) |

The mutant table holds 126 deliberate one-line test bugs, each drawn by
`dv/mutants/draw.py`: 30 from the first draw and later draws on each
change, the latest ones M104 to M119 on the twiddle unit's table rounds and
set queue (M116 left the table, its fault does not build), M120 to M129 on
the own-limb products in ModDown and M140 to M149 on the KEYSWITCH phase
steps, all 35 killed on their branches. Rows whose fault did not build or
whose line was rewritten left the table, as the Verification plan's mutant
section lists, M75, M82 and M83 among them. Three rows are proved equivalent (M22
with eqy, and on the small build M102 with eqy and M99 with a SymbiYosys
miter that counts reset values, whose full-build induction step did not
finish) and two are waived with their reasons in `dv/mutants/waivers.tsv`
(M13 and M28). Every other row was killed when it last ran.
`dv/mutants/runs.tsv` records each row's last run and its commit, and `make
mutants` runs only the rows whose record no longer stands. The final tree
has not had a whole `make mutants`. CI runs 30 rows, 15 in control logic,
every unit with rows among them (`make mutants-ci`).

The top-level rate of a single job includes loading its first limb and
storing its last one, with 200-cycle memory latency, which the transform
datapath cannot hide inside the job. Jobs of several contexts hide it, as the
`make tenants` figure shows.

## Known issues

Features not built yet:

- Of the streaming schedule's overlap rules, spare input buffers (rule 1,
  worth 1.1 points in the budget, which needs partition sizing in
  agt_ksw_size) and the spreading of two-stream passes (rule 6, 0.1 points)
  are not built. DOUT and MOUT hold their pass openings while any older
  thread runs or any earlier pass is open, rather than for their own
  accumulator limbs only. The Key switching document lists every difference.
- The KEYSWITCH strike tests at a slice boundary of a sliced digit and
  behind the last digit's special-limb writes held at their B responses
  (ksw_strike_slice_* and ksw_strike_held_* of `make ksw-long`) are written
  but have not been run on either build, because each needs several
  KEYSWITCH runs at the build's largest N. The strikes in place, beside a
  second context's KEYSWITCH, at dnum 4 and with l < Q pass on both builds.
- Twelve thread slots, per-accumulator-limb waits with the rule 6 order and
  spare input buffers (rule 1) were built together but are not in this tree:
  on that RTL CI failed in ksw_phase_overlap (small top level), the
  agt_ksw_pass opening bench (a pass issued before its streams were open)
  and a rules-model check of input windows that did not count from the
  partition base. The same RTL measured 66.2% at the target shape (1,655,060
  cycles, `make ksw-rate`) and 48.1% in the small build, so it is not a
  finished attempt at the 70% figure either.
- `make ksw-largest` last ran to the end on the RTL of commit 14da128, before
  the own-limb products in ModDown and the phase steps. A run of its dnum 1
  shape on the present RTL was stopped after 416,090 of about 3 million
  cycles, at a machine load near 25.
- `make pnr` does not pass yet. It takes each planned unit through the
  stock OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/constraint.sdc`
  at 400 MHz, with separate minimum and maximum delays on every port and the
  reset timed as recovery and removal from clock tree synthesis on, and
  `syn/pnr_check.py` fails a run on an open, a router DRC violation, negative
  setup or hold slack at WC or BC, or a missing report. Every unit but
  agt_param is over the 40,000-cell limit, so units run as their
  submodules, 87 runs in the plan (Synthesis and timing, section Layout).
  33 of 89 have routed, each with no open, no DRC violation and positive
  slack at both corners, the butterfly lane agt_ntt_bfly among them. Its detailed
  route was resumed from its saved global route after the kernel's
  out-of-memory killer stopped it beside other jobs. The small build's
  agt_strm_swb failed hold after clock tree synthesis until the input delays
  were counted from the clock of a register of the design
  (`syn/pnr_cts.tcl`, reason in the Synthesis document), and then passed.
  The full build's agt_bconv_wbuf stopped at pin placement (it now has a
  310 um die and was not run again), the small build's agt_bconv_wbuf
  (60,847 cells) is over the limit, and the small ALU row buffer's run was
  stopped in detailed route. The other 53 runs were not reached, so `make
  pnr` as a whole would fail. Port-bound submodules
  (agt_strm_ctrl, agt_strm_store and the intakes of agt_bconv and
  agt_perm_auto) have fixed dies in `syn/config.mk`. A layout configuration
  (`AGT_CFG_LAYOUT`, `BUILD=layout`, the small build with 32 contexts and 4
  base-conversion lanes) lays out the full agt_csr_ctx at a reduced size. It
  is used by layout runs only and is not simulated. agt_alu_fetch,
  agt_alu_lanes, agt_bconv_mac, agt_bconv_red, the own logic of agt_ntt_ring
  and agt_csr's register decode have no layout, because they are over 40,000
  cells even at the smallest size the configuration struct allows. `make
  synth-unit` still times the lanes from a second config
  (`syn/unit/config.mk`) beside the one that `make pnr` uses.
- The small-build top level has been synthesized whole (2.48 million cells
  with its lanes boxed, 4.78 million and 1.43 mm² with them) but not timed
  to sign-off. OpenROAD's timing repair passed 9.9 GB and was stopped for
  memory; OpenSTA alone on the unbuffered netlist gives -3180 ps, all on
  single high-fanout stages that buffering would change, so it does not say
  whether the logic meets 400 MHz. `make netlist-check` fails. It runs on the
  reduced build (`AGT_CFG_REDUCED`, `rtl/agt_reduced.f`, a verification
  configuration, not a product build), now with one job slot, two contexts,
  2 + 2 limbs and 1,024 rows a bank beside the small build's row of
  butterflies, banks and lanes. Its RTL passes the NTT job, but its netlist
  (1,703,713 cells, 227 MB) runs Icarus and Verilator out of a 10 GB cap
  while compiling, so neither netlist test has run. A smaller netlist needs
  RTL that supports a row of 8 banks or fewer than 8 ALU lanes. The
  arrays over 4,096 bits still in flip-flops are agt_bconv's factor_q (read
  by row and by column in one cycle) and agt_twid_derive's power array (full
  build); agt_perm_auto's write-side output FIFO moved into RAM.
- The NTT rate of a single 8-limb job at the top level is 89.4% forward and
  87.3% inverse in the small build at N = 2^14, below 90%, because loading
  the first limb and storing the last are not hidden inside one job. The
  full build at N = 2^16 reaches 90.8% and 90.9%. The test
  `test_ntt_rate_target` stays in the suite as an expected failure (its short
  CI form is below 90%, and the full build's form now passes unexpectedly).
  Jobs of several contexts back to back reach 95.5% (small) and 96.2% (full),
  measured before the four limb contexts.
- KEYSWITCH multiplier utilization at the target shape is 65.5% in the full
  build (1,673,522 cycles, `make ksw-rate`), against the target of 70%, with
  the own-limb products in ModDown and the phase steps. It was 60.9% with
  the own-limb products added during the digits, 59.8% with the phase
  barrier and 28.2% on the staged form. The budget of the RTL's form gives
  69.8% and the plan's schedule 74.8%. The RTL runs 6.6% above its form's
  budget, most of it in the second ModDown, where each MOUT thread keeps its
  ring buffer and thread slot through two passes, which the budget does not
  model (not measured alone). The accumulator wait and the late transforms
  saved 2,298 cycles where the budget expects about 54,000, probably because
  agt_ntt takes up to four transforms into its limb contexts before the hold
  applies (not traced). Rules 1 and 6 are not built (see above), and the
  eight thread slots cost about 3 points in the budget (73.1% with twelve),
  so the schedule is not yet built in full and this is not a finished
  attempt at the figure. `test_ksw_utilization_target` of `make ksw-rate`
  checks the target and stays in the suite as an expected failure. The
  small build reaches 47.1% (790,116 cycles) against 46.1% in its form's
  budget and 49.3% in the plan's. The budget of 74.8% falls to 71.5% with
  one other job slot streaming, 66.1% with two and about 55.3% at 400-cycle
  latency, where pass streams take their 200-cycle rate because no run has
  measured them at 400 cycles. A context running NTT jobs beside the
  KEYSWITCH lost 76.4% of its rate in the full build and 65.9% in the small
  build.
- A large BCONV runs in slices of 16 source limbs but still takes 6912 of
  the 7296 rows at the largest N, so it stops the other contexts while it
  runs: 81.2% loss over its wait and run in the small build and 65.5% in the
  full build, 10.2% and 19.7% over the wait alone. The long-form checks are
  expected failures. A 19-limb job runs as slices of 16 and 3 limbs, 18%
  slower than unsliced (small build), because the last slice is short.
- The transform rule of the dispatcher (an NTT or INTT does not take the
  last free job slot while every other slot runs a transform, until the
  round robin has gone once round) cut the reconfiguration loss of the load
  mix, but it slows contexts that send only transforms while other opcodes
  wait: the reconfigured context's own sequence took 230,120 cycles instead
  of 136,665 (small build). The reconfiguration, KEYSWITCH-load, waiting
  job, pending-commit, commit and fault containment figures of `make
  tenants` were rerun on both builds on the dispatcher as it stands, and the
  kill-at-commit and overlap tests on the small build only (96.9% overlap),
  before the KEYSWITCH streaming form was merged, so the KEYSWITCH load
  context ran the staged form. The full build's kill-at-commit and overlap
  tests were stopped unfinished to free the machine.
- ADD and MUL jobs of 8 limbs reach 82.4% of the read bound from doorbell to
  status with no memory latency and 80.2% with 200 cycles (full build), and
  82.1% and 78.8% (small), now that each thread loads its second operand
  right behind its first. The whole job cannot pass about 84%, because its
  last ALU pass and last STORE (about 3,200 cycles) follow its last read. In
  steady state (96.5% full, 96.5% and 94.7% small) the ALU sets the pace: the
  STOREs of consecutive limbs start 2,387 cycles apart in both builds, against
  2,304 cycles of reads per limb pair and 2,079 cycles for an ADD pass alone.
  We suspect the pass loses scratchpad read cycles to the unpacker and packer
  beside it. This is not confirmed inside the block.
- In the full build at N = 2^12, 8 back-to-back limbs transform at 85.2%
  (forward) and 83.3% (inverse) of peak over the whole run, against 90% for
  use case 1, missed after two attempts (the first reached 80.6% and 80.3%),
  and at 95.1% and 94.9% in steady state. The first limb's root squares and
  table keep the ring idle for 121 cycles (forward). A forward run drains its
  last row pass for 59 cycles, and an inverse run fills its first row pass at
  the row-set rate (65 cycles). With every other loss gone the datapath would
  reach about 89.5% forward and 87.3% inverse, so it cannot reach 90% at this
  degree. The largest loss left is the in-order exit rule of the ring, about
  16 cycles at each change from a row pass to a column pass. Moving the bound
  needs the root squares kept in the parameter slot and a ring whose blocks
  may leave out of order, with agt_perm's scatter side taking two passes at
  once (Transform datapath, Limits). The four limb contexts, the deeper set
  queue, the table rounds on the product lanes and the forwarded squares
  depart from the plan's double-buffered tables and have not had a design
  review of their own. agt_twid's working power array (4,608 bits in the
  full build) stays in flip-flops, because three lanes read and write it at
  any index in one cycle.
- Use case 1 with every job slot busy reaches 1.95 times the one-at-a-time
  rate in the full build (4 slots) and 1.15 times in the small build (2
  slots) on the merged RTL (`make uc1-rate`, commit 2b2282d). The openings of
  pass streams wait for landing slots: agt_strm refused the waiting opening
  for lack of room in 134,447 of 190,614 cycles (full), against a few
  thousand alone, and each job slot's openings waited about as long as its
  context lost (110,785 to 120,738 cycles, full). NTT tasks then waited
  20,549 to 42,817 cycles per job slot (full). No job waited for scratchpad
  space. The landing-slot budget was not changed, so what lifting it would
  gain is not measured.

Known weaknesses:

- The full build's uc3_kill and ksw_work_write_error, expected failures on
  the staged KEYSWITCH, pass on the streaming form (`make ksw-long`, one run
  each).
- Every full-build `make ksw-long` form and both `make ksw-largest` shapes
  passed once each on the streaming form, not on every later commit. The
  small build's KEYSWITCH tests, with the four mid-job fault forms of `make
  ksw-long`, ran on the streaming form after passes were made to open one
  at a time across the job slots, and the small build's ksw_sliced_long
  passed once before that change. On the RTL whose KEYSWITCH phases step by
  dependency and add the own-limb products in ModDown, `make ksw-largest`
  has not been run. Of the full build's tests, the short forms of
  `test_top_full_ops_ksw.py` and `test_top_full_ksw_overlap.py` passed on
  the final RTL, and the long forms kill, key_error, work_write_error,
  bounds_error, kill_alu_wait, kill_transform, levels, ecc_error and
  late_accumulator passed on the own-limb branch before the phase steps were
  merged with it. The full build's KEYSWITCH schedule tests
  (`test_top_full_ksw_sched.py`) ran only on the model.
- agt_ksw's phase plan and step rule have a bench of their own
  (test_ksw_plan), and agt_cmd's KEYSWITCH tasks and streams a bench against
  a model of the dependency rules (test_ksw_unit). That bench emulates the
  units and checks control order, not data, and takes the rows each task
  reads and writes from the Architecture document's task table. The step
  rule that test_ksw_plan checks is the Key switching document's. The
  overlap trigger of the kill and key read error tests uses key reads only,
  and strikes in the middle of the overlap window rather than exactly at the
  last DOUT passes. The small build's usecase and ksw_review tests ran on the
  dependency-stepped RTL before the R1 fix and in the final CI run.
- agt_ntt holds four limbs since the four limb contexts, so the Interface
  specification's stop bound of transform jobs before the memory term rose
  to 33,856 cycles at N = 2^16 (full) and 22,720 at N = 2^14 (small), from
  25,408 and 15,168 (design review row N1). No top-level kill of an NTT job
  with four limbs held has been run.
- The model does not predict ECC, BOUNDS or workspace WRITE faults, so the
  mid-job fault tests set the expected cause on the model themselves.
- The other context's loss in the mid-job KEYSWITCH fault tests is within 5%
  over long windows, and swings from -50% to 26% over windows of a few
  thousand cycles, which hold only one to three of its jobs.
- agt_strm differs from the checked pipeline model in three ways that were
  not model-checked again: eviction takes only landed slots, a prefetch that
  meets an outstanding write of its block is skipped rather than held, and
  writes and job ends act on arrival rather than in the allocate stage.
- agt_strm test T7 (all slots holding in-flight prefetches before a demand
  miss) cannot fill a port through the unit's ports and stays an expected
  failure. `kill_second_load` aims some aborts at a time taken from an
  earlier run, so the cycle it hits can drift.
- The agt_strm ready path failed by 29.5 ps at 2.5 ns before a fix. It
  starts at the AXI aw_ready input and runs through the write drop, the read
  lookup and dm_ready into the load stream's request counter. The write
  engine now issues an address only into an empty AW register, which takes
  aw_ready off the path. A new run of agt_strm has no failing endpoint
  (+80 ps, the load stream's request logic); the margin is small.
- A demand miss that evicted a landed slot could hand the slot to its stream
  one cycle before its old landing was cleared. It is fixed in
  agt_strm_rd_port, and the agt_strm unit test strm_evict_tests covers it.
- agt_strm_load grew from 6,534 to 16,667 cells per stream with the second
  load and the per-port limits (about 40,000 cells for four streams).
- The KEYSWITCH overlap check computed operand lengths with a 12-bit limb
  count times 9, which truncated keys above 455 limbs (2·dnum·(Q + K) reaches
  768). It is fixed, but no test uses a key that large.
- The key-switch budget's figures at 400 cycles of latency are estimates.
  No run has measured pass read streams at 400 cycles, so they take their
  200-cycle rate (`--stream-rate 97.4`), and the load stream's measured
  400-cycle rate counts the latency a second time beside the schedule's
  slot caps (55.3% against 55.4% with loads at 99.6%).
- Two pass read streams in step reach only 78.1% of the small build's one
  port at 200 cycles of latency (`make strm-rate`), because their caps of 7
  blocks each cover about 224 cycles of that port's data.
- A pass write stream's run parks only at the end of a nine-block group, so
  a write stream's length must be a multiple of 9 blocks (every limb is). No
  top-level test aims at a store behind a write stream; the agt_strm unit
  test does, and `make uc1-rate` counts the waits.
- The late-ECC tests (late_ecc_store, late_ecc_units) also pass on the RTL
  before the scratchpad busy flag, because every unit completes a task well
  after the few cycles an ECC fault takes. The busy flag makes the order
  hold by design and an assertion in agt_cmd_seq checks it. The eviction
  test reproduces the old race on the small build only.
- agt_strm_share is proved equal by eqy to its adder-tree form on both
  builds, but not to its earlier serial sum (eqy left the admission choice
  undecided after 27 minutes), and the agt_strm unit benches pass on it. In
  the whole agt_strm the load stream request logic is now the tightest, at
  +11 ps before placement.
- The conversion factor check of agt_bconv has not been synthesized.
- Synthesis timing is before placement, and the multiplier and product
  lanes are black boxes outside their own runs, modelled as registers at
  their edges, so logic inside a lane is timed only in the lane's run. Two
  arrays over 4,096 bits stay in flip-flops: agt_bconv's factors
  (`factor_q`, 2 x 6912, read by row and by column in one cycle) and the
  write-side output FIFO of agt_perm_auto (2 x 2528 in the small build),
  beside agt_twid_derive's working power array. The Synthesis document
  lists them.
- The prefetch miss queue of each port holds two misses and drops a miss
  when full (2,780 on the small build's key switch). A run with 16-entry
  queues was 0.1% faster on that key switch with the same 99.9% efficiency,
  and read 3.8% more than degree one on short streams against 3.1% as built.
- A fault or kill in mid-job ends the job only after its queued unit tasks
  finish. The Interface specification bounds it, and conversion groups
  dominate the bound (about 118,000 cycles for a BCONV at N = 2^14 in the
  small build, 186,880 at N = 2^15 in the full build, before the memory
  term), because agt_bconv finishes every group it holds.
- Table values that agt_bconv does not multiply by (record 0 of BCONV, and
  the KEYSWITCH records other than the conversion factors) are not checked
  against their modulus, and such a value gives wrong results with no fault.
- The specification puts the commit at the holding job's end, before its
  status write. The model releases the slot when the status write's data
  arrives, a few cycles after the block's job end, so a register read in
  that gap could still disagree with the block. short_job_behind_commit
  holds the status response back 3000 cycles and passes on both builds.
- The destination contents of a job that faults with READ or WRITE are not
  specified, and the tests leave them out of the memory comparison.
- CI runs the elaboration check on the small build only (`make elab-small`),
  because Yosys takes over half an hour on the flattened full build. The
  small build has the same modules with smaller parameters. `make elab-full`
  runs outside CI.
- agt_bconv's accumulate stage holds a RAM read and a 78-bit add, which has
  not been timed, and its factor check (36-bit compares of up to 48 factors
  of one output) has not been synthesized.
- `agt_fifo` drops a push accepted in the same cycle as a flush.
- The k-induction proofs read unit internals by hierarchical name, and the
  agt_strm_rd_port proof follows one landing slot that the solver picks.
  Delivery of landed slots to the load and pass read streams
  (agt_strm_deliver_check) is checked in simulation only.
- With Verilator's random initial state, a submodule's copy of the clock or
  reset can start at a random value, so every testbench drives clock and
  reset to zero before the first evaluation.
- Counting every line that is neither blank nor a comment, three files are
  a little past the style's split guide of about 600 lines: agt_strm (648,
  of which about 170 are logic and the rest declarations and port
  connections), agt_bconv (615) and agt_cmd_seq (613, after its fault
  record, thread data and slot scoreboard moved to agt_cmd_seq_fault,
  agt_cmd_seq_data and agt_cmd_seq_slots). None was split further.
- Verilator 5.052 leaves at zero every function branch that ends in a
  return, even where it runs, so `make coverage` counts such lines as missed
  (24 in agt_cmd, 18 in agt_ntt, 13 in agt_alu, 24 in agt_perm). A function
  that returns once at the end is counted.
- CI on two cores was measured at 50 minutes on commit dc2fa40, before the
  KEYSWITCH, transform, packer and scratchpad tests of later merges. The
  final tree's 8-core run used about 7,750 CPU-seconds against 5,650, so
  about 65 to 70 minutes on two cores is expected, inside the 120 that CI
  allows, but that was not measured. Most of the time is simulation, so every new per-landing
  test adds about half of its CPU time to it (Verification plan, Continuous
  integration).
- `make coverage` fails on a unit below 90% or a cover point not hit. The
  kill on a reconfiguration's commit cycle is reached by one of the
  three timed trials of kill_at_commit's short form, so a change of commit
  latency can move it off that cycle and fail CI.
- The mutant records of `dv/mutants/runs.tsv` do not watch bench files
  outside a test's own folder (`dv/unit/common`, `dv/tb`, the `dv/formal`
  checkers, `dv/conftest.py`), so after a change there `make mutants-all` is
  needed. The table has no rows in `rtl/pkg` or `rtl/top`.
- pytest-xdist's group marks (`--dist loadgroup`) do not reach its scheduler
  with pytest 9.2 and pytest-xdist 3.8, so tests of one file can run on
  different workers at once. Two unit benches that share a build folder
  raced in a CI run (a busy binary, a stale precompiled header). Every unit
  bench now locks its folder from its build to the end of its run.
