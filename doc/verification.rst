Verification plan
=================

The block is checked against one transaction-level reference model, written
from the Interface specification alone, and every expected value comes from
that model or from an independent implementation, never from the design.
Where the model and the RTL disagree, the specification decides which one is
fixed. The top-level testbench drives the real ``agt_top`` of each build
through its AXI and APB ports. Only the hardest units have a testbench of
their own.

Reference model
---------------

The model lives in ``dv/model`` as the Python package ``agt_model``. It holds
the memory image, the descriptor and status formats, the register map with
its refusal rules, the parameter slots with their active and shadow copies,
epochs, reference counts and commits, the rings with HEAD and TAIL, and the
semantics of every opcode with the job checks in their order of precedence.
Transforms run on NumPy ``uint64`` arrays with every 36-bit product split into
18-bit halves, so an N = 2^16 transform of 48 limbs takes a few seconds.

RESCALE, MODSWITCH, BCONV and KEYSWITCH take their constants from the table
in the model's memory image, as the block does, so a wrong table gives the
same wrong result in both. ``agt_model.host`` builds the tables from a
parameter set the way software would. The model also decides READ and WRITE
faults. A job whose operand meets an error range of the memory ends with that
cause and the erroneous block as FAULT_ADDR, and its destination is left out
of the memory comparison, since the specification leaves it undefined.

We do not trust the model's formulas on their own, so ``dv/model/ops_check.py``
checks results in a different way.

.. list-table:: Independent checks
   :header-rows: 1
   :widths: 20 80

   * - Job
     - Independent check
   * - NTT, INTT
     - galois's NTT over GF(q) at every N from 2^12 to 2^16, with the
       negacyclic twist and the bit reversal applied in the test and ψ chosen
       so that ψ^2 is galois's primitive N-th root. INTT must invert NTT.
   * - RESCALE
     - The source is rebuilt as one big integer a per coefficient by Garner's
       mixed-radix method, and every output residue must equal
       round(a/r) = floor((2a + r)/2r) modulo its q_i.
   * - MODSWITCH
     - From the output's own CRT value c, w = a - c·r is centred modulo the
       source's Q. It must be a multiple of t, congruent to a modulo r and at
       most t·(r - 1)/2 in magnitude, (a - w)/r must be exact, and the result
       must be congruent to a·r^-1 modulo t. These conditions allow exactly
       one w. Evaluation-domain results are taken back with the model's INTT.
   * - BCONV
     - u = (z_j - x)·Q'^-1 mod p_j must be below l and the same for every
       output limb j, with x the source's CRT value.
   * - AUTOMORPHISM
     - In the coefficient domain the result must match the index rule,
       written out one coefficient at a time, and b(ζ) = a(ζ^g) must hold at
       every root ζ = ψ^(2j+1), with both sides taken through galois's NTT. In
       the evaluation domain the result must equal galois's NTT of the
       coefficient-domain result.
   * - ADD, SUB, MUL, MAC
     - Sampled coefficients against Python integers, and q - 1 squared is 1.
   * - KEYSWITCH
     - The tests generate the secret keys and the switching key themselves,
       and every KEYSWITCH that ends done is decrypted. (d0 + d1·s') - c·s
       must lie within the noise bound of hybrid key switching, by
       big-integer CRT. This catches an error that the model and the RTL
       share.

The model's own tests are ``dv/model/test_model.py`` (transforms against
galois, limb packing, descriptor format, register refusals, commit rules and
fault precedence), ``dv/model/test_model_ops.py`` (the checks above at
N = 2^12 and 2^13, the centred-remainder edges 0, h, h + 1 and r - 1, every
row of the Job checks table, CAPACITY for every source count up to 48, and
the working set with and without slices) and ``dv/model/test_ksw.py``
(KEYSWITCH decryption at dnum 1 to 4 and with l below Q, the schedule's
arithmetic with a dirty workspace, and the budget script).

Testbench
---------

The top-level testbench wraps ``agt_top`` in ``dv/tb/agt_tb_top.sv``, which
only flattens the struct ports into the signal names that cocotbext-axi and
cocotbext-apb expect. Every AXI port gets a memory responder built from
cocotbext-axi's channel models, and all ports share one memory image, as the
block sees one address space. The testbench compares with the model:

* every status word when its B response is sent, including code, cause and
  epoch;
* every register read at quiescent points, and PSLVERR of every access;
* ``ctx_irq_o`` and ``global_irq_o`` against the model's interrupt state;
* the whole memory image at the end of each test, so a write outside the
  destinations and status words is found. Destinations of killed jobs and of
  jobs cut by a reset are excluded, because the specification leaves them
  undefined.

The responders check the AXI rules of the specification on every request.
These are burst shape and alignment, port selection by address bits [11:10],
zero ``lock``, ``cache``, ``prot`` and ``qos``, write strobes, WLAST, no read
ID reused while outstanding, at most 32 reads and 32 writes outstanding per
port, and no read issued over a range whose write still waits for its B
response. While ``rst_ni`` is low and for the two synchronizer edges after
its release, PREADY and every AXI valid must stay low.

Tests run from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``) with assertions on and fixed seeds. Each test
has a watchdog in simulated time, and each top-level test runs in its own
simulator process on a shared Verilator build per build, so pytest-xdist can
spread them over cores.

Memory profiles
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Profile
     - Timing
   * - random
     - Every burst gets a latency drawn from 1 to 200 cycles. Read bursts
       return out of order with their beats interleaved, and every ready and
       valid of the memory side stalls with probability 0.3 per cycle.
   * - fixed
     - Every burst gets the same latency (200 cycles unless the test says
       otherwise) with no stalls, so a run is repeatable and two phases of a
       run can be compared.

Latency is counted from the request handshake to the first beat that is
offered, so 32 bursts in flight overlap their latencies. The write response
is held back at least until the last data beat. A test can also answer
chosen blocks late, with SLVERR, or hold their B responses. A held read or B
response is sent at a cycle the test names once the request has arrived, and
a held read can be answered with SLVERR. The environment can also drive one
APB write whose setup phase falls on a chosen edge, which we use to land a
register write on a chosen cycle next to a block event.

Unit testbenches
~~~~~~~~~~~~~~~~

The unit testbenches of agt_alu, agt_bconv, agt_perm_auto and agt_ntt share
one scaffold in ``dv/unit/common``. The module agt_spad_host places the unit
as client 0 of a real agt_spad, with the testbench port as client 1, and
``unit_bench.py`` provides the clock, reset, cycle count, watchdog,
completion records, row access on the testbench port and random
backpressure. Each unit's expected values come from its own reference in the
bench folder (``ntt_ref.py``, ``alu_ref.py``, ``bconv_ref.py``,
``auto_ref.py``, ``strm_model.py``, ``csr_model.py``), written from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Unit
     - Pytest files
     - Main tests
   * - agt_ntt, agt_twid
     - ``dv/unit/ntt/test_ntt_*.py``
     - forward_inverse_each_n, largest_operands, mixed_degrees_back_to_back,
       pass_order, sets_follow_copy, reset_in_traffic, rate_forward,
       rate_inverse, and the review cases stop_bound_limbs_ahead,
       large_then_four_small, contexts_reused_under_backpressure and
       reset_with_four_limbs
   * - agt_perm
     - ``dv/unit/perm/test_perm_*.py``
     - every_galois_smallest_degree, random_draws_every_degree,
       several_sequencers_with_backpressure, reset_in_traffic,
       cycles_per_limb, affine_permutations, and the plan check
       ``test_perm_plan.py``
   * - agt_alu
     - ``dv/unit/alu/test_alu_*.py``
     - every_subop, modulus_widths, mixed_traffic, reset_in_traffic,
       stream_operands, moddown_own_limb_passes, stream_err_mid_pass,
       stalled_pass_bound, rate_add, rate_modswitch, rate_stream
   * - agt_bconv
     - ``dv/unit/bconv/test_bconv_*.py``
     - widths_and_edges, group_sizes, crt_definition,
       backpressure_and_contention, reset_in_traffic, record_offsets, rate
   * - agt_strm
     - ``dv/unit/strm/test_strm*.py``
     - identical_operands, write_drops_prefetch, job_end_drops_prefetch,
       read_waits_for_write_response, read_on_bus_before_write,
       read_waits_for_two_writes, job_end_beside_claim, prefetch_traffic,
       reset_in_traffic, random_mix, read_streams_exact, read_stream_slverr,
       read_stream_kill, read_stream_discard, read_caps_beside_load, the
       slot budget bench ``test_strm_share.py``, the drop and eviction
       benches, the rate benches, and ``test_strm_monitor.py`` for the
       bench's own read order check
   * - agt_cmd
     - ``dv/unit/cmd/test_cmd.py``, ``test_ksw_pass*.py``,
       ``test_ksw_open.py``
     - every_opcode, opcode_checks, job_check_faults, kill_running_job,
       abort_waits_for_reads, kill_at_dispatch, commit_pending_holds_dispatch,
       reset_mid_traffic, random_mix, degree_switch_back_to_back,
       every_degree_both_directions, load_pairs_back_to_back, and the pass
       and opening benches of the KEYSWITCH streams
   * - KEYSWITCH sequencer
     - ``dv/unit/ksw/test_ksw_*.py``
     - the dependency rules bench (section KEYSWITCH dependency rules)
   * - agt_spad
     - ``dv/unit/spad/test_spad.py``
     - random_rows_and_gathers, read_after_write, ecc_injection,
       ecc_counts_only_performed_reads, bounds_violations, reset_in_traffic,
       ports_round_robin
   * - agt_csr, agt_param
     - ``dv/unit/csr/test_csr.py``
     - reset_values, refused_accesses, write_one_to_clear,
       doorbell_kill_clear, shadow_window, commit_held_by_reference,
       same_cycle_commits, access_through_reset
   * - common cells
     - ``dv/unit/common/test_common.py``
     - SECDED encoder and single and double errors, FIFO traffic and
       flush, arbiter fairness

The AXI slave of the agt_strm bench fails a read whose first ARVALID
comes while a write of its block waits for its B, counted from the write's
first AWVALID to its B handshake, both cycles included. A read that was
already on AR when the write's AW appeared may be accepted before the B.
``test_strm_monitor.py`` feeds this check hand-written traffic without a
simulator, with reads that must fail and reads that must pass.

.. list-table:: Directed agt_strm tests of reads beside writes and drops
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and expected outcome
   * - read_on_bus_before_write
     - The first demand of each port waits on AR with ARREADY low while
       another job slot writes the whole limb with 300 cycles to each B.
       Every read that was on AR is accepted after its block's AW and before
       its B, no other read is first presented while its block's write
       waits, and each block holds the old data if its read landed before
       the B and the new data otherwise.
   * - read_waits_for_two_writes
     - A STORE of a limb and a status write into its first block X are both
       outstanding, with their B responses held. The load of X waits once in
       the AR queue behind descriptor reads held on AR, and once at lookup.
       The STORE's B responses return first. X is read only after the status
       write's B, and the load sees the stored limb with the status in bytes
       56 to 63 of X.
   * - job_end_beside_claim
     - A job leaves prefetched slots behind, and its job end is driven in the
       cycle after lookup claims a prefetch for another context on a port that
       holds one of them, so the claim is in allocate when the job end
       arrives. Every such slot is retired, and the other load is exact.

Make targets
~~~~~~~~~~~~

``make test`` runs the per-landing set, every test without the pytest marker
``long``. ``dv/conftest.py`` marks the long forms in its table
``LONG_FORMS``, each with the make target that runs it. A test that takes
more than a few minutes of simulation gets a short form for CI and a long
form behind the marker or an environment switch, with a make target for the
long form. The per-landing set keeps every unit bench of the small build,
every opcode and every fault cause on the small build's top level, and the
full build's top level with one or two tests of each area, which together
run every unit of the full build.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Runs
   * - ``make test``
     - the per-landing set
   * - ``make ksw-long``
     - the KEYSWITCH long forms of both builds, with ``AGT_KSW_LONG=1``
   * - ``make ops-long``
     - the full build's element-wise, automorphism, conversion and field
       fault tests at every N
   * - ``make full-long``
     - the full build's long fault, data, commit and held-write tests, and
       the stop tests at each build's largest N
   * - ``make unit-long``
     - the full build's unit benches, every Galois element in the
       automorphism benches (``AGT_PERM_SWEEP=1``), and the small build's long
       KEYSWITCH rules bench
   * - ``make tenants``
     - the tenant tests with their throughput targets (``AGT_TENANTS=1``)
   * - ``make rules-long``
     - the full build's Interface rule tests that CI leaves to the small
       build (``AGT_RULES_LONG=1``)
   * - ``make test-long``
     - ``ksw-long``, ``ops-long``, ``full-long``, ``unit-long``, ``tenants``,
       ``strm-rate`` and ``rules-long``
   * - ``make ntt-rate``, ``make alu-rate``, ``make strm-rate``, ``make
       ksw-rate``, ``make uc1-rate``
     - the rate measurements
   * - ``make ksw-largest``
     - KEYSWITCH at N = 2^16 with 48 limbs at dnum 1 and 2
   * - ``make ksw-budget``
     - the KEYSWITCH schedule budget (Key switching document, section
       Budget)

Requirements
------------

Each row names the tests that cover a feature, in the small (S) and full (F)
builds, and the make target that runs them. Unit tests are named by their
cocotb test, and top-level tests by their case of ``test_top``.

.. list-table:: Features
   :header-rows: 1
   :widths: 26 44 10 20

   * - Feature
     - Tests
     - Builds
     - Target
   * - Ring degree 2^12 to 2^16 chosen per job
     - every_ring_degree, ring_degree_switch, agt_ntt forward_inverse_each_n
     - S, F
     - ``make test``
   * - Up to 48 limbs, primes below 2^36
     - every_ring_degree (Q + P limbs), top_operands, alu_wide_and_top,
       bconv_shapes, ksw_largest_dnum1 and 2
     - S, F
     - ``make test``, ``make ops-long``, ``make ksw-largest``
   * - 64 descriptor rings, doorbells, scheduling across contexts
     - single_ntt, many_contexts, bad_descriptors, kill_contexts,
       doorbell_past_ring, doorbell_job_pending, stress_1 to stress_3,
       agt_cmd unit test_cmd
     - S, F
     - ``make test``
   * - Parameter slots, shadow copy, epoch, reference count, commit at zero
     - mixed_set_refused, short_job_behind_commit, ring_degree_switch,
       agt_csr commit_held_by_reference, formal proof of agt_param, tenant
       tests
     - S, F
     - ``make test``, ``make formal``, ``make tenants``
   * - Twiddles generated per stage seed, regenerated in the background
     - agt_ntt forward_inverse_each_n, large_then_four_small,
       contexts_reused_under_backpressure, ring_degree_switch
     - S, F
     - ``make test``
   * - Forward and inverse negacyclic NTT
     - every_ring_degree, top_operands, ntt_rate, agt_ntt unit tests
     - S, F
     - ``make test``
   * - ADD, SUB, MUL, MAC
     - alu_every_degree, alu_wide_and_top, agt_alu unit tests
     - S, F
     - ``make test``, ``make ops-long``
   * - RESCALE and MODSWITCH with their correction terms
     - rescale_both_domains, modswitch_both_domains
     - S, F
     - ``make test``, ``make ops-long``
   * - AUTOMORPHISM X to X^(5^k) and X^(2N-1)
     - auto_coefficient, auto_evaluation, uc1_rotate, agt_perm unit tests
     - S, F
     - ``make test``, ``make ops-long``
   * - BCONV for ModUp and ModDown
     - bconv_shapes, factor_bconv, stop_bound_bconv, agt_bconv unit tests
     - S, F
     - ``make test``, ``make ops-long``
   * - KEYSWITCH with dnum 1 to 4
     - ksw_digits, ksw_levels, ksw_sliced, ksw_single_digit,
       ksw_random_shapes, ksw_in_place_moddown, uc1_relinearize
     - S, F
     - ``make test``, ``make ksw-long``
   * - Scratchpad banks with SECDED and conflict-free mapping
     - agt_spad unit tests, late_ecc_store, late_ecc_units, ksw_ecc_error
     - S, F
     - ``make test``, ``make ksw-long``
   * - AXI masters, 32 outstanding 16-beat bursts per port
     - the responders' checks in every top-level test, agt_strm unit tests
     - S, F
     - ``make test``
   * - Adaptive stream prefetcher per context
     - prefetch_traffic, identical_operands, write_drops_prefetch,
       stale_prefetch, prefetch_key_limbs, ``make ksw-rate``
     - S, F
     - ``make test``, ``make ksw-rate``
   * - APB registers, fault records, interrupts
     - register_map, single_ntt, bad_descriptors, status_write_error,
       clear_fault_status_b, clear_fault_fetch_error, stress_1 to stress_3,
       agt_csr unit tests
     - S, F
     - ``make test``
   * - Reset in mid traffic, access in the first cycle after reset
     - reset_in_traffic (top level and agt_strm), agt_perm reset_in_traffic,
       agt_ntt reset_with_four_limbs
     - S, F
     - ``make test``

