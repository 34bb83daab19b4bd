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
 |  agt_cmd  |------+               |                  |                 |
 +-----------+      |  tasks        |                  |                 |
       | KEYSWITCH  +---------------+-+-------------+--|----------+      |
 +-----------+      |                 |             |  |          |      |
 |  agt_ksw  |------+                 |             |  |          |      |
 +-----------+                        v             v  v          v      |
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

The job path runs NTT and INTT jobs end to end on both builds, from the
doorbell through descriptor fetch, dispatch, limb loads, transforms and
stores to the status write-back, for every ring degree of the build and any
limb count of the slot. The top-level tests compare every job and the whole
memory image with the reference model.

- agt_cmd: 64 rings (16 small), doorbells, round-robin fetch two ahead,
  dispatch over 4 job slots (2 small), job checks with fault causes, the
  partition allocator, pipelined limb sequencers, status write-back, faults
  and kill
- agt_param: 16 slots with active and shadow copies, epochs, reference counts
  and commits, with shadow writes refused while a commit is pending
- agt_csr: the register map, doorbells, kill and clear, fault records,
  completion counts and interrupts, and the C header `include/agt_regs.h`
- agt_strm: AXI4 masters, 32 read landing slots and 32 writes per port,
  demand and prefetch (off, degree one, adaptive), the slot ownership and
  write ordering rules, pack and unpack, descriptor fetch and status
  write-back
- agt_ntt, agt_twid, agt_perm: 128 butterflies (32 small) with the
  eight-stage Barrett multiplier, constant-geometry recirculation, twiddles
  derived per limb, and the corner turn
- agt_spad: 64 banks (16 small) of 7296 words with SECDED, the conflict-free
  bank map, vector ports and the partition check

## Running

| Command | What it does |
|---|---|
| `make lint elab test mutants` | The CI checks: lint, elaboration, all tests and the mutant table, on both builds |
| `make lint` | Verilator `-Wall` and slang on each build, and a Verible format check |
| `make elab` | Yosys reads each build and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | pytest over `dv/`, unit tests and top-level tests, in parallel |
| `make ntt-rate` | NTT rate measurement, prints `NTT_RATE` lines |
| `make mutants` | The mutant table (deliberate test bugs in copies of the RTL) against its tests |
| `make model` | Murphi models of the read slot protocol with rumur (outside CI) |
| `make synth-unit` | Synthesis and timing of datapath lanes on ASAP7 (outside CI) |
| `make format` | Verible formatting of `rtl/` in place |
| `make clean` | Removes `build/` |

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible,
Python 3.11 with the packages of `dv/requirements.txt` (cocotb 2.1,
cocotbext-axi, cocotbext-apb, galois, NumPy, pytest, pytest-xdist), and for
`make model` the Debian package `rumur`. `.ci/run` installs the Python and
Debian packages and checks the others. `make test` uses every core by
default, and `PYTEST_WORKERS=n` limits it. Every build output goes to
`build/`.

## Measured results

Each figure names the make target that measured it. Runs were made on the
development machine (8 cores).

