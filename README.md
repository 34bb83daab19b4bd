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

Each item below passes its unit testbench on both builds.

- FIFO, round-robin arbiter, and SECDED over 144-bit words
- agt_spad: banked scratchpad with the conflict-free bank map, vector ports,
  ECC and the partition check
- agt_csr: registers, doorbells, kill and clear, fault records, interrupts and
  the parameter slot window
- agt_strm: AXI4 masters, read landing slots, degree-one and adaptive
  prefetch, write ordering, descriptor fetch and status write-back

## Running

| Command | What it does |
|---|---|
| `make lint elab test` | The CI checks: lint, elaboration and all tests, on both builds |
| `make lint` | Verilator `-Wall` and slang on each build, and a Verible format check |
| `make elab` | Yosys reads each build and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | pytest over `dv/`, unit tests and top-level tests, in parallel |
| `make ntt-rate` | NTT rate measurement, prints `NTT_RATE` lines |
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

| Target | Required | Measured | Make target |
|---|---|---|---|
| NTT butterfly utilization, full build, N = 2^16, forward and inverse | at least 90% | not yet measured | `make ntt-rate` |
| NTT butterfly utilization, small build, N = 2^14, forward and inverse | at least 90% | not yet measured | `make ntt-rate` |
| Multiplier utilization in KEYSWITCH, N = 2^16, 48 limbs, dnum 3 | at least 70% | not yet measured | not yet available |
| Prefetch efficiency on key-switching streams | at least 90% | not yet measured | `make test` (agt_strm unit) |
| Added read traffic over degree one, interleaved short streams | at most 10% | not yet measured | `make test` (agt_strm unit) |
| Throughput loss of other contexts during a reconfiguration | at most 5% | not yet measured | not yet available |
| Commit after the last holding job ends | N/32 + 200 cycles | not yet measured | `make test` |

## Known issues

- agt_alu is not built, so ADD, SUB, MUL, MAC, RESCALE and MODSWITCH do not run.
- agt_bconv is not built, so BCONV does not run.
- agt_ksw is not built, so KEYSWITCH does not run.
- The automorphism network in agt_perm is not built, so AUTOMORPHISM does not
  run.
- The key-switch schedule as described reaches about 69.9% multiplier
  utilization, below the 70% target, and its budget is still to be recomputed.
- Coverage, formal proofs and mutant runs are not set up yet.
- `make pnr` and `make synth` of the full design do not exist yet.
