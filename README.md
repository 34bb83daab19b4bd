# Angetenar-FHE

Angetenar-FHE is a SystemVerilog IP block that runs the ring arithmetic of RNS
CKKS and BGV as memory-to-memory jobs, bit-exact: forward and inverse
negacyclic NTT, element-wise modular operations, Galois automorphisms, fast
base conversion, hybrid key switching, rescale and modulus switching. Ring
degrees from 2^12 to 2^16 and up to 48 limbs of primes below 2^36 are chosen
per job. 64 tenant contexts each bind to one of 16 parameter slots, and a slot
can be rewritten while the other contexts keep running. A small build (32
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

The Architecture document in `doc/` explains the design, and the Interface
specification gives everything seen at the ports and registers. Software sees
the registers through the header `include/agt_regs.h`.

## Features

- Every opcode (NTT, INTT, ADD, SUB, MUL, MAC, AUTOMORPHISM, RESCALE,
  MODSWITCH, BCONV and KEYSWITCH) runs on both builds from the doorbell to the
  status write, at every ring degree of the build.
- agt_cmd fetches from 64 descriptor rings (16 small), dispatches over 4 job
  slots (2 small), gives each job a scratchpad partition and runs each opcode
  as limb programs on the shared units.
- agt_ksw plans hybrid key switching with dnum 1 to 4, l below Q, in place and
  in input slices. Key and accumulator limbs stream from memory straight
  through agt_alu, the phases step by what they read and write, and output
  and input threads have nine and four thread slots of their own, so the next
  phase's inputs load and transform while the current phase's passes drain.
- agt_param keeps 16 slots with shadow copies, epochs and reference counts,
  and commits a slot once its last job has ended.
- agt_ntt, agt_twid and agt_perm run constant-geometry transforms on 128
  butterflies (32 small) with an eight-stage Barrett multiplier, holding four
  limbs at once and making every twiddle on the fly from the limb's root.
- agt_perm_auto applies X to X^g in both domains, conjugation included,
  through a self-routing Omega network with no permutation tables.
- agt_alu has 32 lanes (8 small) for the element-wise operations and the
  rescale and mod-switch corrections, on scratchpad rows or memory streams.
- agt_bconv has 256 MAC lanes (64 small) with 78-bit lazy sums and one
  reduction per coefficient.
- agt_spad has 64 banks (16 small) of 7296 words with SECDED and a bank map
  that is conflict-free for every NTT pass.
- agt_strm drives the AXI4 ports with 32 read landing slots and 32 writes
  each, and prefetches per context (off, degree one or adaptive).
- agt_csr holds the APB register map, doorbells, kill, fault records,
  completion counts and interrupts.

## Running

| Command | What it does |
|---|---|
| `make ci` | The CI checks that `.ci/run` calls after installing the tools: `lint`, `elab-small`, `comb-ports`, `coverage`, `formal` and `mutants-ci` |
| `make lint` | Verilator `-Wall` and slang on each build, and the Verible format check |
| `make elab` | Yosys on each build, failing on a latch, logic loop, undriven or multiply driven net (`elab-small`, `elab-full`) |
| `make test` | The per-landing unit and top-level tests |
| `make coverage` | The per-landing tests on coverage builds, failing below 90% of lines or branches in a unit or on a cover point not hit (`build/coverage/report.txt`) |
| `make formal` | The SymbiYosys proofs |
| `make mutants-ci`, `make mutants`, `make mutants-all` | CI's 30 mutant rows, the rows whose recorded run no longer stands, every row |
| `make test-long` | The long forms outside CI: `ksw-long`, `ops-long`, `full-long`, `unit-long`, `tenants`, `strm-rate` and `rules-long` |
| `make ntt-rate`, `make alu-rate`, `make strm-rate` | Rates of the transform, element-wise and streaming paths |
| `make ksw-rate`, `make uc1-rate` | KEYSWITCH and use case 1 cycles and multiplier utilization |
| `make ksw-budget` | The key-switch schedule budget (a list schedule, not a simulation) |
| `make ksw-largest` | KEYSWITCH at N = 2^16 with 48 limbs at dnum 1 and 2 (hours each) |
| `make tenants` | The tenant tests in their long form, with the throughput targets |
| `make model` | Murphi models of the read slot protocol with rumur |
| `make synth`, `make synth-unit` | Synthesis and slow-corner timing on ASAP7, units and datapath lanes |
| `make pnr` | Layout of every planned unit of both builds through the stock OpenROAD flow on ASAP7. It starts only the runs whose record in `syn/pnr_runs.tsv` is missing or stale, by memory, records each, and fails on a missing, stale or failed record |
| `make pnr-plan`, `make pnr-unit UNIT=<module> BUILD=small\|full\|layout [FORM=<form>]` | The runs `make pnr` would start, and one layout run whatever its record |
| `make comb-ports` | Every combinational path from an input to an output port of each timed design, failing where the design's budget file in `syn/budgets` does not cover it |
| `make netlist-check` | The reduced build's RTL and then its netlist: one NTT job in Verilator and a reset from X in Icarus |
| `make format`, `make clean` | Verible formatting of `rtl/`, and removal of `build/` |

The Verification plan, section Continuous integration, lists which tests run
only outside CI and the target that runs each. `make pnr` lays out every unit
as its submodules from one config and SDC (`syn/config.mk`,
`syn/constraint.sdc`, with the port budgets of `syn/budgets`), because every unit but agt_param is over 40,000 cells,
and agt_csr_ctx at a reduced size (`BUILD=layout`). The Synthesis and timing
document gives the plan.

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible,
Python 3.11 with the packages of `dv/requirements.txt`, SymbiYosys with yices,
bitwuzla and ABC, OpenROAD-flow-scripts with ASAP7, and the Debian package
`rumur`. `.ci/run` installs the Python and Debian packages and checks the
others. The test targets use `nproc` workers, and `PYTEST_WORKERS`,
`AGT_BUILD_JOBS` and `MUTANT_JOBS` override them. `AGT_SIM_THREADS=2` builds
the top level as a two-thread model for long runs. Every output goes to
`build/`.

## Measured results

The Commit column gives the commit each figure ran on, or earlier RTL where
none was recorded.

| Target | Required | Measured | Make target | Commit |
|---|---|---|---|---|
| NTT butterfly utilization, back-to-back limbs, full build N = 2^16 | at least 90% | 99.00% forward, 98.87% inverse (agt_ntt unit, 6 limbs), and 98.32% and 98.36% for a 48-limb job from doorbell to status | `make ntt-rate` | 2967d06 |
| Same, small build N = 2^14 | at least 90% | 98.91% forward, 98.71% inverse (agt_ntt unit) | `make ntt-rate` | 2967d06 |
| Same, one 8-limb job from doorbell to status | at least 90% | 90.72% and 90.89% full, 89.32% and 87.30% small (missed) | `make ntt-rate` | 2967d06 |
| Same, 8 jobs of 8 limbs from 4 contexts | at least 90% | 96.21% full (N = 2^16), 96.9% small (N = 2^14) | `make tenants` | earlier RTL |
| Same, 8 limbs at N = 2^12 (use case 1's degree) | at least 90% | 85.38% forward, 83.80% inverse full (missed), 97.02% and 96.39% small | `make ntt-rate` | 2967d06 |
| KEYSWITCH multiplier utilization, N = 2^16, 48 limbs, dnum 3, 200-cycle latency | at least 70% | 70.3%, 1,559,357 cycles, prefetch 100.0%. Budget 73.1% for the RTL's form and 74.8% for the streaming schedule. Beside one NTT context 68.7%. Small (no target): 48.1% in 772,678 cycles, and 44.4% beside one NTT context | `make ksw-rate`, `make ksw-budget` | 2c704c2 |
| Use case 1 utilization, N = 2^12, 8 limbs, dnum 3 | reported | 11.8% full and 20.5% small one context at a time, 23.0% and 23.5% with every job slot busy, every result exact and decrypted | `make uc1-rate` | 2b2282d |
| KEYSWITCH at N = 2^16, l = Q = 48, dnum 1 and 2 | exact | both exact and decrypted, in 3,071,101 and 3,064,861 cycles | `make ksw-largest` | 14da128 |
| Prefetch efficiency on key-switching streams | at least 90% | 100.0% full (145,372 of 145,388 blocks), 99.7% small (15,131 of 15,184), degree at its cap of 16 | `make ksw-rate` | 2c704c2 |
| Added read traffic over degree one, interleaved short streams | at most 10% | +3.1% full, +1.4% small | `make test` | earlier RTL |
| Other contexts' loss while a fifth context's slot is rewritten | at most 5% | -0.96% full (a gain), 3.93% small with the load mix. -0.82% and 0.00% with transforms only. -12.25% and 1.70% with a KEYSWITCH load of the earlier staged form | `make tenants` | earlier RTL |
| Other contexts' loss while three contexts wait on a pending commit | at most 5% | 0.02% full, 0.00% small | `make tenants` | earlier RTL |
| Other contexts' loss while a large job waits and runs | at most 5% | 65.5% full and 81.2% small for a BCONV of 6,912 rows, 15.1% and 43.6% for a 7-limb job of 4,096 rows (missed) | `make tenants` | earlier RTL |
| Commit after the drain | N/32 + 200 cycles | 10 cycles at every N of both builds | `make tenants` | earlier RTL |
| Line and branch coverage of the per-landing tests | 90% per unit, every cover point | every unit met, 97.9% of lines and 98.7% of branches in all, and every cover point hit | `make coverage` | 3dac2df |
| Mutants | 30 in CI, each killed or proved equivalent, at most two waived | 206 rows, 30 in CI. All killed except M22, M99, M102, M164 to M166 and M219 (proved equivalent), M13 and M28 (waived), and M141, M204 and M224, which survive | `make mutants-ci`, `make mutants` | per row in `dv/mutants/runs.tsv` |
| Formal proofs | pass | every proof passes, unbounded (Formal proofs document) | `make formal` | 3dac2df |
| CI time, `.ci/run` on a clean clone with an empty HOME | about 30 minutes on 8 cores, well inside 120 on 2 | 32 minutes on 8 cores with the machine to itself (663 passed, 2 expected failures, 122 designs through `make comb-ports`, 30 mutants killed) and 3.7 CPU-hours; not measured on 2 cores (50 minutes on the older commit dc2fa40) | `.ci/run` (`make ci`) | 3dac2df |
| Full build synthesis, sum of the unit runs, slow corner, 2.5 ns | no negative slack | 16,023,252 cells, 5.41 mm², lowest slack +38 ps (agt_perm), before placement with the port budgets | `make synth` (`syn/run.sh` per unit) | 2c704c2 except agt_strm (050e76d), agt_param (8d6437f), agt_csr and agt_bconv_mac (0e19e7b), agt_spad (61f7914) |
| Small-build top level synthesized whole | no negative slack | 4,778,624 cells and 1.43 mm², not timed to sign-off (missed) | `syn/run.sh agt_top small` | earlier RTL |
| Butterfly and twiddle lanes after clock tree synthesis | no negative slack | +316 ps and +612 ps | `make synth-unit` | earlier RTL |
| Layout at 400 MHz, WC and BC | routed, no DRC, no negative slack | On the present constraints and RTL, 50 of the 94 runs pass (lowest WC setup +9.8 ps in the full agt_strm_store, lowest hold +22.5 ps), both agt_perm_auto_tag runs are over the cell limit, and 42 have no current record (missed) | `make pnr` | per run in `syn/pnr_runs.tsv` |
| Netlist of the reduced build, NTT job and reset from X | pass | the reduced RTL passes both; the netlist (1,701,546 cells) runs Icarus and Verilator out of a 9 GB cap while compiling (missed after two attempts) | `make netlist-check` | ea5d442 |

The Transform datapath, Key switching, Memory streaming, Tenants under load,
Verification plan and Synthesis and timing documents give these runs in full.

## Known issues

- KEYSWITCH meets 70% with 0.3 points to spare (70.3%); beside one NTT context it reaches 68.7% (1,595,389 cycles), and that context loses 80.9% of its rate (68.8% in the small build), because the key switch keeps agt_ntt busy (no target for either).
- Spare input buffers (rule 1), spreading of two-stream passes (rule 6) and waits per accumulator limb are not built, worth about 1 point in the budget; `ksw_spread` (make unit-long) is an expected failure.
- The RTL runs 4.0% above its form's budget, mostly in ModDown 1, because MOUT threads keep their buffers through two passes, which the budget does not model.
- The key-switch budget at 400 cycles of latency (about 55.3%) is an estimate, because pass read streams were never measured at 400 cycles.
- NTT utilization at N = 2^12 (full build) is 85.4% forward and 83.8% inverse, because the first limb's root squares and the in-order ring exit bound it near 89.5% and 87.3%.
- A single 8-limb NTT job of the small build reaches 89.3% and 87.3%, because one job cannot hide its first load and last store; `test_ntt_rate_target` is an expected failure, and its full form passes unexpectedly.
- agt_twid's twelve-set queue, table rounds on the product lanes and forwarded squares have had no second reader, because they came after the review of the four limb contexts.
- A BCONV of 19 limbs takes 6,912 of 7,296 rows, so other contexts lose 81.2% (small) and 65.5% (full) while it waits and runs (43.6% and 15.1% beside a 7-limb job); these long checks are expected failures.
- The dispatcher's transform rule slows contexts that send only transforms while other opcodes wait (230,120 cycles instead of 136,665, small build).
- Use case 1 with every job slot busy gains only 1.95 times (full) and 1.15 times (small), because pass stream openings wait for landing slots.
- ADD and MUL jobs of 8 limbs reach 82.4% of the read bound; the loss of scratchpad reads to the packer and unpacker is suspected, not confirmed.
- Two pass read streams in step reach 78.1% of the small build's port, because their caps of 7 blocks cover only about 224 cycles of data.
- The prefetch miss queues hold two misses and drop the rest (1,580 on the small key switch), because 16 entries gained only 0.1%.
- `make pnr` fails, because 42 of the 94 runs have no current record on the present constraints and RTL (each takes up to an hour and 5 to 11 GB), among them the runs of agt_cmd_ring, agt_cmd_seq_data, the full agt_cmd_seq_const, agt_strm_pf, agt_strm_rd_port, agt_bconv_mac and agt_bconv_wbuf, whose repairs therefore have no layout (of the repaired units only the small agt_csr and both agt_csr_ctx pass). None of the 42 has a finished layout on any commit; the last runs that ended, each at an error, are of 98197ee (small agt_cmd_ring, agt_cmd_disp and agt_cmd_issue), 90ad8b2 (full agt_bconv_wbuf), 2005cfe (full agt_cmd_seq_const) and 0e19e7b (small agt_perm_turn).
- Full `agt_bconv_wbuf` (congestion on 360 um), both `agt_cmd_issue` runs (router memory on 110 um) and the small `agt_perm_turn` (macro placement on 120 um, power grid on 140 um) have not routed after two attempts. On their present dies (160 um, and 180 um with 4 um halos) agt_cmd_issue was stopped for memory at global routing and agt_perm_turn killed for memory in detailed routing; the agt_csr run at the layout size and the full agt_cmd_seq_data ran out of their 12 GB cap in detailed routing, and the small `agt_cmd_ring` on 110 um has not been run.
- `agt_perm_auto_tag` (378,938 and 92,277 cells), `agt_perm_omega` (334,962) and `agt_strm_gearbox` (76,485) are over the cell limit in both builds with no layout form, because the tag's 64 to 256 lanes are generate loops with no module to lay out alone and every configuration has at least 64.
- Several planned runs use module defaults rather than instance parameters, the dies of their own (Synthesis and timing, section Dies of their own) were checked through pin placement only, and a lane array's layout form uses register shells, which do not show the lane's area or the wires across it.
- The port budgets of units and submodules were timed before placement only; agt_perm_auto_wr keeps about 16 ps, so its layout may miss.
- The read grant of agt_spad still passes four buffers before placement (+258.1 ps in the full build), because ABC builds part of the read request multiplexer from the masked valids rather than from the select copy's index.
- The small-build top level is not timed to sign-off, because OpenROAD's repair was stopped at 9.9 GB and OpenSTA without buffer trees says nothing of the logic.
- `make netlist-check` fails on the netlist, because the reduced netlist (1,701,546 cells) runs Icarus and Verilator out of a 9 GB cap while compiling; its RTL passes both tests.
- Synthesis timing is before placement with the lanes boxed; agt_bconv's factor_q and agt_twid_derive's power array stay in flip-flops, and agt_bconv's factor check and accumulate stage were never synthesized.
- `make ksw-largest` last passed on commit 14da128, and of the full build's `make ksw-long` forms and the small build's strikes at a slice boundary or behind held writes only the KEYSWITCH kill tests have run on the present RTL, because each shape takes from minutes to over an hour.
- The changed lines of agt_bconv_mac and agt_strm_pf hold no mutable operator, and M99, M164 to M166 and M219 are proved equivalent on the small build only.
- The tenant figures predate the KEYSWITCH streaming form, and the full build's kill-at-commit and overlap tenant tests were stopped unfinished.
- A fault or kill ends a job only after its queued unit tasks finish, so a stop can take about 186,880 cycles before the memory term.
- Table values that agt_bconv does not multiply by are not checked against their modulus, so a bad one gives wrong results with no fault.
- The model commits a slot at the status write's data, a few cycles after the specified job end, dispatches a job at its doorbell and ends it when its status B is queued, and does not predict ECC, BOUNDS or workspace WRITE faults or the destination of a job faulted by READ or WRITE, so those tests set the cause themselves, leave that memory out of the comparison and kill only jobs that have begun reading.
- agt_strm_wr_port issues a second write of a block while the first waits for its B (a STORE into a descriptor's line and the job's status write, in read_waits_for_two_writes); the read port waits for both, but the two have different AWIDs and the memory may apply them in either order.
- test_ksw_unit checks control order, not data, and the overlap kill and key-error tests trigger on key reads only.
- While one context's status write waits for its B, no other context's status write is issued, so one slow B delays HEAD and BUSY of every context (seen in a probe, allowed by the Interface).
- Four Interface rules have no test at the ports (HEAD passing 2^16, counter wraps and saturation, CAPACITY, and an ECC read with no job in flight), for the reasons the Verification plan gives.
- The other context's loss in the mid-job KEYSWITCH fault tests swings from -50% to 26%, because such a window holds one to three of its jobs.
- No top-level test uses a key above 455 limbs, and in the held-write tests the closest read of a block comes about 1,450 cycles after its write's B, so no top-level read is held at the port for a B.
- agt_strm departs from the model-checked lookup pipeline in five ways, the AR queue and the hold in an AW's cycle among them, that were not model-checked again (the read port's k-induction proof covers both).
- agt_strm test T7 is an expected failure, because a prefetch takes only a free slot and never evicts and the stream that starts a run holds slots for its demands, so the fill cannot reach a full port through the unit's ports, and kill_second_load times some aborts from an earlier run, so they can drift.
- late_ecc_store and late_ecc_units also pass without the scratchpad busy flag, so an assertion in agt_cmd_seq checks the order, and the eviction race test reproduces on the small build only.
- CI elaborates only the small build, because Yosys takes over half an hour on the full build.
- The kill on a commit's cycle is reached by one of three timed trials, so a change of commit latency can fail `make coverage`.
- Verilator 5.052 counts a function branch that ends in a return as missed (79 lines in agt_cmd, agt_ntt, agt_alu and agt_perm).
- `agt_fifo` drops a push accepted in the same cycle as a flush.
- The k-induction proofs read unit internals by hierarchical name, and delivery of landed slots is checked in simulation only, because agt_strm is too large to prove.
- agt_strm, agt_strm_rd_port, agt_bconv and agt_cmd_seq are past the split guide of about 600 lines of logic.
- Mutants M141 (agt_cmd_seq), M204 (agt_alu_store) and M224 (agt_bconv) survive, because each only delays work (more input threads holding an older thread's transforms, a result ring wrapping one row early that the lane timing never reaches, one MAC held back a cycle during a factor check) and no test checks those cycles; M204 is taken to be equivalent but not proved.
- The mutant records do not watch bench files outside a test's folder, so a change there needs `make mutants-all`, and no mutant lies in `rtl/pkg` or `rtl/top`.
- pytest-xdist 3.8 ignores `--dist loadgroup` under pytest 9.2, so every unit bench locks its build folder while it runs.