.. list-table:: Invariants
   :header-rows: 1
   :widths: 36 64

   * - Invariant
     - How it is checked
   * - Every output limb equals the model, bit for bit
     - Every top-level test compares every destination and the whole memory
       image with the model, and the independent checks confirm the model.
   * - Every job computes with the epoch it was issued under
     - Every status word's epoch is compared with the model.
       mixed_set_refused, short_job_behind_commit, ring_degree_switch and the
       tenant tests commit and rebind while jobs are in flight.
   * - Every AXI read is consumed once or dropped, never delivered to another
       context, and partitions never overlap
     - Formal proofs of agt_strm_rd_port (delivery) and agt_cmd_alloc
       (partition overlap), the Murphi models of ``make model``,
       stale_prefetch, and the use case 3 tests, which allow no read of a
       job's operands after its status write.

.. list-table:: Corner cases of the requirements
   :header-rows: 1
   :widths: 28 46 26

   * - Corner case
     - Tests (builds, target)
     - Cover property
   * - Operands of q - 1 squared at the largest modulus
     - top_operands (S, F, ``make test``), alu_wide_and_top (S ``make
       test``, F ``make ops-long``)
     - agt_cover_alu
   * - One context switching from N = 2^16 to N = 2^12 between back-to-back
       jobs
     - ring_degree_switch (F, ``make test``), agt_cmd
       degree_switch_back_to_back (F, ``make test``)
     - agt_cover_disp
   * - The conjugation automorphism
     - auto_coefficient, auto_evaluation, uc1_rotate (S, F, ``make test``
       and ``make ops-long``)
     - agt_cover_disp
   * - Two interleaved streams whose next addresses collide in the prefetch
       table
     - agt_strm unit tests in adaptive mode (S, F, ``make test``). No test
       aims at it by name, and the cover property counts it.
     - agt_cover_pf
   * - A kill arriving on the cycle a reconfiguration commits
     - kill_at_commit (S ``make test`` with three offsets, S and F ``make
       tenants`` with eleven)
     - agt_cover_top

.. list-table:: Use cases
   :header-rows: 1
   :widths: 24 52 24

   * - Use case
     - Acceptance tests
     - Target
   * - 1. Relinearize and rotate at full rate
     - uc1_relinearize and uc1_rotate at N = 2^12, l = 8, dnum 3 on both
       builds, and the utilization report of ``make ksw-rate``
     - ``make test``, ``make ksw-long``, ``make ksw-rate``
   * - 2. Mixed-parameter tenants with live reconfiguration
     - reconfig_under_load, pending_head_of_line, kill_at_commit
     - ``make test``, ``make tenants``
   * - 3. Fault containment
     - uc3_key_error, uc3_kill, fault_containment, stop_kill_ntt_smallest and
       stop_kill_ntt_largest
     - ``make test``, ``make ksw-long``, ``make full-long``
   * - 4. Memory streaming
     - prefetch_traffic (interleaved short streams and efficiency), the
       prefetch efficiency of ``make ksw-rate``
     - ``make test``, ``make ksw-rate``
   * - 5. Bulk transforms
     - every_ring_degree, ntt_rate, agt_ntt rate_forward and rate_inverse
     - ``make test``, ``make ntt-rate``

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 36 24

   * - Target
     - Measured by
     - Held by
   * - NTT at 90% of peak on back-to-back N = 2^16 limbs
     - ntt_rate (``NTT_RATE_TOP`` lines), agt_ntt rate benches
     - test_ntt_rate_target, expected failure
   * - Multiplier utilization of 70% in KEYSWITCH at the target shape
     - ``make ksw-rate`` (``KSW_RATE`` lines)
     - test_ksw_utilization_target, expected failure
   * - Prefetch efficiency of 90% on key-switching streams
     - ``make ksw-rate`` (``KSW_RATE`` lines), prefetch_traffic on one long
       polynomial
     - prefetch_traffic
   * - At most 10% added read traffic over degree one on short streams
     - prefetch_traffic
     - prefetch_traffic
   * - At most 5% throughput loss of other contexts during a
       reconfiguration
     - reconfig_under_load, large_job_waiting (``TENANT_*`` lines)
     - test_reconfig_loss, and as expected failures
       test_reconfig_keyswitch_loss (full build) and
       test_job_waiting_window, in ``make tenants``
   * - A drained slot commits within N/32 + 200 cycles
     - mixed_set_refused, short_job_behind_commit, tenant tests
     - each of these tests

Top-level tests
---------------

Transforms and control
~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/top_tests.py`` runs from ``test_top_<build>_control.py``,
``_degree.py``, ``_data.py`` and ``_commit.py``.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Test
     - Memory
     - What it checks
   * - register_map
     - none
     - Reset value of every register, read-write fields, refused writes
       (read-only, strobe, range, ring fields while enabled), unmapped
       addresses with PSLVERR and zero data, the constant window.
   * - single_ntt
     - none
     - One NTT job of two limbs from doorbell to status: status word, HEAD,
       COMPLETIONS, IRQ_STATUS, ``ctx_irq_o`` and ``global_irq_o`` before and
       after write-one-to-clear.
   * - every_ring_degree
     - random
     - NTT then INTT at every N of the build with one limb, and with the
       largest limb count (Q + P) at N = 2^12.
   * - top_operands
     - random
     - Every coefficient q - 1 at the largest NTT-friendly moduli below 2^36,
       forward and inverse, at the smallest and the largest N.
   * - many_contexts
     - random
     - Four contexts on four slots with different N and limb counts stream
       three jobs each at once, more than there are job slots.
   * - ring_degree_switch
     - random
     - One context runs a job at the largest N and then one at N = 2^12,
       first by a rebind during the first job, then by a commit of an
       N = 2^12 set into the running job's slot.
   * - bad_descriptors
     - random
     - Causes OPCODE, FIELD, ALIGN and SLOT, and their precedence: status
       word, STATUS.FAULTED and FAULT_CAUSE, FAULT_ADDR, IRQ, HEAD, the
       descriptor behind the fault held until CLEAR_FAULT and then exact.
   * - reset_in_traffic
     - random
     - Reset with jobs of two contexts in flight and the memory responders
       reset with the block. An APB read started during reset completes
       after it. Registers are back at reset values and a new job is exact.
   * - mixed_set_refused
     - random
     - A long job holds a slot while software writes and commits a new set.
       Every shadow write of a further set is refused while the commit is
       pending. The holding job reports the old epoch, the commit completes
       within N/32 + 200 cycles of its end, the next job runs on exactly the
       committed set with the new epoch, and the shadow then holds the
       previous active set.
   * - short_job_behind_commit
     - fixed 200
     - The holding job's status B is held back 3000 cycles. The commit is
       visible on ``global_irq_o`` within N/32 + 200 cycles of the job's last
       data B and before that status B, and SLOT_COMMIT, EPOCH and the active
       N agree with the model meanwhile. A one-limb ADD of another context
       queued behind the commit runs under the new epoch, and a second commit
       written at once waits for that job only.
   * - kill_contexts
     - random
     - Kill of an idle context and of one with a running job and a queued
       one: status KILLED, a TAIL write during the kill refused, HEAD, TAIL
       and ENABLE zero, IRQ, then the next job of each context exact.
   * - stale_prefetch
     - random
     - In adaptive, degree-one and off modes, a job reads a buffer, the next
       job writes the buffer right after it, and a third job reads that one.
       The third job's result must come from the second job's output. The
       ring of four entries wraps around twice.
   * - status_write_error
     - random
     - SLVERR on the status write-back of a done job, which faults the
       context with cause STATUS and consumes the descriptor, and on the
       status write-back of a killed job, which still ends the kill. Each
       context's next job is exact.
   * - ntt_rate
     - fixed 200
     - Forward and inverse jobs timed from the doorbell write to the status
       write, printed as ``NTT_RATE_TOP`` lines. It fails only on a wrong
       result. ``test_ntt_rate_target`` asserts the 90% target.

``make test`` runs ntt_rate at N = 2^12 with two limbs. ``make ntt-rate``
runs it at the build's largest N with eight and with 48 limbs
(``AGT_NTT_RATE=1``, ``AGT_NTT_RATE_LIMBS``) and adds a forward job of six
limbs. The difference between the two forward jobs gives the rate per limb
without the job's fill and drain, printed as ``dir=fwd-per-limb``.

Element-wise, automorphism and conversion jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/ops_tests.py`` runs from ``test_top_<build>_ops_alu.py``,
``_auto.py``, ``_conv.py`` and ``_faults.py``. Each test is a plan of phases.
A phase binds contexts, submits jobs of several contexts at once, waits for
them with a watchdog, clears any fault so the job behind it runs, and then
checks each job's status against the intended outcome and the destination
against the independent check. The same plans also run on the model alone
(``test_plan_on_model``). Every plan uses the random memory profile.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - alu_every_degree
     - ADD, SUB, MUL and MAC at every N of the build, with one or two limbs,
       while a second context runs MUL jobs on the same slot.
   * - alu_wide_and_top
     - All four opcodes at the slot's Q + P limbs at N = 2^12. MUL with both
       sources the same polynomial of q - 1 (result 1), MAC with all three
       operands the same polynomial (result 0), ADD in place, SUB writing
       over ADDR0, MUL writing over ADDR1, and q - 1 squared at the largest N
       and the largest modulus.
   * - auto_coefficient, auto_evaluation
     - g = 1, 5, 25, 5^7, 5^(N/4 + 3) and 2N - 1 at N = 2^12, two of them at
       every other N, with one and two limbs on two contexts, and conjugation
       and 5^5 at the slot's Q + P limbs. The N = 2^12 results get the
       independent check.
   * - rescale_both_domains, modswitch_both_domains
     - Both domains at every N with two and three limbs, and at the slot's Q
       at N = 2^12 with the q - 1 coefficient, the evaluation-domain job in
       place. Results up to N = 2^13 get the independent check.
   * - bconv_shapes
     - Three source and destination ranges at every N with one and two
       source limbs, the build's Q source limbs (48 full, 24 small) into 8 at
       the largest N in slices of 16 with the q - 1 coefficient, and 48
       source limbs (44 in the small build) at N = 2^12, the last two with
       the independent check.
   * - ops_field_faults
     - FIELD for RESCALE of one limb, MODSWITCH above the slot's Q, ADD above
       Q + P, even g, g = 2N + 1 and FLAGS 2 on AUTOMORPHISM, overlapping
       BCONV ranges, and a sliced BCONV of 20 limbs whose destination meets
       its source or its table. ALIGN for a misaligned ADDR1 of ADD, RESCALE
       and BCONV, with FAULT_ADDR. Each fault is followed by an exact job
       after CLEAR_FAULT, while another context runs its own jobs.
   * - ops_data_errors
     - SLVERR on one block of each operand stream (NTT source, ADD ADDR0, MUL
       ADDR1, the MAC accumulator, the RESCALE table, the BCONV source and
       table, the AUTOMORPHISM source) and on a destination block of INTT,
       SUB, BCONV, MODSWITCH and AUTOMORPHISM. Each gives READ or WRITE with
       the block address in FAULT_ADDR while another context's jobs stay
       exact, and the same job then runs again exactly.

Faults at the end of a job
~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/fault_tests.py`` runs from ``test_top_<build>_faults.py`` on both
builds. The ECC tests use a testbench hook that counts the reads one
scratchpad read client makes for the armed context's job and flips two bits
of the bank 0 word of a chosen read in its handshake cycle. The hook can
also flip a single chosen bit, flip the bank 1 word of that read with the
same bits or with two bits, and hit a span of reads in a row from the chosen
one. The Interface rule tests use these options.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - late_ecc_store
     - An NTT job runs clean to count its store's scratchpad reads, then
       again with the last of them hit. It must end with ECC and FAULT_ADDR
       zero, ECC_UNCORRECTABLE must count one word, and the job then runs
       exactly, while another context runs ADD jobs.
   * - late_ecc_units
     - The same for the last read of the last task of agt_ntt (INTT), agt_alu
       (MUL), agt_bconv (BCONV) and agt_perm_auto (conjugation). agt_cmd_seq
       asserts that no job ends while its slot is busy.
   * - factor_bconv
     - BCONV with a conversion factor equal to its modulus, one at
       2^36 - 1, and one in the second group of five outputs. Each ends with
       FIELD and is followed by the same job with the right table, exact,
       beside another context's jobs.
   * - factor_keyswitch
     - KEYSWITCH (N = 2^12, Q = 6, K = 3, α = 2, l = 4) with a ModUp factor of
       digit 0 to the first special limb at its modulus, and one with a
       ModDown factor at q_0. Each ends with FIELD and is followed by an exact
       KEYSWITCH that passes the decryption check.
   * - prefetch_key_limbs
     - A KEYSWITCH with l = 4 below Q = 6 whose key limbs l to Q - 1 and
       unused digits answer SLVERR, adaptive and degree one. The job must end
       done and exact, and every read must lie inside one of its operands.
       The reads of those blocks are printed as ``PREFETCH_UNREAD_KEY``
       lines.
   * - checked_no_workspace
     - KEYSWITCH jobs that fail FIELD (l above Q, α above K), ALIGN and the
       overlap check, with the workspace filled beforehand. None may read or
       write any of its operands, the memory must match the model, and an
       exact KEYSWITCH follows.
   * - read_error_drain
     - Nine ADDs of one to three limbs whose second operand answers SLVERR
       on its first block, with PF_MODE 2, 15 to 33 cycles of read latency,
       interleaved beats, ARREADY high 61% of the time, and an NTT and a MUL
       of two other contexts alongside. Each must end with READ at that
       block, and every read burst of its operands must have its last beat
       before the status AW. The counts are printed as ``READ_ERROR_DRAIN``
       lines, and the last ADD of each size then runs again exactly.
   * - kill_drain
     - An ADD of three limbs with the same memory and neighbours, killed 0,
       300, 800, 1500 and 2500 cycles after its context shows BUSY. Every
       kill that meets the job must end it killed with every read burst of
       its operands answered before the status AW, as ``KILL_DRAIN`` lines
       show, and at least three kills must meet it.
   * - stop_bound_bconv
     - A BCONV of 19 source limbs into 8 at the largest N, killed as soon as
       agt_bconv holds both of its conversion groups, at 200-cycle latency.
       The cycles from the kill to the status write must stay within the
       Interface specification's stop bound (118,856 in the small build at
       N = 2^14, 166,088 in the full build at N = 2^16) and are printed as a
       ``STOP_BOUND`` line. The same job then runs exactly.

``dv/unit/strm/test_strm_evict.py`` fills a port's 32 read slots with landed,
unclaimed prefetches of one job, then starts a load of another job whose
first block misses on that port. Its stream reads the evicted slot as soon as
the slot is reported landed, and its rows must hold the new block. Only the
small build reproduces the race of review row D4 this way.

Doorbell faults and CLEAR_FAULT
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/ring_fault_tests.py`` runs from ``test_top_<build>_ring_faults.py``
on both builds, with the fixed profile at zero latency so each run repeats
cycle for cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - doorbell_past_ring
     - Rings of 2, 4 and 8 entries, enabled and idle at HEAD = TAIL = 0, take
       TAIL writes of 2^k + 1 to 2^k + 4, each followed by CLEAR_FAULT.
       STATUS must read 0x0D02, TAIL the TAIL in effect (0), and no request
       may follow the clear. A full ring of NTT jobs then runs exactly.
       PSLVERR of the refused doorbell is logged, not checked.
   * - doorbell_job_pending
     - A ring of 4 with one NTT job running and one pending takes TAIL = 6.
       The running job ends done, TAIL still reads 2, the pending job waits
       with no request for 2000 cycles, and it runs exactly after
       CLEAR_FAULT, as do two more jobs.
   * - clear_fault_status_b
     - A job failing FIELD, with an NTT job behind it, whose status B is held
       and released 40 cycles after the AW. A CTRL write of ENABLE |
       CLEAR_FAULT completes at each edge from 3 before to 5 after the
       fault's cycle, which the Interface specification puts two edges
       before the first edge that samples ``ctx_irq_o`` high. A first run
       cleared 200 cycles late gives the latencies the later writes are aimed
       with, and each offset is retried until it is reached.
   * - clear_fault_fetch_error
     - The same sweep against a descriptor fetch that is held and answered
       with SLVERR. The descriptor is fetched again once the fault is
       cleared.