| Target | Required | Measured | Make target |
|---|---|---|---|
| NTT butterfly utilization, back-to-back limbs through the transform datapath, full build N = 2^16 | at least 90% | 95.41% forward, 95.16% inverse | `make ntt-rate` (agt_ntt unit) |
| Same, small build N = 2^14 | at least 90% | 95.93% forward, 95.09% inverse | `make ntt-rate` (agt_ntt unit) |
| NTT butterfly utilization of one 8-limb job from doorbell to status, full build N = 2^16 | at least 90% | 86.75% forward, 86.57% inverse (missed) | `make ntt-rate` (top level) |
| Same, small build N = 2^14 | at least 90% | 87.72% forward, 87.13% inverse (missed) | `make ntt-rate` (top level) |
| NTT butterfly utilization of one 48-limb job from doorbell to status, full build N = 2^16 | at least 90% | 95.79% forward, 95.58% inverse | `make ntt-rate` (top level) |
| Same, per limb inside a job (8-limb minus 6-limb job) | at least 90% | 97.83% full, 97.34% small | `make ntt-rate` (top level) |
| Multiplier utilization in KEYSWITCH, N = 2^16, 48 limbs, dnum 3 | at least 70% | not measured, agt_ksw not built | none yet |
| Prefetch efficiency on key-switching streams | at least 90% | not measured, agt_ksw not built; 100% on one long contiguous stream | `make test` (agt_strm unit) |
| Added read traffic over degree one, interleaved short streams | at most 10% | -3.1% full, -0.9% small | `make test` (agt_strm unit) |
| Throughput loss of other contexts during a reconfiguration | at most 5% | not measured | none yet |
| Commit after the last holding job ends | N/32 + 200 cycles | 9 cycles after the job's status write response | `make test` (top level, mixed_set_refused) |
| Butterfly lane with Barrett multiplier, ASAP7 slow corner, 2.5 ns, after clock tree synthesis | no negative slack | +316 ps | `make synth-unit` |
| Twiddle lane (Barrett multiplier), same conditions | no negative slack | +612 ps | `make synth-unit` |

The mutant table holds 30 deliberate one-line test bugs. In `make mutants`,
27 are killed by their tests, one is proved equivalent with eqy, and two are
waived with their reasons in `dv/mutants/waivers.tsv`. A clean run of
`.ci/run` (`make lint elab test mutants`) took 27 minutes on the 8-core
development machine, of which `make test` took 10 minutes (78 passed, 2
expected failures), more than the ten minutes aimed at for the per-landing
checks.

The top-level rate of a single job includes loading its first limb and
storing its last one, with 200-cycle memory latency, which the transform
datapath cannot hide inside the job.

## Known issues

Features not built yet:

- agt_alu, agt_bconv and agt_ksw are not built, and agt_perm has no
  automorphism network yet. ADD, SUB, MUL, MAC, AUTOMORPHISM, RESCALE,
  MODSWITCH, BCONV and KEYSWITCH end with a fault of cause OPCODE.
- The KEYSWITCH rules on digit size, workspace and spilling are specified but
  not built or tested.
- Coverage, formal proofs, `make synth` of the whole design and `make pnr` are
  not set up. Only single datapath lanes were synthesized, and they were not
  routed.

Missed targets and open risks:

- The NTT rate of a single 8-limb job at the top level is 86.6 to 87.7%,
  below 90%, because loading the first limb and storing the last are not
  hidden. The test `test_ntt_rate_target` stays in the suite as an expected
  failure. A 48-limb job reaches 95.6 to 95.8% in the full build, and the
  per-limb rate inside a job is above 97%.
- The key-switch schedule as described reaches about 69.9% multiplier
  utilization, below the 70% target, and its budget has not been recomputed
  (design review S6).
- In the full build at N = 2^12, deriving a limb's twiddle tables takes about
  300 cycles against about 200 for the limb, so small-N transforms run below
  the rate of the largest N. It was not measured.

Known weaknesses:

- agt_strm differs from the checked pipeline model in three ways that were
  not model-checked again: eviction takes only landed slots, a prefetch that
  meets an outstanding write of its block is skipped rather than held, and
  writes and job ends act on arrival rather than in the allocate stage.
- agt_strm test T7 (all slots holding in-flight prefetches before a demand
  miss) cannot fill a port through the unit's ports and stays an expected
  failure.
- The path from agt_strm's read-port ready to the load stream's request
  registers is estimated at about 2.1 ns and has not been confirmed by
  synthesis of the whole unit.
- A scratchpad fault that arrives after every task of its job has completed
  is dropped rather than reported.
- Tests of the largest limb count (96 full, 48 small) run only at N = 2^12.
  READ, WRITE, FETCH and DOORBELL faults are tested in the unit testbenches
  but not at the top level.
- With Verilator's random initial state, a submodule's copy of the clock or
  reset can start at a random value, so every testbench drives clock and
  reset to zero before the first evaluation.
- agt_twid is longer than 600 lines.
- The per-landing checks take longer than the ten minutes aimed at, mostly in
  Verilator builds of the full build and the mutant runs.