In both sweeps a write that completes at or before the fault's cycle must
leave the context faulted (STATUS 0x0202 or 0x0A02, with the fault address)
and with no AXI request for 2000 cycles, and a second CLEAR_FAULT then lets
the next job run exactly. A write that completes after it must leave
STATUS at 0x0000 apart from BUSY, and the next job must run exactly without
another clear. A fault cause with FAULTED clear fails every offset.

Register timing
~~~~~~~~~~~~~~~

``dv/tests/timing_tests.py`` runs from ``test_top_<build>_timing.py`` on both
builds and checks the Interface specification's register timing table at the
ports. Each test places an APB read at every cycle around an event (a status
write's B, a FETCH error beat, a DOORBELL fault, the end of a kill) and
requires the old value before the table's figure and the new one from it on,
and the first edge that samples ``ctx_irq_o`` high at its figure. kill_timing
also requires the killed job's last request within 4 cycles of the CTRL.KILL
write, and first_completion_read places COMPLETIONS reads 0 and 1 cycles
after a context's first B.

AXI order at aborts
~~~~~~~~~~~~~~~~~~~

Every top-level test runs an AXI order monitor in ``dv/tests/agt_env.py``. It
samples the AR, AW, W and B handshakes of every port and fails a read whose
first ARVALID comes after the first AWVALID of a write overlapping its bytes
and before that write's B. On AR, AW and W it also fails a valid that falls
before its ready, and any payload field at the ports that changes while valid
waits (every address channel field from ``id`` to ``qos``, and ``data``,
``strb`` and ``last``). The error names the cycle, port, channel and fields.
``dv/tests/axi_order_tests.py`` runs from ``test_top_<build>_axi_order.py`` on
both builds.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - read_error_drain
     - PF_MODE 2, 12 rounds of an ADD of one to three limbs with SLVERR on
       every beat of ADDR1's first block, read latency 15 to 33 cycles with
       interleaved, out-of-order beats and ARREADY high 61% of the time, NTT
       and MUL jobs of two other contexts alongside. The job must end READ
       with FAULT_ADDR at ADDR1, every read of its operands must have its
       last beat before the status AW, and the other results must be exact.
   * - kill_reads_in_flight, kill_between_streams
     - Kills of ADD and NTT jobs with 3 to 9 reads outstanding, and at six
       points spread over a clean run's read span. Each must end killed with
       the same drain check, no read of the job first presented later than
       4 cycles after the CTRL.KILL write, and the job then runs exactly.
   * - kill_in_ar_stall
     - NTT and MAC jobs of four limbs with ARREADY low for 300 cycles and the
       kill completing 51 cycles into the stall. No read of the job may be
       presented after the stall apart from one already valid.
   * - keyswitch_port_stall
     - KEYSWITCH with l = Q = 6, α = 2, K = 2 and PF_MODE 2 at N = 2^12, with
       port 0's AR and W stalled 229 of every 635 cycles at four offsets and
       150 extra cycles of B delay on the other ports, checked by the
       monitor and by decryption.
   * - bconv_factor_field
     - Ten BCONV shapes of 2 to 6 and 17 source limbs into one to three
       outputs, every factor of one output at 2^36 - 1 or at p_j. The job
       must end FIELD with FAULT_ADDR zero and no design assertion, and the
       next job and the other context must be exact.

The monitor's own rules are checked by ``test_monitor_rule``, a plain pytest
that feeds it handshakes by hand, among them a withdrawn valid on each channel
and a change of each payload field.

Stop time and held writes
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/stop_tests.py`` runs from ``test_top_<build>_stop.py`` on both
builds. The kill tests use read and write latencies of 20 to 120 cycles with
interleaved beats and PF_MODE 2, and hold the B of the killed job's status
write 160 cycles after its AW, so that register reads can be placed around
it. The held-write tests answer every burst after 100 cycles and add 600
cycles to the B of the writes they hold.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - stop_kill_ntt_smallest, stop_kill_ntt_largest
     - An NTT of six limbs at N = 2^12, and at the build's largest N, beside
       an INTT of four limbs and an ADD of two limbs of two other contexts,
       with the INTT queued ahead of the victim in every other round. Five
       kills complete a few cycles after the victim's first read and after
       the AW of a quarter, half, three quarters and all of its destination
       blocks. No AR or AW
       of the job may be first valid more than 4 cycles after the edge that
       completes the CTRL.KILL write, every read and write of the job must be
       answered before its status AW, and the status AW must come within
       T_stop, with L_m taken as 136 cycles (for example 6088 cycles at
       N = 2^12 in the small build). The status word must say killed with
       cause KILL. Each kill reads one of STATUS, HEAD, TAIL, CTRL and
       IRQ_STATUS back to back around the status B against the register
       timing table, ``ctx_irq_o`` must first be sampled high 4 cycles after
       the B, and the other contexts' results must be exact.
   * - store_behind_pass_stream
     - The KEYSWITCH of l = Q = 4, α = K = 2 at N = 2^12 with the B of every
       workspace and destination write held, beside contexts on every other
       job slot that keep their rings filled with NTT, ADD and MUL jobs of two
       limbs. Stores of those jobs must land between two consecutive blocks of
       a workspace write run, the KEYSWITCH must read workspace blocks whose
       writes were held, the monitor must find no read ahead of its block's
       B, the status AW must follow the B of the job's last write, and the
       KEYSWITCH must match the model and decrypt.
   * - read_behind_held_write
     - BCONVs of 17 and 18 source limbs into one, four and three outputs at
       N = 2^12, which run in two slices, with every destination write held
       and an NTT context alongside. The second slice must read partial sums
       whose writes were held, no read may come ahead of its block's B, and
       the results must be exact.

Both held-write tests print how close the reads came to the B of their
block's write (``STOP_STORE_BEHIND_PASS`` and ``STOP_READ_BEHIND_WRITE``).
In ``make test`` on the small build the closest came about 1,450 cycles after
it, because the jobs wait for a whole write run before reading it back. The
AXI rule that a read waits for its own block's B is therefore checked there
without a read that would otherwise have passed the B.

Random faults and kills
~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/stress_tests.py`` mixes the cases above at random, where no
directed test places them. It runs from ``test_top_<build>_stress.py`` with
three seeds per build, and the cocotb tests ``stress_1`` to ``stress_40`` are
the same test at other seeds (``AGT_STRESS_ROUNDS`` sets the number of rounds,
4 on the small build and 6 on the full build by default). Four to six contexts
with rings of 4 or 8 entries share one slot at N = 2^12 and run NTT, INTT,
ADD, SUB, MUL and MAC jobs of one or two limbs, and one context also runs
BCONV. Every job has operands of its own, so each burst belongs to exactly one
job. A round fills the rings, an empty one up to its last entry, and then
takes 6 to 30 random steps: kills (mostly of a job that is reading or writing,
some into an ARREADY stall), TAIL writes past the ring, PF_MODE changes,
ARREADY, AWREADY or WREADY held low for 50 to 300 cycles, more jobs and
register reads. About a third of the jobs meet an error: SLVERR or DECERR on
one to three beats of one data block, on a destination block's B, on one or
two fetches of the descriptor, or on the status write. Memory latency, gaps on
every channel and out-of-order, interleaved read beats vary by seed.

Most failing status writes and fetches are held and released after 40 to 90
cycles, and a CLEAR_FAULT is aimed at an edge from 3 before to 5 after the
fault's cycle. The other faults get a clear 1 to 60 cycles after the status
data or the failing fetch reaches the memory. Some status writes draw a kill
while their B is awaited, and during a kill the test may write CLEAR_FAULT
or a TAIL past the ring.

Each status word must come from the ring entry at HEAD and carry the job's
own outcome, or killed for a job of a killed context. A kill that meets the
job's end may leave the job's own status word, so either is accepted unless
a data B of the job came after the kill, which shows that the job had not
ended, or the status AW came before the kill, which shows that it had. A done
job's destination must equal the model's result. The status AW must follow
the B of every write of the job, and for a job that did not complete also
the last beat of every read of its operands. After a kill no request of the
job may be presented more than 4 cycles after the CTRL.KILL write, a job
that had begun must write a status word, and HEAD, TAIL, CTRL, STATUS and
FAULT_ADDR must read zero once KILLING falls, unless a TAIL write past the
ring was accepted after that, which must fault the context with DOORBELL. A
TAIL write during the kill must never show in TAIL.

Every STATUS read fails on a fault cause with FAULTED clear, and every TAIL
read on a value other than the TAIL in effect. The test works out the fault
record that the Concurrency rules give for each CLEAR_FAULT from the
handshake cycles it sees, and compares it with STATUS and FAULT_ADDR. A clear
within a few cycles of a fault that shares its cycle with another context's
event stays undecided until the next STATUS read. No job may begin while its
context is known to be faulted. At the end of each round the faults are
cleared until every ring is empty, and HEAD, TAIL, CTRL, STATUS,
FAULT_ADDR, COMPLETIONS, IRQ_STATUS and ``ctx_irq_o`` of every context must
match. Each round has a watchdog of 400,000 cycles and each kill one of
100,000.

Key switching jobs
~~~~~~~~~~~~~~~~~~

``dv/tests/ksw_tests.py`` runs KEYSWITCH from ``test_top_<build>_ops_ksw.py``
against the model and the decryption check.

Every KEYSWITCH test that kills a job here and in the sections below holds the
kill to the request bound of the Interface specification (section Faults and
kill). The kill is taken at the edge that completes the CTRL.KILL write, and
the AXI order monitor logs every AR and AW of every port from its first valid
cycle. A request that meets one of the job's operands, each extended by the
16 blocks a prefetch may run past its end, fails the test when it is first
valid more than 4 cycles after that edge and before the job's status write
(or, where the test does not time the status write, before the check that
follows the job's end). A request already valid at the edge may wait for its
ready. Each kill prints a ``KSW_KILL_REQUESTS`` line with the number of the
job's requests logged from the kill write on and the first valid cycle of the
last one, counted from the edge, and appends it to
``build/top_<build>/ksw_kill_requests.txt``. ``test_kill_request_bound``, a
plain pytest in ``test_top_small_ops_ksw.py``, feeds the check hand-written
requests on both sides of the bound.

With this check, every KEYSWITCH kill test passed on commit 79a1f67: 24 of
the small build (19 in ``make test`` and 5 in ``make ksw-long``) and 17 of
the full build (all in ``make ksw-long``), 53 kill points in all, with no
late request. At 37 of the points no request of the job's operands was
logged from the kill write on, and at the other 16 the last one was first
valid between 4 cycles before and 1 cycle after the edge.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - ksw_digits
     - dnum 1 to 4 at N = 2^12 with l = Q on two contexts, behind and in
       front of a third context's jobs.
   * - ksw_levels
     - l below Q with a short last digit and one short digit (Q = 12, α = 4,
       l = 10, 11, 6 and 3), ADDR2 = ADDR0 and ADDR3 = ADDR0.
   * - ksw_sliced
     - α = K = 24 at the largest N of the build, so the special limbs convert
       in slices, while a context runs NTT jobs.
   * - ksw_sliced_long
     - N = 2^14, l = Q = α = K = 20, a digit and the special limbs in two
       slices each.
   * - ksw_sliced_late_inputs
     - The shape of ksw_sliced_long with every read of the second slice's
       source limbs answered 20,000 cycles late. DOUT of the second slice
       must wait for its whole DIN.
   * - ksw_field_faults
     - Every FIELD rule, ALIGN of each address, each forbidden overlap in
       both directions, touching ranges that pass, and the order of the
       checks. Its last job is a KEYSWITCH with l = 4 below Q = 6 that must
       complete.
   * - ksw_kill, ksw_key_error
     - A kill and an SLVERR on a key block in mid job while another context
       runs NTT, ADD and MUL jobs, which must stay exact. The kill must hold
       the request bound.
   * - ksw_own_key_error
     - An SLVERR on a block of key limb (0, 1, 0), which only the own-limb MAC
       of the second ModDown reads. The job must end with READ and the block
       in FAULT_ADDR, and then run exactly.
   * - ksw_work_write_error, ksw_ecc_error, ksw_bounds_error
     - An SLVERR on a workspace store, a double-bit error in a stored
       scratchpad word and an emptied partition, each injected twice on entry
       to a phase of agt_ksw (below), while another context keeps its ring
       filled with NTT, ADD and MUL jobs. The KEYSWITCH must end with WRITE
       (FAULT_ADDR the block), ECC or BOUNDS, everything outside the job's
       destinations and workspace must match the model, and the same
       KEYSWITCH must then run exactly. The other context's result blocks per
       cycle are printed against a clean run as ``KSW_MID_FAULT`` lines.
   * - ksw_late_accumulator
     - The first four blocks of every workspace limb answer 1,000 cycles
       late, so a pass that reads an accumulator back waits for it while the
       key reads land. At least one read must have been delayed.
   * - ksw_beside_ntt
     - Every other job slot gets a context that keeps its ring filled with
       NTT jobs. Their result blocks per cycle alone and beside the KEYSWITCH
       are printed as ``KSW_BESIDE_NTT`` lines, with agt_strm's slot limit
       assertions on.
   * - ksw_kill_alu_wait
     - A kill at the first read of a workspace block, with an ADD of another
       context submitted in the same cycle. The ADD's extra wait must stay
       within four agt_alu tasks at the largest N (8448 cycles), and the
       kill's status write must follow within the stop bound and its
       requests must hold the request bound.
   * - ksw_kill_transform
     - Kills in the inverse and in the forward transforms of digit 1. Each
       must end within the stop bound and hold the request bound.
   * - ksw_kill_ar_stall
     - Three kills with PF_MODE 2 while every port holds ARREADY low for 300
       cycles. The stall starts at the 6th, 18th and 40th accepted key read
       of the job, and the CTRL.KILL write completes 13, 141 and 291 cycles
       into it. A read of the job must wait on AR at the kill edge, or
       the point was not reached. That read must stay valid until its
       ARREADY (the order monitor's hold check), the job's other queued
       reads must never appear on AR, and every read of the job must have
       its last beat before the status AW. The status must say killed with
       cause KILL within the stop bound, with the stall added to the memory
       term. The job then runs again with the same stall and no kill, and
       must be exact. In that run a read of the job must be first valid
       within 8 cycles of the release, which shows that reads were queued
       at that point. Each point prints a ``KSW_KILL_AR_STALL`` line with
       the reads held at the kill edge and a ``KSW_KILL_AR_STALL_QUEUE``
       line with the reads that follow the release of the run without a
       kill.
   * - ksw_phase_overlap
     - N = 2^12, l = Q = 8, α = K = 4. The workspace writes whose B arrives
       after the phase probe shows DIN of digit 1, and after it shows the
       first MIN, must add up to at least two limbs each, so DIN and MIN
       start behind the last conversion of the DOUT before them.
   * - ksw_largest_dnum1, ksw_largest_dnum2
     - N = 2^16 and l = Q = 48 at dnum 1 (α = K = 48, 200-cycle latency) and
       dnum 2 (α = K = 24, random latency and stalls), both converted in
       slices. Each writes the cycle and wall time of every phase it enters
       to ``<name>_phases.txt`` in the build folder.

ksw_late_accumulator, ksw_beside_ntt, ksw_kill_alu_wait, ksw_kill_transform
and ksw_kill_ar_stall run the shape of ksw_kill (N = 2^12, l = Q = 4,
α = K = 2) at a fixed 200-cycle latency and time each event from the AXI
requests the memory accepts. The mid-job faults, at the same shape, are timed by the
testbench probe ``ksw_phase`` of agt_ksw's phase register, at these points.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Fault
     - First point
     - Second point
   * - Workspace store error
     - first DOUT, on the accumulator limb of component 1 for the last
       special limb
     - DOUT of the last digit, on the accumulator limb of component 0 for
       limb 0, which that DOUT writes first
   * - Double-bit error
     - first DOUT, the next word the job stores in bank 0
     - MOUT of component 1, likewise
   * - Bounds
     - first DOUT
     - MOUT of component 0

Both largest shapes passed on an earlier RTL (commit 14da128), exact against
the model and decrypted within the noise bound, in 3,071,101 cycles (dnum 1)
and 3,064,861 cycles (dnum 2), each about 72 and 99 minutes of simulation on
two threads. A dnum 1 run on the present RTL was stopped after 416,090 of
about 3 million cycles, so neither shape has run to its end on the present
RTL.

We expect WRITE for the workspace store because the design stores every
accumulator limb it updates through a pass write stream. The specification
lets a job keep accumulators elsewhere, so a design that never stores those
blocks would fail this test without breaking the specification.

Strikes in a KEYSWITCH
~~~~~~~~~~~~~~~~~~~~~~

These tests kill a KEYSWITCH or answer SLVERR to one of its reads at a chosen
point, found from the AXI addresses of a clean run, which must itself end
done, exact and decrypted. They look only at the ports, so they hold for any
schedule that keeps the specification. Each runs at a fixed 200-cycle latency
beside another context's NTT, ADD and MUL jobs. Where the clean run has no
point where the test aims, the strike falls back to the first point of the
kind named and the test prints ``aimed=0`` or ``overlap=0``.

After the strike each test checks the following:

* status KILLED, or FAULT with cause READ and the failed block in FAULT_ADDR;
* the status write within the stop bound, which is the Interface
  specification's KEYSWITCH row at the job's N plus 200 cycles of latency and
  512 (and the 3,000 cycles of the hold in the held tests), counted from the
  kill write or the first erroneous beat;
* no read or write of the job's operands outstanding at the status write or
  issued after it, and for a kill the request bound (section Key switching
  jobs);
* the registers of the context and slot, and the whole memory against the
  model outside the job's destinations and workspace and the other contexts'
  work in flight;
* a BCONV of the largest partition on a third context, then the same
  KEYSWITCH on a new source, exact and decrypted.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Shape and strike point
   * - ksw_overlap_kill, ksw_overlap_key_error
     - N = 2^12, Q = l = 6, K = 3, α = 2. A source read of digit 2 at least 16
       blocks into the digit (past the prefetch reach) while digit 1 still
       reads keys. ``AGT_KSW_LONG=1`` adds digit 1 beside digit 0.
   * - ksw_in_place_moddown
     - ADDR2 or ADDR3 equal to ADDR0 at dnum 1 to 4, l = Q and l below Q, on a
       workspace of random words. Then ADDR2 = ADDR3 = ADDR0, which faults
       FIELD and writes nothing, and a destination one limb past the source.
   * - ksw_two_at_once
     - Two KEYSWITCH jobs of different contexts and slots together (dnum 3
       with dnum 4, dnum 2 with dnum 2), each exact and decrypted, whose
       operand requests must overlap in time.
   * - ksw_strike_slice_kill, ksw_strike_slice_key_error
     - The build's largest N, Q = K = α = l = 20 in two input slices of 10.
       The middle one of the first reads of the second slice's source blocks
       that came while a key or workspace access of the job was outstanding.
   * - ksw_strike_in_place_kill
     - N = 2^12, Q = l = 6, K = 3, α = 2 with ADDR2 = ADDR0. The middle one of
       the writes of ADDR2 issued once at least one destination limb had every
       block written and before the last one had.
   * - ksw_strike_beside_kill, ksw_strike_beside_key_error
     - The point of ksw_overlap_kill while context 2's KEYSWITCH (N = 2^12,
       Q = l = 8, K = 2, α = 2) runs on another job slot, which must still be
       in flight at the strike and end done, exact and decrypted.
   * - ksw_strike_held_kill, ksw_strike_held_key_error
     - The build's largest N, Q = l = α = 2 and K = 20. Every write of the last
       digit to the special limbs of the first ModDown's accumulator gets
       3,000 cycles of extra B latency, and the strike lands at the last of
       them while an earlier one still waits for its B response.
   * - ksw_strike_dnum4_kill, ksw_strike_dnum4_key_error
     - N = 2^12, Q = l = 8, K = 2, α = 2, digit 3's source beside digit 2's
       key reads.
   * - ksw_strike_levels_kill, ksw_strike_levels_key_error
     - N = 2^12, Q = 6, l = 5, K = 3, α = 2, digit 2 (one limb) beside digit
       1's key reads.
   * - ksw_strike_last_pass_kill, ksw_strike_last_pass_key_error
     - N = 2^12, Q = l = 6, K = 3, α = 2. The middle first read of one of
       digit 1's last four key limbs (found by their last read) that comes
       after digit 2's first source load past the prefetch reach and before
       digit 2's first key read. The SLVERR fails that key block.
   * - ksw_strike_in_place_moddown_kill, ksw_strike_in_place_moddown_key_error,
       ksw_strike_in_place_key_error
     - The same shape with ADDR2 = ADDR0, at the last passes of the first
       ModDown beside the second ModDown's loads of its special limbs, and
       an SLVERR at the point of ksw_strike_in_place_kill.
   * - ksw_strike_dnum1_beside_dnum4_kill, ksw_strike_dnum1_beside_dnum4_key_error
     - Q = 4, l = 3, α = K = 4 beside context 2's Q = 8, l = 7, α = K = 2,
       struck at the first ModDown's last passes while the other job is in
       flight.
   * - ksw_strike_dnum4_beside_dnum1_kill, ksw_strike_dnum4_beside_dnum1_key_error
     - The dnum 4 job of the row above struck at digit 0's last passes beside
       digit 1's source loads, with the dnum 1 job in flight.
   * - ksw_in_place_late_keys
     - Two in-place jobs at once, (Q, l, K, α) = (6, 6, 3, 2) and (4, 4, 4,
       4) at N = 2^12, with the first 4 blocks of every key limb of
       component 1 answered 3,000 cycles late. Both exact and decrypted.
   * - ksw_moddown_kill, ksw_moddown_read_errors,
       ksw_moddown_single_digit
     - N = 2^12, Q = l = 6, K = 3, α = 2, and for the last one Q = K = α = l =
       4 with ADDR2 = ADDR0. A kill while the last digit's key reads still go
       after the first ModDown starts, and an SLVERR on the first read of a
       source block and of a key block after that point.
   * - ksw_rules_kill_moddown, ksw_rules_kill_in_place
     - Kills at ModDown's first source read and first own-digit key read,
       with and without ADDR3 = ADDR0, and a kill in the first cycle of DOUT
       of digit 1.
   * - ksw_rules_source_error, ksw_rules_own_key_error,
       ksw_rules_finish_write_error
     - SLVERR on a source read of the second component's own-limb pass, on an
       own-digit key limb that only ModDown reads, and on a destination write
       of a MULC finishing pass.
   * - ksw_rules_late_write_error
     - SLVERR on digit 0's last accumulator write, answered while digit 1's
       DOUT waits for it. The job must end with WRITE and the block.
   * - ksw_rules_group_kill
     - Kills while the third conversion group of digit 0's DOUT is partly
       issued (review row D8).
   * - ksw_step_min_kill, ksw_step_mout_kill, ksw_step_kill_twice
     - A kill in the first cycle of MIN beside the held transforms of the
       last digit's DOUT, one in the first cycle of MOUT beside older
       threads, and both in one run.
   * - uc3_kill, uc3_key_error
     - Use case 3 (section Use case acceptance).

The overlap tests run from ``test_top_<build>_ksw_overlap.py``, the strike
tests from ``_ksw_strike.py``, the ModDown tests from ``_ksw_sched.py``, the
rules tests from ``test_top_small_ksw_rules_review.py`` and the step tests
from ``test_top_small_ksw_step_review.py``. ``test_plan_on_model`` runs each
shape on the model alone with the decryption check.

KEYSWITCH shapes and placements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/ksw_sched_tests.py``, ``ksw_review_tests.py``,
``ksw_rules_review_tests.py`` and ``ksw_step_review_tests.py`` check the shapes
and operand placements where a change of the schedule is most likely to
break, on workspaces of random values, every result against the model and
the decryption check.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it runs
   * - ksw_single_digit
     - One digit (ceil(l/α) = 1) at dnum 1 to 4 and N = 2^12 and 2^13, with
       l = Q, l = α and l below α, α = K = 1, ADDR2 or ADDR3 equal to ADDR0,
       and the source read from key polynomial (0, 0). Two contexts at a time
       beside a third.
   * - ksw_sliced_single
     - One digit above the slicing limit at the build's largest N (Q = K =
       α = 20, l = 3) with ADDR3 = ADDR0.
   * - ksw_sched_in_place
     - ADDR2 or ADDR3 equal to ADDR0 at one to four digits, the partial
       overlaps the specification allows, each of which must end done, and
       the overlaps it forbids, each of which faults FIELD with FAULT_ADDR
       zero and writes nothing.
   * - ksw_sched_two_at_once
     - Two KEYSWITCH jobs at once, one in place, under random latency of 1 to
       200 cycles with 30% stalls and then 50 to 400 cycles with 50% stalls.
   * - ksw_random_shapes
     - Two phases of two random shapes (dnum 1 to 4, α 1 to 4, K from α to 5,
       any l, N = 2^12 or 2^13, a destination at the source in half of them),
       each phase under a drawn memory profile. ``AGT_KSW_SEED`` sets the
       draw (7301 by default).
   * - ksw_review_digits_alone
     - dnum 1 to 4, one job at a time beside another context's jobs.
   * - ksw_review_edge_shapes
     - α = K = 1 with four one-limb digits, l = 1, l = 7 of Q = 8 in place of
       ADDR3, α = 4 above l = Q = 3 in place of ADDR2, and Q = 5 with α = 2.
   * - ksw_review_table_limbs
     - A table of three limbs at l = Q = K = 16 with dnum 4.
   * - ksw_review_ring_release
     - Ring buffers reused within output phases of 10 to 12 threads while one
       block of every key limb of component 1 and of every workspace limb
       answers 3,000 cycles late.
   * - ksw_review_accumulator_error
     - SLVERR on the accumulator stream of a MAC pass, with an ADD of another
       context queued. READ with the block's address, and the ADD within four
       agt_alu tasks at the largest N beyond its time alone.
   * - ksw_review_stalled_kill
     - A kill while a MAC pass stalls at the head of agt_alu on an
       accumulator block answered 20,000 cycles late, with the same bound on
       a queued ADD. The kill must hold the request bound (section Key
       switching jobs).
   * - ksw_review_beside_loads
     - The same KEYSWITCH twice beside another job slot that keeps loading
       two operands for ADD and MUL jobs, with agt_strm's slot limit
       assertions on.
   * - ksw_rules_single_digit, ksw_rules_digits, ksw_rules_sliced
     - One digit, dnum 2 and 4 with l below Q, and a sliced digit, in place
       and two at once, with the B of every workspace write held, so a read
       of an accumulator limb before its write has ended is reported.
   * - ksw_step_late_write, ksw_step_late_older
     - One accumulator limb's B responses held, so the phase that reads it
       back must wait for every pass of the DOUT that wrote it, or for the
       older threads of the phase before.

KEYSWITCH dependency rules
~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/ksw`` checks the tasks and streams that agt_cmd issues for a
KEYSWITCH against ``ksw_rules.py``, which knows the job's shape and operand
addresses and nothing of the schedule:

* a task reads a scratchpad buffer only after the last task that wrote it has
  completed, and only if the job wrote it;
* a task writes a buffer only after every task that read it since its last
  write has completed, and after that write has completed;
* a read of a memory range starts only after every write of the range has
  sent its end record, and a workspace limb is never read before the job has
  written it;
* a write of a memory range starts only after every read of it has ended,
  except a read and a write stream taken by the same pass, and no source
  block is read after a destination write over it;
* a pass takes only open streams of one pass's ids, never a stream that
  another pass took or that was discarded, and at most two passes are open;
* nothing is issued or opened after a kill or fault, except a task or opening
  already offered, and at the job end nothing is outstanding or open;
* every key limb of every used digit is read exactly once and no other,
  every destination limb is written exactly once, every table limb is loaded
  once, every source limb is read, and the conversion inputs of every output
  are covered once per digit and twice in ModDown, however they are sliced;
* a digit's source loads meet an open key stream of an earlier digit at
  least once, so the bench has had two digits in flight.

``test_ksw_rules.py`` replays a legal trace of eight shapes through the rules
and ten traces that each break one rule. ``test_ksw_unit.py`` builds agt_cmd
with its stream ports on ``tb_ksw.sv`` and runs the models of
``dv/unit/cmd/cmd_env.py`` around it. Units are ready on a random share of
cycles and complete in their own order after random latencies, a read
stream's first vector comes up to 1,500 cycles after its opening (3,000 in
ksw_two_slots), and a write stream's end record up to 400 cycles (2,000)
after its pass. The tests are ksw_shapes (dnum 1 to 4, l below Q, one-limb
digits, in place), ksw_two_slots, ksw_sliced at the largest N, ksw_kills at
random points, each followed by the same job, and ksw_late_transforms, whose
transform unit takes a task only while one runs, so the last group's forward
transforms must yield to the next phase's inverse transforms (rule 2).
ksw_late_group_order checks on four shapes, with a transform unit that backs
up, that every forward transform of an output phase's last group is taken
after the last inverse transform of the input phase that follows, special
limbs before MIN excepted. ksw_kill_held_group kills a job three times while
an input phase has more threads started than its four slots and an older
group holds its transforms. ksw_edges runs dnum 1 and 4, l below Q, in place
and two contexts at once with units ready half the time and stream ends up
to 2,500 cycles late, ksw_sliced_in_place a sliced in-place job at the
largest N, and ksw_spread checks the even spread of rule 6 in digit 1 and is
an expected failure, because the RTL does not spread. The rules also check
that each conversion input is the right scaled limb, that each key pass
pairs with its conversion, the order of rule 7 and the pass caps of rule 4.
``test_ksw_rules_review.py`` runs the ModDown forms on two contexts at once
with late streams and B responses (ksw_review_two_forms), kills in ModDown
of one-digit and dnum 4 jobs (ksw_review_late_kills), and a digit and the
special limbs in slices (ksw_review_sliced_digits) on the same bench. ``test_ksw_plan`` drives
agt_ksw alone through ``tb_ksw_plan.sv`` for ten shapes. It checks the order
of the phases, that every limb of a phase starts one thread over the phase's
slices, that the last digit's DOUT takes the special limbs first, and
``step_ok_o`` in every cycle against the step rules of the Key switching
document, with one cycle in four showing random levels. ``make test`` runs
ksw_shapes, ksw_kills, ksw_late_transforms, ksw_edges, ksw_late_group_order,
ksw_kill_held_group, ksw_review_two_forms,
ksw_review_late_kills and test_ksw_plan on the small build, and ``make
unit-long`` the rest.

Use case acceptance
~~~~~~~~~~~~~~~~~~~

``dv/tests/usecase_tests.py`` runs from ``test_top_<build>_usecases.py`` at
N = 2^12 with Q = l = 8, α = K = 3 (dnum 3) and 200-cycle latency. The test
encrypts its own messages under a ternary secret s that it generates, as
software would: c0 = -a·s + Δ·m + e with a uniform, e at most 4 in magnitude,
Δ = 2^30 and message coefficients in [-8, 8]. The switching keys are built
with ``agt_model.keys.make_key`` from s^2 (relinearization) or s(X^g)
(rotation) to s. Each result is decrypted by big-integer CRT. Its phase
c0 + c1·s must be within the key-switch noise bound of the exact phase, and
the phase divided by the scale and rounded must be the expected message. For
rotations, the decoded message's values at the roots ζ^(5^j) must be the
message's values rotated by k, or conjugated.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - uc1_relinearize
     - MUL, MUL, MAC and MUL form the tensor product (d0, d1, d2) of two
       ciphertexts, KEYSWITCH takes d2 under the relinearization key, and two
       ADD jobs add the result into (d0, d1). The result must decrypt to Δ^2
       times the negacyclic product of the messages.
   * - uc1_rotate
     - For g = 5^k with k = 1, 2, 7, -1 and -3, and g = 2N - 1, AUTOMORPHISM
       (EVAL) of c0 and c1, KEYSWITCH of the rotated c1 under the Galois key
       of g, and ADD of the rotated c0 and the first KEYSWITCH output. The
       result must decrypt to m(X^g).
   * - uc3_key_error, uc3_kill
     - An SLVERR on a key block, then on the middle one of the key blocks
       that the clean run read, or kills at the same points, 200 cycles after
       entry to the first DOUT and at the read that takes the job's key reads
       past half of the clean run's, while another context keeps its ring
       filled with NTT, ADD and MUL jobs. At the job's status write no read or
       write of its operands may be outstanding, none may be issued until the
       same KEYSWITCH is submitted again, and no read of the context's ring
       until software enables it again. A killed job must hold the request
       bound (section Key switching jobs), and its status write must come
       within twice the stop bound taken at 1,000 cycles of memory latency. A BCONV of 19 limbs at the largest N (7168 of the
       7296 rows) then runs on a third context, the host writes a new source,
       and the KEYSWITCH must run exactly.

Each use case 1 sequence prints a ``UC1_UTILIZATION`` line with its cycles
from the doorbell to the last status write and its multiplier utilization.
Useful products are those of ``dv/model/ksw_budget.py`` for the KEYSWITCH and
l·N for every MUL and MAC. The figure is reported, not checked, because the
target is stated for N = 2^16 only. The ports show no difference between a
prefetch and a demand read, so the containment tests check that no read at
all of the job's operands follows its status write.

Use case 1 in every job slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make uc1-rate`` (``dv/tests/uc1_rate_tests.py``, outside CI) runs use case
1 with every job slot busy, each job slot with a context of its own. Every
context runs a relinearization and its share of the rotations by k = 1, -3
and 7 and the conjugation, first alone one after the other and then all at
once on fresh ciphertexts. Every job is compared with the model and every
result decrypted, and the test writes its ``UC1_RATE`` lines to
``build/reports/uc1_rate.txt`` only after the registers and the whole memory
have matched the model at the end. The testbench also counts, per unit and
job slot, the cycles in which a task waits for its unit and those in which
the unit holds a task, and the cycles in which a stream opening waits in
agt_cmd_open or is refused for lack of landing slots.

Tenants
~~~~~~~

The tenant tests (``dv/tests/tenant_tests.py``) are described in the Tenants
under load document. reconfig_under_load, large_job_waiting,
pending_head_of_line, fault_containment, kill_at_commit and job_overlap run
in their long form, with the throughput targets, in ``make tenants``.
``make test`` runs the short forms of the small build and the full build's
fault_containment. large_job_waiting runs only in ``make tenants``.

Interface rules
~~~~~~~~~~~~~~~

``dv/tests/rules_tests.py`` runs from ``test_top_<build>_rules.py``. It checks
the rules of the Interface specification that no other test reaches at the
ports. The small build runs every test in ``make test``. The full build runs
apb_rules, ring_rules, event_order, fetch_order, failed_check_holds_slot and
the seven ECC tests there, and the others in ``make rules-long``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - apb_rules
     - APB accesses driven by hand. Every access must take at least two wait
       states. Reads with every PPROT and with PSTRB 0, 0x5 and 0xF, writes
       with every PPROT, writes with partial strobes (refused), unaligned
       addresses (read zero with PSLVERR, writes refused), range checks with
       reserved bits set, constants written with all 64 bits set (kept at
       36 or 38 bits), WIN_DATA_LO staging only, the PLAIN_T halves, a COMMIT
       write without bit 0, and COMMIT_DONE and GLOBAL_IRQ_STATUS cleared bit
       by bit. Then four resets, each with a write set up at the second to the
       fifth edge after ``rst_ni`` rises, the first of them inside the
       synchronizer window.
   * - ring_rules
     - A ring of eight entries that is disabled, then runs two rounds of six
       NTT jobs and wraps. Descriptor fetches must be 64 bytes, in order, one
       at a time (the next AR after the last R beat of the previous one), and
       the fetch of job n + 3 must come after the last data B of job n. Job
       n + 1 must not read its source before the status AW of job n, and every
       job gets exactly one status write. ENABLE is cleared while a job runs.
       That job ends done, RING_BASE_LO and RING_LOG2 writes meanwhile are
       refused, and the jobs behind it read nothing for 2000 cycles. TAIL
       writes of HEAD + 9 and HEAD - 1 fault DOORBELL without PSLVERR. The
       descriptor behind a FIELD fault must be fetched again after
       CLEAR_FAULT, and a kill must leave IRQ_STATUS.DONE and FAULT set.
   * - check_rules
     - Jobs that fail OPCODE, SLOT, FIELD (every opcode but KEYSWITCH,
       reserved FLAGS bits, BCONV ranges and overlaps) and ALIGN, each alone.
       Each may make no request but its descriptor fetch and status write.
       Then NTT, INTT in place, ADD, MAC, AUTOMORPHISM, RESCALE, MODSWITCH and
       BCONV on two contexts, with unaligned values and values at or above
       2^48 in the addresses they do not use, and random values in every
       ignored table value, in PF_MODE 2 and 1. Every job must end exact,
       every read must lie inside an operand that the job reads or a ring,
       and every write inside its destination or a ring.
   * - intt_n_inv
     - Slots at N = 2^12 and 2^13 with N_INV 0 and 2^36 - 1. NTT, INTT, and
       both in place. INTT of the NTT must give back the source.
   * - commit_rules
     - The first commit of a slot at the build's largest N, and a later
       commit with no holding job from 2^12 back to the largest N, must each
       show on ``global_irq_o`` within N/32 + 200 cycles of the COMMIT
       write's PREADY, with N the smaller ring degree. While a commit waits
       for a job, WIN_INDEX writes and every read pass and the shadow writes
       are refused. The refused WIN_DATA_LO stages nothing.
   * - same_cycle_writes
     - A status B held and released at a known cycle, met by one write at
       each of ten consecutive edges around it. A write of one to
       IRQ_STATUS.DONE or KILLED must never lose the event (the bit reads set
       afterwards, or ``ctx_irq_o`` was high in between), and the offsets
       must include both outcomes. A CTRL write of ENABLE must leave ENABLE
       clear exactly at the offsets where KILLED stays set, since the Register
       timing table gives both the same figure. The outcomes are printed as
       ``SAME_CYCLE`` lines.
   * - bconv_sliced_destination
     - A BCONV of 20 source limbs into a destination filled with random
       values must be exact, and one whose second destination block answers
       SLVERR on the read-back must end READ with that block in FAULT_ADDR.
   * - bconv_record_zero
     - BCONV tables with a record 0 value at its modulus and at 2^36 - 1.
       The jobs must end done and the next one exact, with every assertion
       of the design on.
   * - ksw_unchecked_records
     - KEYSWITCH tables with one value at or above its modulus in the
       unchecked records (D̂_t^-1, (P/p_k)^-1, P^-1 and q_i - 1). Each job must
       end done and the next one pass the decryption check.
   * - event_order
     - A job's status B and another context's failing descriptor fetch,
       held and released at distances from 2 before to 2 after. The Register
       timing table puts every FETCH figure one cycle after the status B
       figure, so the two events are recorded in one cycle when the error
       beat comes one edge before the B. The FETCH fault is recorded first.
       Its first edge sampling ``ctx_irq_o`` high must stay 4 after the beat,
       and the job end's must be 3 after its B, or 4 when the two are
       recorded together. The figures are printed as ``EVENT_ORDER`` lines.
   * - fetch_order
     - The memory holds one context's descriptor fetch, answers a later fetch
       of another context with SLVERR at once, and answers the held fetch 80
       cycles later with OKAY or SLVERR. Reads of the later context's STATUS
       up to the held fetch's R beat must not see FAULTED, its ``ctx_irq_o``
       must not rise before that beat, and when both fail the earlier
       context's line must rise first, since one context event is recorded
       per cycle. In the full build one pair of rings sits on ports 0 and 1.
       Each context then clears its fault and runs its job. The test fails if
       no later fetch was issued while an earlier one was held. The figures
       are printed as ``FETCH_ORDER`` lines.
   * - failed_check_holds_slot
     - A descriptor fetch held and released at a known cycle, and one raw
       read of REFCOUNT or STATUS at each of 24 consecutive edges from just
       before the R beat, for an NTT job that fails FIELD and for one that
       passes. REFCOUNT must read 1 at the first edge at which BUSY reads 1,
       for both jobs. It must never read more than 1, nor 1 before the R beat
       or after the status AW. The reads are printed as ``SLOT_HOLD`` lines.
   * - ecc_corrected
     - The late ECC jobs of each scratchpad read client, each run clean to
       count its client's reads, then with one bit of the bank 0 word flipped
       on the first, a middle and the last read of the store and the last
       read of agt_ntt, agt_alu, agt_bconv and agt_perm_auto, each at another
       bit of the 153-bit word. Every job must end done and exact, with
       ECC_CORRECTED one higher each time, GLOBAL_IRQ_STATUS.ECC_CORRECTED
       and ``global_irq_o`` set, ECC_UNCORRECTABLE zero and no fault
       recorded. A write then clears the count. A kill of a job in mid-run
       follows, and the count of scratchpad reads made for a job slot with no
       job in flight is printed.
   * - ecc_corrected_pair
     - One bit flipped in the bank 0 and bank 1 words of a middle read of the
       store. The job must end done and exact, with ECC_CORRECTED at 2.
   * - ecc_uncorrectable_pair
     - Two bits flipped in the bank 0 and bank 1 words of a middle read of
       the store. The job must end with ECC, with ECC_UNCORRECTABLE at 2.
   * - ecc_clear_meets_pair
     - Both words of a middle read of the store flipped, with the memory at
       fixed latency and no other context running, and one clearing write
       per run placed around the event. The event's edge is taken as one
       before the first edge that samples ``global_irq_o`` high, with the
       status bit cleared before the run. A write whose PREADY-raising edge
       is at or before that edge must leave the count at 2 (or the bit set),
       and a later one must leave 0 (or the bit clear). There are three
       sweeps, each of a calibration run and six offsets: ECC_UNCORRECTABLE
       with two bits flipped per word, ECC_CORRECTED with one, and a write of
       one to GLOBAL_IRQ_STATUS.ECC_UNCORRECTABLE.
       Offsets are measured from the edges seen, and 0 and 1 must be reached
       in every sweep. The runs at 0 and 1 start with a count of 2 or more,
       so a lost clear would show. The outcomes are printed as ``ECC_MEET``
       lines.
   * - ecc_mixed_vector
     - One bit flipped in the bank 0 word and two bits in the bank 1 word of
       one read of the store, twice. The job must end with ECC each time, and
       ECC_CORRECTED and ECC_UNCORRECTABLE must each count one word per run,
       with both GLOBAL_IRQ_STATUS bits set.
   * - ecc_read_run
     - Spans of reads of the store that the clean run made in consecutive
       cycles: four reads with one bit flipped in both words (ECC_CORRECTED
       8, the job done and exact), three with two bits (ECC, two counts per
       read hit) and two with a corrected and an uncorrectable word each.
       The counts add to those of the earlier runs. At least two hit reads
       must fall in adjacent cycles, and the cycles are printed as
       ``ECC_RUN`` lines.
   * - ecc_after_kill
     - An INTT job killed once a third of its agt_ntt reads are done, with
       two bits flipped in both words of the second agt_ntt read after the
       kill's PREADY. The status must say killed, ECC_UNCORRECTABLE must
       count 2 and set its status bit, the context must end the kill with no
       fault recorded, and the next job must be exact. The test fails if
       agt_ntt makes no such read. The count of scratchpad reads made for a
       job slot with no job in flight is printed.

Interface rules and their tests
-------------------------------

Every rule of the Interface specification that can be seen at the ports or
the registers is listed below with the tests that check it. Where a rule is
checked on every access or transfer of every top-level test, the table names
the checker in ``dv/tests/agt_env.py``: the AXI responders, the order
monitor, the reset monitor, the status and register comparison, or the
memory comparison at the end of each test. Unit benches are
named by unit and test. A rule stated only for software, or one whose outcome
the specification leaves free, has nothing to check and is left out.

.. list-table::
   :header-rows: 1
   :widths: 42 18 40

   * - Rule
     - Section
     - Tests
   * - No AXI valid and no PREADY until the release has passed the
       synchronizer
     - Reset
     - reset monitor, reset_in_traffic, apb_rules
   * - An APB transfer started in reset completes after it
     - Reset
     - reset_in_traffic, apb_rules, agt_csr access_through_reset
   * - An access in the first cycles after a reset
     - Reset
     - apb_rules, agt_cmd reset_mid_traffic, agt_strm reset_in_traffic
   * - Control registers return to their reset values
     - Reset
     - register_map, reset_in_traffic
   * - Scratchpad contents are never read before they are written
     - Reset
     - every top-level test, from random initial state
   * - Data bursts of 16 beats of 64 bytes at 1 KiB aligned addresses
     - AXI behaviour
     - AXI responders
   * - Port selected by address bits [11:10] in the full build
     - AXI behaviour
     - AXI responders
   * - Descriptor fetches of one beat, status writes of one beat with bytes
       56 to 63 enabled
     - AXI behaviour
     - ring_rules, AXI responders, agt_strm descriptor_fetch_and_status
   * - lock, cache, prot and qos zero
     - AXI behaviour
     - AXI responders
   * - No two outstanding reads with one ID on a port, write data in AW
       order, at most 32 read and 32 write bursts per port
     - AXI behaviour
     - AXI responders, memory comparison
   * - A job ends after the B of its last write, and later jobs see its
       results
     - AXI behaviour
     - ring_rules, stale_prefetch, stress_1 to stress_3
   * - No read of a block while the block's own write waits for its B
     - AXI behaviour
     - order monitor, AXI responders, the agt_strm bench's read order check,
       agt_strm read_waits_for_write_response, read_on_bus_before_write and
       read_waits_for_two_writes
   * - Data prefetched before a write is never delivered after it
     - AXI behaviour
     - stale_prefetch, agt_strm write_drops_prefetch
   * - Descriptor fetches and status writes never use prefetched data
     - AXI behaviour
     - ring_rules and stale_prefetch, whose rings wrap over rewritten
       entries
   * - A prefetch stays inside the operand whose miss started it
     - AXI behaviour
     - check_rules, prefetch_key_limbs
   * - An error on a prefetch faults no job unless a demand read claims it
     - AXI behaviour
     - prefetch_key_limbs, agt_strm read_and_write_errors
   * - SLVERR and DECERR on reads and writes
     - AXI behaviour
     - ops_data_errors, read_error_drain, stress_1 to stress_3
   * - Packed 36-bit limbs, evaluation domain in bit-reversed order
     - Memory formats
     - every data test, model tests test_pack_layout and
       test_ntt_matches_galois
   * - Ring of 2^k entries at base + 64e, entry i mod 2^k
     - Descriptor ring
     - ring_rules, stale_prefetch, doorbell_past_ring
   * - Descriptors fetched in order, at most two ahead, one fetch at a time
     - Descriptor ring
     - ring_rules
   * - One job of a context at a time
     - Descriptor ring
     - ring_rules
   * - Jobs of different contexts run at once, up to the job slots
     - Descriptor ring
     - many_contexts, job_overlap, uc1_rate
   * - ENABLE clear stops fetch and dispatch, a running job ends
     - Descriptor ring
     - ring_rules
   * - TAIL past the ring faults DOORBELL, keeps TAIL, no PSLVERR
     - Descriptor ring
     - ring_rules, doorbell_past_ring, doorbell_job_pending
   * - Descriptor fields, reserved FLAGS bits give FIELD
     - Descriptor layout
     - bad_descriptors, ops_field_faults, check_rules
   * - Status word (code, cause, epoch, bits 63:32 zero), written once per
       consumed descriptor
     - Descriptor layout
     - status comparison, ring_rules
   * - Causes OPCODE and SLOT
     - Descriptor layout
     - bad_descriptors, check_rules
   * - Causes FIELD and ALIGN with their address sets
     - Job checks
     - bad_descriptors, ops_field_faults, ksw_field_faults,
       checked_no_workspace, check_rules, agt_cmd opcode_checks
   * - Cause READ
     - Descriptor layout
     - ops_data_errors, read_error_drain, ksw_key_error,
       bconv_sliced_destination
   * - Cause WRITE
     - Descriptor layout
     - ops_data_errors, ksw_work_write_error
   * - Cause ECC, however late in the job
     - Faults and kill
     - late_ecc_store, late_ecc_units, fault_containment,
       ecc_uncorrectable_pair
   * - Cause BOUNDS
     - Descriptor layout
     - fault_containment, ksw_bounds_error
   * - Causes FETCH and STATUS
     - Faults and kill
     - clear_fault_fetch_error, context_fault_timing, status_write_error
   * - Descriptor fetches answered in request order, a FETCH fault recorded
       after the earlier fetches are answered
     - Faults and kill
     - fetch_order
   * - Cause KILL
     - Faults and kill
     - kill_contexts, kill_drain, uc3_kill
   * - Addresses an opcode does not use are ignored
     - Opcodes
     - check_rules
   * - A job that fails a check reads and writes no operand
     - Job checks
     - check_rules, checked_no_workspace
   * - Order of precedence of the checks
     - Job checks
     - bad_descriptors, agt_cmd job_check_faults, model test
       test_fault_precedence
   * - The job uses the slot's active copy at its dispatch and reports its
       epoch
     - Job semantics
     - mixed_set_refused, short_job_behind_commit, reconfig_under_load
   * - NTT and INTT, in place
     - NTT, INTT
     - every_ring_degree, top_operands, many_contexts, intt_n_inv
   * - INTT does not depend on N_INV
     - INTT
     - intt_n_inv
   * - ADD, SUB, MUL and MAC, in place and on one polynomial
     - Element-wise operations
     - alu_every_degree, alu_wide_and_top
   * - AUTOMORPHISM in both domains
     - AUTOMORPHISM
     - auto_coefficient, auto_evaluation, uc1_rotate
   * - Ignored table values
     - Constant tables
     - check_rules
   * - RESCALE and MODSWITCH in both domains, in place
     - RESCALE and MODSWITCH
     - rescale_both_domains, modswitch_both_domains
   * - BCONV, one pass and in slices
     - BCONV
     - bconv_shapes
   * - A sliced BCONV needs no initial destination, and a read error on it
       gives READ
     - BCONV
     - bconv_sliced_destination
   * - BCONV destination overlapping source or table gives FIELD
     - BCONV
     - ops_field_faults, check_rules
   * - BCONV factor at or above p_j gives FIELD with FAULT_ADDR zero
     - BCONV
     - factor_bconv, bconv_factor_field
   * - BCONV record 0 is not checked
     - BCONV
     - bconv_record_zero
   * - KEYSWITCH result, digits of l below Q, key addressed by Q
     - KEYSWITCH
     - ksw_digits, ksw_levels, ksw_sliced, uc1_relinearize, uc1_rotate,
       model test test_key_addressed_by_l_fails
   * - KEYSWITCH with ADDR2 or ADDR3 equal to ADDR0
     - KEYSWITCH
     - ksw_in_place_moddown, ksw_sched_in_place, ksw_rules_kill_in_place
   * - The workspace needs no initial contents
     - KEYSWITCH
     - ksw_review_digits_alone, model tests with a random workspace
   * - KEYSWITCH conversion factors give FIELD, other records are not
       checked
     - KEYSWITCH
     - factor_keyswitch, ksw_unchecked_records
   * - KEYSWITCH fits the scratchpad at every shape
     - KEYSWITCH
     - ksw_sliced, ksw_largest_dnum1 and 2 (``make ksw-largest``)
   * - KEYSWITCH field, alignment and overlap checks, no transfer on a
       failed check
     - KEYSWITCH
     - ksw_field_faults, checked_no_workspace, ksw_sched_in_place
   * - KEYSWITCH WRITE on a workspace store, READ on a key or workspace read
     - KEYSWITCH
     - ksw_work_write_error, ksw_key_error, uc3_key_error
   * - Parameter constants are not checked
     - Parameter constants
     - intt_n_inv
   * - Status write, its B, then HEAD, COMPLETIONS and IRQ_STATUS, with the
       timing table
     - Job completion
     - register_timing, fault_timing, kill_timing, context_fault_timing,
       first_completion_read
   * - One context event recorded per cycle, in the order of the
       specification, each figure one cycle later per event ahead of it
     - Job completion
     - event_order, agt_csr context_events
   * - A job fault records the cause and address and stops fetching, the
       descriptor counts as consumed
     - Faults and kill
     - bad_descriptors, ops_field_faults, ops_data_errors
   * - A context fault writes no status word, FETCH consumes nothing, STATUS
       consumes the descriptor
     - Faults and kill
     - clear_fault_fetch_error, status_write_error, agt_cmd fetch_errors
   * - A job running at a FETCH or DOORBELL fault finishes
     - Faults and kill
     - doorbell_job_pending, agt_cmd fetch_errors
   * - DOORBELL recorded within two cycles of the TAIL write
     - Faults and kill
     - context_fault_timing
   * - A fault discards the descriptors fetched ahead, and they are fetched
       again after CLEAR_FAULT
     - Faults and kill
     - ring_rules
   * - FAULT_ADDR for each cause
     - Faults and kill
     - bad_descriptors, ops_field_faults, ops_data_errors,
       clear_fault_fetch_error, status_write_error
   * - ECC_UNCORRECTABLE and GLOBAL_IRQ_STATUS.ECC_UNCORRECTABLE, one count
       per word
     - Faults and kill
     - late_ecc_store, ecc_uncorrectable_pair, ecc_mixed_vector,
       ecc_read_run, agt_csr write_one_to_clear
   * - An uncorrectable word is counted whether or not it faults a job
     - Faults and kill
     - ecc_after_kill
   * - Corrected words counted in ECC_CORRECTED alone, one count per word
     - Faults and kill
     - ecc_corrected, ecc_corrected_pair, ecc_mixed_vector, ecc_read_run
   * - Counts of read vectors in consecutive cycles add up
     - Faults and kill
     - ecc_read_run
   * - Every dispatched job, including one that fails its checks, holds its
       slot until it ends
     - Faults and kill
     - failed_check_holds_slot
   * - A status write error takes the place of the job's outcome
     - Faults and kill
     - status_write_error
   * - A kill before the job ends replaces a fault, one after it leaves the
       status word
     - Faults and kill
     - kill_drain, stress_1 to stress_3
   * - Kill drains the job, writes KILLED, clears HEAD, TAIL, the record and
       ENABLE, sets KILLED and leaves the other IRQ_STATUS bits
     - Faults and kill
     - kill_contexts, kill_timing, status_write_error, ring_rules
   * - Kill of an idle context
     - Faults and kill
     - kill_contexts, context_fault_timing, agt_cmd kill_idle_context
   * - A TAIL write during a kill is refused
     - Faults and kill
     - kill_contexts, stress_1 to stress_3
   * - Last new request within 4 cycles of the kill, a valid AR held
     - Faults and kill
     - kill_timing, kill_in_ar_stall, stress_1 to stress_3, uc3_kill and the
       other KEYSWITCH kill tests
   * - Other contexts are not affected by a fault or a kill
     - Faults and kill
     - fault_containment, uc3_kill, uc3_key_error
   * - Stop time bound
     - Stop time
     - stop_bound_bconv, uc3_kill
   * - An uncommitted slot gives SLOT
     - Parameter slots
     - bad_descriptors, check_rules
   * - While pending, no dispatch on the slot, and dispatched jobs finish on
       the active copy
     - Parameter slots
     - mixed_set_refused, pending_head_of_line, agt_cmd
       commit_pending_holds_dispatch
   * - While pending, shadow writes are refused, WIN_INDEX and reads pass
     - Parameter slots
     - mixed_set_refused, commit_rules
   * - Commit within N/32 + 200 cycles of the last holding job's end
     - Parameter slots
     - short_job_behind_commit, mixed_set_refused, kill_at_commit
   * - First commit and a commit with no holding job, timed from COMMIT
     - Parameter slots
     - commit_rules
   * - COMMIT_DONE and GLOBAL_IRQ_STATUS.COMMIT set by a commit
     - Parameter slots
     - single_ntt, apb_rules, commit_rules
   * - The commit does not wait for the holding job's status write
     - Parameter slots
     - short_job_behind_commit
   * - The shadow holds the previous active set after a swap, a COMMIT to a
       pending slot is ignored
     - Parameter slots
     - mixed_set_refused, commit_rules
   * - A binding change applies from the next dispatch
     - Parameter slots
     - ring_degree_switch, agt_cmd bind_at_dispatch
   * - Kill in the cycle of a commit, kill while a commit is pending
     - Concurrency
     - kill_at_commit
   * - TAIL write and the fetch of the same context
     - Concurrency
     - stress_1 to stress_3
   * - Contexts on a pending slot wait, others are dispatched
     - Concurrency
     - pending_head_of_line, agt_cmd commit_pending_holds_dispatch
   * - The waiting job of a scratchpad partition
     - Concurrency
     - large_job_waiting, medium_job_waiting, agt_cmd
       waiting_job_age_bound and partition_wait_and_capacity
   * - A transform and the last free job slot
     - Concurrency
     - agt_cmd transform_defers_last_slot
   * - BIND write while the job is in flight
     - Concurrency
     - ring_degree_switch, agt_cmd bind_at_dispatch
   * - An IRQ_STATUS event and its write of one in one cycle
     - Concurrency
     - same_cycle_writes
   * - A clearing write of an ECC count or GLOBAL_IRQ_STATUS bit and an ECC
       event in one cycle, met at the edge that raises PREADY, the count
       restarting at the event's words
     - Concurrency
     - ecc_clear_meets_pair, agt_csr ecc_count_meets_clear
   * - A fault and CLEAR_FAULT in one cycle
     - Concurrency
     - clear_fault_status_b, clear_fault_fetch_error, agt_csr
       clear_meets_fault, agt_cmd clear_meets_context_fault
   * - The end of a kill and a CTRL write of ENABLE in one cycle
     - Concurrency
     - same_cycle_writes
   * - A TAIL or RING_BASE write near the end of a kill
     - Concurrency
     - stress_1 to stress_3
   * - Several slots ready to commit together
     - Concurrency
     - agt_param proof of ``make formal``, agt_csr same_cycle_commits
   * - Interrupt lines follow status and enable
     - Interrupts
     - register comparison, single_ntt, same_cycle_writes
   * - Unmapped, read-only and refused accesses, unaligned addresses
     - Registers
     - register_map, apb_rules
   * - PSTRB all ones on writes and ignored on reads, PPROT ignored
     - Registers
     - register_map, apb_rules
   * - Reserved bits, range checks on the field bits only
     - Registers
     - apb_rules, register_map, model test test_reserved_bits_ignored
   * - At least two wait states
     - Registers
     - apb_rules
   * - Constants at their field width, PLAIN_T halves, WIN_DATA staging
     - Registers
     - apb_rules, register_map, commit_rules
   * - Reset values and read-write fields of every register
     - Registers
     - register_map
   * - Write-one-to-clear and the ECC counters cleared by any write
     - Registers
     - register_map, apb_rules, single_ntt, ecc_corrected
   * - RING_BASE and RING_LOG2 refused while ENABLE or a job is in flight
     - Registers
     - register_map, ring_rules
   * - STATUS.BUSY from dispatch to the status B
     - Registers
     - register_timing, kill_timing

The element-wise lanes check their Barrett operands only for subops whose
table constants are reduced, because bconv_record_zero and
ksw_unchecked_records send a constant at or above its modulus that the
specification leaves unchecked.

The following rules have no test that checks them at the ports.

.. list-table::
   :header-rows: 1
   :widths: 42 18 40

   * - Rule
     - Section
     - Reason
   * - HEAD passing 2^16
     - Descriptor ring
     - It takes 65,536 jobs. The doorbell check across the wrap is run with
       TAIL one behind HEAD (ring_rules).
   * - COMPLETIONS wrapping at 2^32, EPOCH wrapping at 2^16, ECC counters
       saturating
     - Registers
     - They take 2^32 jobs, 65,536 commits or 2^32 scratchpad errors.
   * - CAPACITY
     - Job checks
     - No descriptor reaches it at any ring degree. agt_cmd
       partition_wait_and_capacity and the model tests check the rule.
   * - An uncorrectable word read for a job slot with no job recorded only in
       the global registers
     - Faults and kill
     - The read hook can only flip the word of a read that the design makes,
       and the testbench's count of scratchpad reads made for a job slot
       with no job in flight stayed at zero in ecc_corrected and
       ecc_after_kill, kills included. Making such a read would mean driving
       the scratchpad's read port or a unit's job tag from the testbench,
       which changes the design's logic rather than its state.
   * - Reduced build BUILD0 and BUILD1
     - Ports
     - The reduced build has no top-level test in ``make test``.

Design review rows
------------------

Each row of the Design review document is covered as follows. Model tests
are in ``dv/model``, and ``make test`` runs them.

.. list-table::
   :header-rows: 1
   :widths: 8 56 14 22

   * - Row
     - Covering tests
     - Builds
     - Target
   * - R1
     - agt_strm identical_operands, alu_wide_and_top, the read slot model
     - S, F
     - ``make test``, ``make model``
   * - R2
     - agt_strm write_drops_prefetch and job_end_drops_prefetch,
       stale_prefetch, the read slot model
     - S, F
     - ``make test``, ``make full-long``
   * - R3
     - agt_strm prefetch_traffic, prefetch efficiency of ``make ksw-rate``
     - S, F
     - ``make test``, ``make ksw-rate``
   * - R4
     - ksw_digits, ksw_levels, ksw_sliced
     - S, F
     - ``make test``, ``make ksw-long``
   * - R5
     - test_switch_decrypts_within_bound, ksw_digits, ksw_levels
     - S, F
     - ``make test``
   * - R6
     - test_budget_at_measured_rates, ``make ksw-rate``
     - F
     - ``make ksw-budget``, ``make ksw-rate``
   * - R7
     - reconfig_under_load, ring_degree_switch
     - S, F
     - ``make tenants``, ``make test``
   * - R8
     - status_write_error
     - S, F
     - ``make test``
   * - R9
     - agt_ntt rate_forward and rate_inverse, ntt_rate
     - S, F
     - ``make ntt-rate``
   * - R10
     - reset_in_traffic (top level and agt_strm)
     - S, F
     - ``make test``
   * - S1
     - test_switch_decrypts_within_bound, test_key_addressed_by_l_fails,
       ksw_levels
     - S, F
     - ``make test``
   * - S2
     - agt_strm read_waits_for_write_response, the responders' read-over-write
       check, the read slot model
     - S, F
     - ``make test``, ``make model``
   * - S3
     - agt_csr commit_held_by_reference, mixed_set_refused
     - S, F
     - ``make test``
   * - S4
     - ksw_levels, ksw_field_faults
     - S, F
     - ``make test``
   * - S5
     - test_schedule_arithmetic_matches_model, ksw_sliced, ksw_largest_dnum1
       and 2
     - S, F
     - ``make test``, ``make ksw-largest``
   * - S6
     - ``make ksw-budget``, ``make ksw-rate``
     - F
     - ``make ksw-budget``, ``make ksw-rate``
   * - K1
     - test_budget_slot_pool_never_deadlocks, ksw_sliced
     - S
     - ``make test``
   * - K2
     - agt_alu stream_err_mid_pass, agt_strm read_stream_slverr and
       read_stream_kill, ksw_key_error, ksw_review_accumulator_error,
       ksw_review_stalled_kill, ksw_kill_alu_wait
     - S, F
     - ``make test``, ``make ksw-long``
   * - K3
     - model tests with a random workspace, ksw_review_digits_alone,
       ksw_review_edge_shapes
     - S
     - ``make test``, ``make ksw-long``
   * - K4
     - agt_bconv record_offsets, test_sliced_factors_from_record_start_fail
     - S, F
     - ``make test``
   * - K5
     - ksw_review_ring_release
     - S
     - ``make test``
   * - K6
     - model tests with sliced shapes
     - model
     - ``make test``
   * - K7
     - ``make ksw-budget`` (the RTL loads no spare input buffer)
     - model
     - ``make ksw-budget``
   * - K8
     - ksw_field_faults, ksw_levels
     - S, F
     - ``make test``
   * - K9
     - test_budget_of_target_shape
     - model
     - ``make test``
   * - K10
     - ``make ksw-rate`` beside NTT jobs, ksw_beside_ntt
     - S, F
     - ``make ksw-rate``, ``make test``
   * - T1
     - ksw_late_accumulator
     - S, F
     - ``make test``, ``make ksw-long``
   * - T2
     - test_budget_caps_beside_other_job_slots, ksw_beside_ntt,
       ksw_review_beside_loads
     - S, F
     - ``make test``, ``make ksw-long``
   * - T3
     - ksw_kill_alu_wait
     - S, F
     - ``make test``, ``make ksw-long``
   * - T4
     - test_block_model_key_read_error, agt_ksw_pass causes_from_end_records,
       ksw_key_error
     - S, F
     - ``make test``, ``make ksw-long``
   * - T5
     - test_budget_pass_open_until_write_stream_ends, agt_ksw_pass
       open_issue_retire
     - S
     - ``make test``
   * - T6
     - test_budget_issue_waits_for_open_streams, assertions in agt_ksw_pass
       and agt_cmd_seq
     - S, F
     - ``make test``
   * - T7
     - test_budget_streams_open_before_pass_issue, ksw_kill_transform,
       agt_ksw_pass abort_discards_unissued
     - S, F
     - ``make test``, ``make ksw-long``
   * - T8
     - ksw_digits, the opening bench test_ksw_open.py with
       one_read_passes_every_job_slot,
       mixed_passes_every_job_slot and two_read_passes_every_job_slot
     - S, F
     - ``make test``
   * - D1
     - agt_perm_auto random_draws_every_degree and cycles_per_limb,
       ``dv/unit/perm/test_perm_plan.py``, auto_coefficient, auto_evaluation
     - S, F
     - ``make test``
   * - D2
     - rescale_both_domains, modswitch_both_domains
     - S, F
     - ``make test``, ``make ops-long``
   * - D3
     - ksw_digits, ksw_sliced
     - S, F
     - ``make test``
   * - D4
     - ksw_digits, ksw_levels, agt_strm eviction bench
     - S
     - ``make test``
   * - D5
     - agt_ksw_pass grant_before_step and grant_in_step_cycle, ksw_digits,
       ksw_phase_overlap
     - S
     - ``make test``
   * - D6
     - ``ksw_budget.py --form rtl``
     - model
     - ``make ksw-budget``
   * - D7
     - ``ksw_budget.py --form rtl`` (limb counts)
     - model
     - ``make ksw-budget``
   * - D8
     - ksw_rules_group_kill
     - S
     - ``make test``
   * - V1
     - agt_ksw_pass caps_at_the_opening
     - S, F
     - ``make test``, ``make unit-long``
   * - V2
     - agt_ksw_pass passes_open_in_thread_order, the tests of T8
     - S, F
     - ``make test``, ``make unit-long``
   * - N1
     - agt_ntt stop_bound_limbs_ahead
     - S, F
     - ``make test``, ``make unit-long``
   * - N2
     - none (document)
     -
     -

Cover points
------------

Cover points are listed in ``dv/cover/cover_points.tsv``. A point of kind
property is a cover property in ``dv/cover/agt_cover_*.sv``. Each of these
files binds its checker into one RTL module (agt_alu_lanes, agt_cmd_disp,
agt_strm_pf and agt_top), and the coverage build adds it to every build that
compiles that module, so unit benches count too. The report reads the
counters from the coverage data, because a covergroup's ``get_coverage()``
returns 0 in Verilator. A point of kind test is hit when every named test
passed in the same run. A point with no hit is reported as ``MISSED`` and
fails ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Cover point
     - Property or tests
   * - Operands of q - 1 squared at the largest modulus
     - agt_cover_alu: a multiplier lane with both operands q - 1 at
       q = 68718428161, the largest NTT-friendly prime below 2^36 at
       N = 2^16, and at N = 2^14
   * - One context from N = 2^16 to N = 2^12 between back-to-back jobs
     - agt_cover_disp: a job dispatched at N = 2^12 whose context's previous
       job ran at N = 2^16
   * - The conjugation automorphism
     - agt_cover_disp: an AUTOMORPHISM dispatched with g = 2N - 1
   * - Two interleaved streams whose next addresses collide
     - agt_cover_pf: a table write in adaptive mode where another entry
       expects the same next block, after a hit (that entry is invalidated)
       or after a new stream's insertion (that entry is taken)
   * - A kill on the cycle a reconfiguration commits
     - agt_cover_top: the kill strobe of agt_csr in the cycle the commit
       arbiter of agt_param fires
   * - Every N of the build, forward and inverse
     - agt_cover_disp, NTT and INTT dispatched at each N
   * - Back-to-back jobs of one context at different N
     - agt_cover_disp, largest to smallest N
   * - Each dispatch fault cause
     - agt_cover_disp, OPCODE, FIELD, ALIGN, SLOT and CAPACITY
   * - MUL and MAC with q - 1 squared
     - agt_cover_alu
   * - One limb and the largest limb count in one job
     - every_ring_degree
   * - Operand q - 1 at the largest modulus
     - top_operands
   * - More contexts eligible than job slots
     - many_contexts
   * - Rebind and commit while the context's job is in flight
     - ring_degree_switch, mixed_set_refused
   * - Each precedence pair of the dispatch fault causes
     - bad_descriptors
   * - Ring wrap-around
     - bad_descriptors, stale_prefetch
   * - Write of a block just past a stream's operand, then a read of it
     - stale_prefetch
   * - Shadow write refused while pending
     - mixed_set_refused
   * - Kill of an idle and of a busy context, TAIL write while killing
     - kill_contexts
   * - Reset with bursts in flight, access in the first cycle after reset
     - reset_in_traffic
   * - Error response on a status write-back, with and without a kill
     - status_write_error
   * - Every new opcode at every N of the build
     - alu_every_degree, auto_coefficient, auto_evaluation,
       rescale_both_domains, modswitch_both_domains, bconv_shapes
   * - One, two and the slot's largest limb count for each new opcode
     - alu_wide_and_top, bconv_shapes
   * - Conjugation, g = 1 and several 5^k in both domains
     - auto_coefficient, auto_evaluation
   * - Largest BCONV that passes the capacity rule, and the first that fails
     - bconv_shapes, ops_field_faults
   * - Error response on every operand stream and on a destination
     - ops_data_errors

The kill on a commit cycle is reached by one of the three timed trials of
kill_at_commit's short form (kill offsets of -1, 0 and 1 cycles from the
predicted commit), so a change of the commit latency can move it off that
cycle. The long form tries eleven offsets.

Coverage
--------

``make coverage`` runs the per-landing tests with ``AGT_COVERAGE=1``. Every
Verilator build except the full build's top level then gets
``--coverage-line --coverage-user``, and every instrumented simulator run
writes its own data file to ``build/coverage/data``. The full build's top
level is left plain because the C++ compile of its instrumented model is too
slow for CI. Its tests still run and must pass, and the small build's top
level runs the same modules with the same cover files, so every RTL line is
counted. ``dv/cover/report.py`` merges the data files with
``verilator_coverage``, writes ``build/coverage/merged.info`` and prints
``build/coverage/report.txt``.

A line is a line of the lcov output, and a branch is one of its branch
records (both arms of each ``if`` and of each conditional operator). Each arm
of a ``case`` is a line of its own. The figures are taken per unit, one unit
per folder of ``rtl``, and summed over the small build's top level and every
unit bench of both builds. The points of agt_cover_disp that only the full
build can reach (N = 2^16 to 2^12, and NTT and INTT at N = 2^15 and 2^16) are
counted in the agt_cmd unit bench of the full build, whose tests
degree_switch_back_to_back and every_degree_both_directions reach them.

The target is 90% of lines and 90% of branches in every unit. ``make
coverage`` fails when a unit is below either figure, when a cover point is
not hit, when a test fails, when there is no data of the small build's top
level, when an RTL file has no data and no exclusion, when an exclusion has
no reason or matches nothing, when a cover point has no counter in the data,
or when a section of the report is missing.

Exclusions are in ``dv/cover/exclusions.tsv``, by file and by line range,
function name or the whole file, each with its reason. Only code that no
simulation can reach is excluded. These are functions that run only at
elaboration to compute a localparam table (the lane tables of
agt_perm_lanes, the twiddle entry tables of agt_ntt_pkg and the SECDED
masks), default arms of state cases whose register never holds another
encoding, and the failure arm of the partition overlap check that the formal
proof of agt_cmd_alloc rules out. A range names source lines, so it must move
with its code when the file changes. Files whose modules hold only types,
constants, instances and continuous assignments have no point that Verilator
counts, and the report lists them as such.

Verilator 5.052 never counts a branch of a function that ends in a
``return``, even when it runs. Such lines are not excluded and count as
missed. They are most of what the report shows as missed in agt_cmd_pkg,
agt_cmd_issue, agt_ntt_pkg, agt_mulred, agt_ntt_bfly, agt_perm_auto_pkg and
agt_alu_pkg. A function that assigns its result and returns once at the end
is counted correctly.

.. list-table:: Coverage of the last whole ``make coverage`` (94 simulator runs merged)
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines
     - Branches
     - Target
   * - alu
     - 399 of 414, 96.4%
     - 459 of 460, 99.8%
     - met
   * - bconv
     - 443 of 445, 99.6%
     - 535 of 538, 99.4%
     - met
   * - cmd
     - 1625 of 1652, 98.4%
     - 1697 of 1715, 99.0%
     - met
   * - common
     - 61 of 61, 100.0%
     - 79 of 79, 100.0%
     - met
   * - csr
     - 347 of 349, 99.4%
     - 401 of 406, 98.8%
     - met
   * - ntt
     - 586 of 619, 94.7%
     - 658 of 682, 96.5%
     - met
   * - param
     - 132 of 134, 98.5%
     - 148 of 150, 98.7%
     - met
   * - perm
     - 535 of 576, 92.9%
     - 538 of 562, 95.7%
     - met
   * - pkg
     - 4 of 4, 100.0%
     - 0 of 0
     - met
   * - spad
     - 90 of 90, 100.0%
     - 104 of 104, 100.0%
     - met
   * - strm
     - 1438 of 1452, 99.0%
     - 1691 of 1710, 98.9%
     - met
   * - all
     - 5660 of 5796, 97.7%
     - 6310 of 6406, 98.5%
     -

These figures were taken on an earlier tree than the present RTL. A later
whole ``.ci/run`` met the target in every unit with 97.7% of lines and 98.6%
of branches in all and every cover point hit, but its per-unit figures were
not kept. The corner cases were reached 4096 times (q - 1 squared), once
(N = 2^16 to 2^12), 18 times (conjugation), 9096 times (prefetch collision)
and once (kill on a commit cycle).

Formal proofs and model checking
--------------------------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal`` (agt_cmd_alloc,
agt_fifo, agt_param, agt_rr_arb and agt_strm_rd_port, each on both builds
where it applies). A failed or undecided task fails the target. The same
properties, written as concurrent SVA, run in Verilator under
``dv/formal/sim``. ``make model`` runs the Murphi models of
``dv/murphi`` (the read slot protocol and its pipeline) outside CI. The
Formal proofs document gives the properties, depths and what each model
leaves out.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults in the RTL, each with its
unit, class (control or datapath), file, line, old text, new text and the
test that must catch it. ``dv/mutants/draw.py`` draws the lines with ``shuf``
from a fixed random source, half from control lines and half from datapath
lines, across the units whose tests pass, and gives each the first operator
of a fixed list that applies. ``--since`` limits a draw to the lines that
``git diff`` shows as changed since a revision, so a change can be drawn on
alone, and ``--class`` takes every row of a draw from one class, for a change
whose datapath lines sit in one file. The table is committed before any run.
A row leaves it only if its fault does not build or its line is gone, later
draws only add rows, and a row whose line moved is found again by its text.

``dv/mutants/run.py`` applies each fault to a copy of the committed tree
under ``build/mutants`` and runs its test there with
``COCOTB_MAX_FAILURES=1``. A mutant counts as killed only when its test fails
in simulation, which includes an assertion or the cycle watchdog. A build
error or a wall-clock time-out is not a kill. A survivor gets a new test, or
is proved equivalent (``dv/mutants/equivalent.tsv``), or is waived with its
reason (``dv/mutants/waivers.tsv``), at most two in all. ``run.py --ids M50
--test <node id>`` runs a mutant against another test, and a row's test is
changed only to a test that killed it in such a run.

``dv/mutants/runs.tsv`` keeps the last run of each row: the commit, the
outcome, the test and a hash of the row's file, line, old and new text.
``make mutants`` (``run.py --stale --record``) runs only the rows whose
record no longer stands, which are rows without a record, rows whose fault or
test differs from the record, and rows whose RTL file or test folder changed
after the recorded commit. Every other row is reported with its recorded
outcome, so the target fails when any row, run now or recorded, is neither
killed, proved equivalent nor waived. Files outside the test's folder that a
bench uses (``dv/unit/common``, ``dv/tb``, the checkers of ``dv/formal`` and
``dv/conftest.py``) are not watched, so a change there should be followed by
``make mutants-all``, which runs and records every row.

Results
~~~~~~~

The table holds 206 rows, 107 in control logic and 99 in the datapath, in
every unit (cmd 61, strm 40, ntt 30, csr 17, bconv 12, perm 12, spad 12, alu
10, common 6, param 6). Rows M71, M80, M143 and M145 left it because their lines
are gone. Run lines are found with runs of blanks folded, so a reformatted
line keeps its row, and a row whose drawn line moved below a copy of its text
(M129) names the line it was drawn on.

Rows M158 to M181 were drawn with ``--since 63ef8a1`` on the ring's TAIL and
fault state, the context registers' sampled state, the sequencer's end of an
aborted job, the conversion write buffer and the read port's AR queue, in
rough proportion to the lines changed in each. Every changed line that
``draw.py`` counts as datapath is in ``agt_strm_rd_port``, so its 12 rows
were drawn with ``--class datapath`` and the 12 control rows are spread over
``agt_cmd_ring`` (4), ``agt_csr_ctx`` (6), ``agt_cmd_seq`` (1) and
``agt_bconv_wbuf`` (1). The changed lines of ``agt_bconv_mac`` and
``agt_strm_pf`` hold no operator of the list. Rows M195 to M198 were drawn
with ``--since 4195d27`` on the read port's drop terms, and M182, M183 and M187
on the lane operand registers of ``agt_twid``. Rows M190 to M193 lie on
``agt_cmd_issue``'s pick and ``agt_ksw_pass``'s next pass table, and M190 and
M193 run against ``test_ksw_unit`` and the step review case
``grant_in_step_cycle``, the cheapest tests that reach their lines.

Rows M200 to M233 were picked by hand on the units that had few rows (alu 6,
perm 6, bconv 5, common 5, spad 4, param 4, csr 4), on lines that decide
something: control conditions, bounds that can be off by one, modular
reduction corners, fault causes, arbitration, ECC and handshake qualifiers.
Where the first operator of the list would only make a trivial fault, the
row drops a term or changes a constant instead (for example M207, which lets
the automorphism negate a zero coefficient to q). Each names the cheapest
unit test that should kill it, and the class follows ``draw.py``'s word list.
Row M234 was picked by hand on the AR queue's count of writes, which only a
read queued behind two writes of its block can show.

Rows M235 to M240 were drawn with ``--units spad csr --since f976131 --count
6 --seed 235`` on the ECC word counts, where the whole diff since that
revision is the change that made agt_spad give a count per read vector and
agt_csr add it, saturating. Five lie in agt_spad (the per-bank flag
qualifier, a group adder, the resets of the group and output count
registers and the ECC fault term) and one in agt_csr's saturating add.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Outcome in ``runs.tsv``
     - Rows
     - Rows
   * - killed
     - 194
     - every row not listed below
   * - proved equivalent
     - 7
     - M22, M99, M102, M164, M165, M166, M219
   * - survived, waived
     - 2
     - M13, M28
   * - survived
     - 3
     - M141, M204, M224

Every row has a recorded run that stands on the present tree.

.. list-table:: Survivors and rows that needed a particular test
   :header-rows: 1
   :widths: 10 90

   * - Mutant
     - Resolution
   * - M164, M165, M166
     - Proved equivalent on the small build by k-induction with SymbiYosys
       (``dv/formal/mutants/run_m164.sh`` to ``run_m166.sh``). Each sets one
       flop of the sampled context state to one at reset. agt_csr takes
       ``ram_rdata_o`` only in the cycle after a RAM read, and the read loads
       all three flops first, so the miter compares ``ram_rdata_o`` and the
       sampled state only in that cycle and every other output and register
       in every cycle. It closes at depth 2.
   * - M195
     - Runs against the concurrent form of the read port proof
       (``test_formal_sva_small.py``), whose routing checker sees a slot's
       burst issued after the slot should have been retired. The fault loses
       every drop of other slots in the cycle a claim is in allocate.
       ``test_strm_order[small]`` kills it as well, in job_end_beside_claim,
       but not more cheaply, so the row keeps the proof form.
   * - M234
     - Killed by read_waits_for_two_writes (``test_strm_order[small]``).
       The mutant counts at most one write for a queued read, so the read
       leaves the AR queue at the first of the two B responses.
       ``test_strm[small]`` passes with it, because none of its tests queues
       a read behind two writes of one block.
   * - M171
     - Killed by the slot test t12, in which a load from the other job slot
       adds reads to the AR queue while a queued demand waits for its block's
       B. The mutant clears the waiting entry's write count at that push.
       No earlier test pushed a read behind a waiting one.
   * - M141
     - Survives. The fault lets more input threads hold an older thread's
       forward transforms, which only delays them. Its own test,
       ``test_ksw_unit[small_long]`` and ``test_ksw_rules_review`` pass with
       it, and no test checks when the hold lifts.
   * - M204
     - Survives ``test_alu_small``. The store's result RAM ring wraps one
       row early, so the sixth booked row shares a RAM row and its kind bits
       with the oldest booked row. The feeder books a row only as its first
       chunk enters the lanes, and a row is written about 31 cycles after
       its feed began, so the oldest row has always been read out of the RAM
       before the sixth booking. We take the mutant to be equivalent in
       agt_alu, but it is not proved, because a proof must carry the lane
       latency through about 40 cycles.
   * - M219
     - Proved equivalent on the small build by k-induction with SymbiYosys
       (``dv/formal/mutants/run_m219.sh``). The mutant lets a request with
       limb LIMBS_MAX through agt_param's limb check. The proof shows that
       agt_csr, the only requester, never sends such a limb, because its
       WIN_INDEX write refuses it, so the original and the mutated condition
       agree in every reachable state. The constant RAMs return free words
       in the proof. It closes at depth 2.
   * - M216
     - Killed by the busy check that every agt_spad test makes in each
       cycle. The mutant drops a job's busy flag in the cycle of its own
       fault report, which no earlier test looked at.
   * - M224
     - Survives ``test_bconv_small``. The mutant holds back the MAC of one
       group bank during the factor check of the other bank's table row, and
       lets a bank start during its own last check. A bank's table rows are
       always read ahead of its input rows, so no MAC can start during its
       own last check and the fault flag always arrives in time. The mutant
       only delays MACs by a cycle, which the unit's results do not show, so
       it is not equivalent cycle by cycle either.
   * - M233
     - Killed by ``ecc_count_meets_clear``, which moves one ECC word across
       the edge at which a clearing write meets it (Interface, section
       Concurrency). The mutant drops the word that meets the write.
   * - M239
     - Killed by ecc_counts_only_performed_reads, in which an out-of-bounds
       read follows each errored read at once and every read bus holds an
       in-bounds vector while its valid is low. The mutant counts a vector's
       corrected words when the read is live or its bounds check passed, so
       the flags of the last performed read are counted again. The other
       tests of ``test_spad[small]`` never put a read right behind an errored
       one, and their idle buses hold an address outside every partition.
   * - M212
     - Runs against the automorphism bench, whose output FIFO is the
       cheapest agt_ram_fifo under test, because the common unit bench has
       none.
   * - M13
     - Waived. The abort input is a level held until every task has
       completed, so the lost assignment is made again in the next state.
   * - M28
     - Waived. The extra RAM reads change only the response bus in cycles
       without a valid response.
   * - M22
     - Proved equivalent by eqy (``dv/formal/eqy/run_m22.sh``), because the
       wider slice is truncated to the register's width. ``make mutants``
       runs the proof in place of a test.
   * - M99
     - Proved equivalent on the small build by k-induction with SymbiYosys
       (``dv/formal/mutants/run_m99.sh``), with a miter that compares the
       outputs and every register of both copies from a reset in the first
       step, ``yield_q`` allowed to differ only while ``group_rows_q`` is
       zero. It closes at depth 2. eqy is not used, because it also passed a
       reset value of one for ``park_q``, which the miter rejects. On the
       full build the induction step was stopped undecided.
   * - M102
     - Proved equivalent by eqy on the small build
       (``dv/formal/eqy/run_m102.sh``), because the wider slice is truncated
       to the width of ``ram_wr_data``. The five constant RAMs are black
       boxes in the proof and their inputs are compared.
   * - M15
     - Killed by the agt_cmd unit test kill_at_dispatch, which kills the
       context in every cycle from the dispatcher's read to its issue.
   * - M23
     - Killed by the full build's transform test, because only N = 2^15 in the
       full build uses a two-vector corner turn.
   * - M47
     - Runs against the full build's automorphism bench, because the changed
       condition (lane bit 7 of a column pass) exists only where a row has
       256 lanes.
   * - M69
     - Runs against the full build's agt_strm bench. The small build has one
       port, so its benches never give one pass stream two write responses
       or skips in the same cycle.
   * - M70, M72
     - Killed by the agt_strm_share bench, which checks the slot budget's
       decisions cycle by cycle. A fault there may only delay an opening by a
       cycle, which no test of the whole agt_strm unit could see.
   * - M73
     - Killed by checked_no_workspace. The fault lets the sequencer leave
       S_PHASE while the planner still runs its setup, so a job that fails the
       overlap check never takes its fault and never ends.
   * - M101
     - Killed by the scratchpad test ports_round_robin, which requires the
       ports to grant every requesting client in turn.

Mutants in CI
~~~~~~~~~~~~~

``make mutants-ci`` runs the 30 rows named in ``CI_MUTANTS`` of the
Makefile. They cover every unit with rows in the table, roughly in
proportion to its size, with 15 rows in control logic and 15 in the
datapath, and were taken from killed rows whose test is a unit bench of the
small build, because the Verilator build of that bench is most of a row's
run time. The table has no row in ``rtl/pkg`` or ``rtl/top``.

.. list-table::
   :header-rows: 1
   :widths: 10 10 12 68

   * - Mutant
     - Unit
     - Class
     - Test
   * - M01
     - strm
     - control
     - ``test_strm.py::test_strm[small]``
   * - M03
     - cmd
     - control
     - ``test_cmd.py::test_cmd[small]``
   * - M04
     - csr
     - control
     - ``test_csr.py::test_csr[small]``
   * - M07
     - csr
     - control
     - ``test_csr.py::test_csr[small]``
   * - M09
     - common
     - control
     - ``test_common.py::test_common``
   * - M10
     - ntt
     - control
     - ``test_ntt_small.py::test_transforms_small``
   * - M11
     - ntt
     - control
     - ``test_ntt_small.py::test_transforms_small``
   * - M16
     - ntt
     - datapath
     - ``test_ntt_small.py::test_transforms_small``
   * - M19
     - strm
     - datapath
     - ``test_strm.py::test_strm_read[small]``
   * - M21
     - csr
     - datapath
     - ``test_csr.py::test_csr[small]``
   * - M24
     - perm
     - datapath
     - ``test_ntt_small.py::test_transforms_small``
   * - M26
     - ntt
     - datapath
     - ``test_ntt_small.py::test_transforms_small``
   * - M27
     - cmd
     - datapath
     - ``test_cmd.py::test_cmd[small]``
   * - M32
     - bconv
     - control
     - ``test_bconv_small.py::test_bconv_small``
   * - M40
     - perm
     - control
     - ``test_perm_small.py::test_unit_small``
   * - M41
     - perm
     - control
     - ``test_perm_small.py::test_unit_small``
   * - M42
     - perm
     - datapath
     - ``test_perm_small.py::test_unit_small``
   * - M44
     - alu
     - control
     - ``test_alu_small.py::test_alu_small``
   * - M45
     - bconv
     - datapath
     - ``test_bconv_small.py::test_bconv_small``
   * - M46
     - bconv
     - datapath
     - ``test_bconv_small.py::test_bconv_small``
   * - M59
     - cmd
     - control
     - ``test_ksw_pass.py::test_ksw_pass[small]``
   * - M61
     - cmd
     - datapath
     - ``test_ksw_pass.py::test_ksw_pass[small]``
   * - M63
     - alu
     - control
     - ``test_alu_small.py::test_alu_small``
   * - M64
     - alu
     - datapath
     - ``test_alu_small.py::test_alu_small``
   * - M70
     - strm
     - datapath
     - ``test_strm_share.py::test_strm_share[small]``
   * - M72
     - strm
     - control
     - ``test_strm_share.py::test_strm_share[small]``
   * - M78
     - strm
     - datapath
     - ``test_strm.py::test_strm_read[small]``
   * - M100
     - spad
     - control
     - ``test_spad.py::test_spad[small]``
   * - M101
     - spad
     - datapath
     - ``test_spad.py::test_spad_ports[small]``
   * - M103
     - param
     - datapath
     - ``test_csr.py::test_csr[small]``

All 30 are killed in their records. The set took 857 CPU-seconds in those
runs, M78 the longest at about two and a half minutes, because it stops on
the bench's cycle watchdog.

Continuous integration
----------------------

``.ci/run`` runs on a fresh clone as root. It sets an empty HOME if needed,
installs the Debian packages it uses (make, g++, perl and ccache), checks the
versions of Verilator 5.052, Yosys 0.69, slang 11, Verible, Python 3.11 and
sby and the presence of the solvers, installs ``dv/requirements.txt`` with
pip, and runs ``make ci``.

``make ci`` runs ``lint``, ``elab-small``, ``comb-ports``, ``coverage``,
``formal`` and ``mutants-ci`` side by side (``make -j 6
--output-sync=line``), so their
output lines interleave but each stays whole.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``-Wall --lint-only`` and slang on the full, small and
       reduced builds, each waiver in ``rtl/lint/verilator.vlt`` with a
       reason, and ``make format-check``
   * - ``make elab-small``
     - Yosys reads the small build flattened and finds no latch, loop,
       undriven or multiply driven net. ``make elab-full`` does the same for
       the full build outside CI, because it takes over half an hour.
   * - ``make comb-ports``
     - every combinational path from an input to an output of each timed
       design against its budget file (Synthesis and timing document,
       section Checking for combinational ports)
   * - ``make coverage``
     - the per-landing tests on coverage builds and the coverage report,
       which stands in for ``make test``
   * - ``make formal``
     - every proof of ``dv/formal``
   * - ``make mutants-ci``
     - the 30 rows of section Mutants in CI

CI must finish in about 30 minutes on 8 cores and well inside 120 minutes on
2. Pytest workers default to the number of cores the process may use
(``nproc``, which follows ``taskset``), and ``PYTEST_WORKERS``,
``AGT_BUILD_JOBS`` and ``MUTANT_JOBS`` override the counts of workers,
compile jobs and mutant copies. Two build settings keep the Verilator builds
short. The top-level models are verilated with ``--output-split-cfuncs
2000``, which costs about 12% of simulation speed and saves most of the full
build's compile. Every build compiles through ccache where it is installed,
so the Verilator runtime library is compiled once per set of flags. CI builds
the full build at the top level and for the agt_strm and agt_cmd unit benches
only, whose ports and job slots differ most between the builds, and leaves
the other full-build unit benches to ``make unit-long``.

Tests are spread over workers with ``--dist loadgroup``. The top-level tests
each run in their own simulator process on a shared build, so they go to any
free worker. Every other item stays on one worker with the rest of its file,
because some unit files share a build folder between their items. With
pytest 9.2 and pytest-xdist 3.8 the group marks do not reach the scheduler,
so a unit bench locks its build folder from its build to the end of its run.
The items start longest first, by the simulator time of the last CI run, so
that no long test runs alone at the end. Each test's CPU seconds, counted
from its setup with the builds it ran, are kept in the JUnit results as the
property ``cpu_seconds``.

``AGT_SIM_THREADS=2`` builds the top level as a two-thread model in
``build/top_<build>_threads2``, which the longest runs use (the full build's
ksw_digits ran at 611 cycles a second against 443 without threads).

The last whole ``.ci/run`` on 8 cores, on a clean clone of commit 0e1ed3d
with an empty HOME, took 1,264 seconds. 575 tests passed and the two
``test_ntt_rate_target`` tests failed as expected, every unit met the
coverage target (97.8% of lines and 98.6% of branches in all, every cover
point hit), every proof passed, and the 30 rows of ``make mutants-ci`` were
killed in 1,034 CPU-seconds. The tree has not been run on two cores. An
earlier tree took 3,025 seconds there, and a new per-landing test adds about
half of its CPU time to the two-core run.

Outside CI
~~~~~~~~~~

These tests run only under their own make targets.

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Long form
     - What CI runs instead
     - Target
   * - The full build's ksw_sliced, ksw_levels, ksw_kill, ksw_field_faults,
       ksw_beside_ntt, ksw_late_accumulator, ksw_kill_alu_wait,
       ksw_kill_transform, ksw_kill_ar_stall and uc1_rotate
     - the same tests on the small build, and ksw_digits and
       uc1_relinearize on the full build
     - ``make ksw-long``
   * - ksw_key_error, ksw_work_write_error, ksw_ecc_error, ksw_bounds_error
       and ksw_sliced_long of both builds, and ksw_sliced_late_inputs and
       uc3_key_error of the small build
     - ksw_kill, ksw_own_key_error and uc3_kill of the small build, the
       tenant test fault_containment of both builds, and ops_data_errors
     - ``make ksw-long``
   * - ksw_review_digits_alone, ksw_review_edge_shapes and
       ksw_review_table_limbs
     - ksw_digits and ksw_levels, and the review's ring release, stall and
       fault cases, of the small build
     - ``make ksw-long``
   * - Every overlap, strike and schedule test of the full build, the small
       build's slice and held strikes, ksw_strike_beside_key_error,
       ksw_strike_dnum4_kill, ksw_strike_levels_key_error and
       ksw_sliced_single, and the longer shape lists of ``AGT_KSW_LONG=1``
     - the other overlap, strike and schedule tests of the small build, one
       of each strike kind
     - ``make ksw-long``
   * - rescale_both_domains, modswitch_both_domains, auto_coefficient,
       alu_every_degree, alu_wide_and_top, bconv_shapes and ops_field_faults
       of the full build
     - the same tests on the small build, and auto_evaluation and
       ops_data_errors on the full build
     - ``make ops-long``
   * - stop_bound_bconv, factor_keyswitch, prefetch_key_limbs,
       late_ecc_units, checked_no_workspace, many_contexts, stale_prefetch
       and mixed_set_refused of the full build
     - the same tests on the small build, and late_ecc_store, factor_bconv,
       top_operands and ring_degree_switch of the full build
     - ``make full-long``
   * - check_rules, intt_n_inv, commit_rules, same_cycle_writes,
       bconv_sliced_destination, bconv_record_zero and ksw_unchecked_records
       of the Interface rule tests on the full build
     - the same tests on the small build, and apb_rules, ring_rules,
       event_order, fetch_order, failed_check_holds_slot and the seven ECC
       tests on the full build
     - ``make rules-long``
   * - stop_kill_ntt_largest of both builds, and store_behind_pass_stream and
       read_behind_held_write of the full build
     - stop_kill_ntt_smallest of both builds, and the held-write tests of the
       small build
     - ``make full-long``
   * - The full build's unit benches other than agt_strm, agt_strm_share and
       agt_cmd, its narrow agt_cmd bench, its agt_ntt review cases, and
       test_ksw_unit and test_ksw_plan of the full build and the small
       build's long rules bench
     - the same benches on the small build, and the full build's top level
     - ``make unit-long``
   * - Every Galois element at N = 2^12 in the automorphism bench
       (``AGT_PERM_SWEEP=1``)
     - 384 drawn elements
     - ``make unit-long``
   * - The full build's tenant tests other than fault_containment,
       large_job_waiting of both builds, and the long forms with their
       throughput targets
     - the short forms of the small build
     - ``make tenants``
   * - The agt_strm and agt_ntt rate benches
     - the other agt_strm and agt_ntt unit tests, and ntt_rate at N = 2^12
     - ``make strm-rate``, ``make ntt-rate``
   * - The rate measurements of whole jobs
     - none
     - ``make alu-rate``, ``make ksw-rate``, ``make uc1-rate``
   * - KEYSWITCH at N = 2^16 with 48 limbs
     - none
     - ``make ksw-largest``
   * - The mutant table's rows outside CI's 30
     - the 30 rows of section Mutants in CI
     - ``make mutants``, ``make mutants-all``
   * - Elaboration of the full and reduced builds
     - ``make elab-small``
     - ``make elab-full``, ``make elab-reduced``
