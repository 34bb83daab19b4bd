Verification plan
=================

The block is checked against one transaction-level reference model, written
from the interface specification alone. The model lives in ``dv/model`` as the
Python package ``agt_model``. It holds the memory image, the descriptor and
status formats, the register map with its refusal rules, the parameter slots
with their active and shadow copies, epochs, reference counts and commits, the
rings with HEAD and TAIL, and the job semantics of NTT and INTT with the
dispatch checks in their order of precedence. Transforms run on NumPy
``uint64`` arrays with every 36-bit product split into 18-bit halves, so an
N = 2^16 transform of 48 limbs takes a few seconds.

The top-level testbench wraps ``agt_top`` in ``dv/tb/agt_tb_top.sv``, which
only flattens the struct ports into the signal names that cocotbext-axi and
cocotbext-apb expect. Every AXI port gets a memory responder built from
cocotbext-axi's channel models. All ports share one memory image, as the block
sees one address space. The testbench compares everything it can see against
the model:

* every status word when its B response is sent, including code, cause and
  epoch;
* every register read at quiescent points, and PSLVERR of every access;
* ``ctx_irq_o`` and ``global_irq_o`` against the model's interrupt state;
* the whole memory image at the end of each test, so a write outside the
  destinations and status words is found. Destinations of killed jobs and of
  jobs cut by a reset are excluded, because the specification leaves them
  undefined.

The responders also check the AXI rules of the specification on every
request: burst shape and alignment, port selection by address bits [11:10],
zero ``lock``, ``cache``, ``prot`` and ``qos``, write strobes, WLAST, no
read ID reused while outstanding, at most 32 reads and 32 writes outstanding
per port, and no read issued over a range whose write still waits for its B
response. While ``rst_ni`` is low and for the two synchronizer edges after its
release, PREADY and every AXI valid must stay low.

Memory timing
-------------

Each test picks a memory profile. The random profile gives every burst a
latency drawn from 1 to 200 cycles, returns read bursts out of order with
their beats interleaved, and stalls every ready and valid of the memory side
with probability 0.3 per cycle. The fixed profile gives every burst the same
latency with no stalls. Latency is counted from the request handshake to the
first beat that is offered, so 32 bursts in flight overlap their latencies.
The write response is held back at least until the last data beat.

Tests
-----

The tests are in ``dv/tests/top_tests.py``. Four pytest files per build
(``test_top_<build>_control.py``, ``_degree.py``, ``_data.py`` and
``_commit.py``) share one Verilator build per build and run each test in its own simulator process, so
pytest-xdist can spread them over cores. Tests run from random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``) with assertions on and
fixed seeds. Each test has a watchdog in simulated time.

The unit testbenches of agt_alu, agt_bconv, agt_perm_auto and agt_ntt share
one scaffold in ``dv/unit/common``. The module agt_spad_host places the unit as
client 0 of a real agt_spad, with the testbench port as client 1, and holds
reset until the first clock edge. ``unit_bench.py`` builds and runs each bench
and provides the clock, reset, cycle count, watchdog, completion records, row
reads and writes on the testbench port, and random backpressure.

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
       first by a rebind during the first job, then by a commit of a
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
       data B and before that status B, and SLOT_COMMIT, EPOCH and the
       active N agree with the model meanwhile. A one-limb ADD of another
       context queued behind the commit runs under the new epoch, and a
       second commit written at once waits for that job only.
   * - kill_contexts
     - random
     - Kill of an idle context and of one with a running job and a queued
       one: status KILLED, a TAIL write during the kill refused, HEAD, TAIL
       and ENABLE zero, IRQ, then the next job of each context exact.
   * - stale_prefetch
     - random
     - In each prefetch mode, a job reads a buffer, the next job writes the
       buffer right after it, and a third job reads that one. The third
       job's result must come from the second job's output. The ring of four
       entries wraps around.
   * - status_write_error
     - random
     - SLVERR on the status write-back of a done job, which faults the
       context with cause STATUS and consumes the descriptor, and on the
       status write-back of a killed job, which still ends the kill. Each
       context's next job is exact.
   * - ntt_rate
     - fixed 200
     - Forward and inverse jobs timed from the doorbell write to the status
       write. It prints ``NTT_RATE_TOP`` lines and fails only on a wrong
       result. ``test_ntt_rate_target`` asserts the 90% target and is marked
       as an expected failure until the target is shown.

``make test`` runs ntt_rate at N = 2^12 with two limbs. With
``AGT_NTT_RATE=1`` it runs at the build's largest N with eight limbs (or
``AGT_NTT_RATE_LIMBS``), and adds a forward job of six limbs. ``make
ntt-rate`` runs it with eight and with 48 limbs. The difference between the two forward jobs gives the rate per
limb without the job's fill and drain, printed as ``dir=fwd-per-limb``.

The model has its own tests in ``dv/model/test_model.py``. They compare the
NTT with galois's NTT over GF(q) at every N from 2^12 to 2^16 (with the
negacyclic twist and the bit reversal applied in the test, and ψ chosen so that
ψ^2 is galois's primitive N-th root), check that INTT inverts NTT, and check
the limb packing, the descriptor format, the register refusals, the commit
rules and the fault precedence.

Element-wise, automorphism and conversion jobs
----------------------------------------------

The model runs ADD, SUB, MUL, MAC, AUTOMORPHISM, RESCALE, MODSWITCH and BCONV
as the interface specification defines them, with every job check of the Job
checks table in its order of precedence, including the BCONV working set and
operand overlap rules.
RESCALE, MODSWITCH and BCONV take their constants from the table in the
model's memory image, as the block does, so a wrong table gives the same
wrong result in both. ``agt_model.host`` builds the tables from a parameter
set the way software would (``rescale_table`` and ``bconv_table``). The model
also decides READ and WRITE faults. A job whose operand meets an error range
of the memory ends with that cause and the erroneous block as FAULT_ADDR, and
its destination is left out of the memory comparison, since the
specification does not say what a job that faults in mid-stream has written.

We do not trust the model's formulas for these jobs on their own, so
``dv/model/ops_check.py`` checks results in a different way:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Job
     - Independent check
   * - RESCALE
     - The source is rebuilt as one big integer a per coefficient by Garner's
       mixed-radix method, and every output residue must equal
       round(a/r) = floor((2a + r)/2r) modulo its q_i.
   * - MODSWITCH
     - From the output's own CRT value c, w = a - c·r is centred modulo the
       source's Q. It must be a multiple of t, congruent to a modulo r and
       at most t·(r - 1)/2 in magnitude, (a - w)/r must be exact, and the
       result must be congruent to a·r^-1 modulo t. These conditions allow
       exactly one w. Evaluation-domain results of both jobs are taken back
       with the model's INTT, which the model tests compare with galois.
   * - BCONV
     - u = (z_j - x)·Q'^-1 mod p_j must be below l and the same for every
       output limb j, with x the source's CRT value.
   * - AUTOMORPHISM
     - In the coefficient domain the result must match the index rule,
       written out one coefficient at a time, and b(ζ) = a(ζ^g) must hold at
       every root ζ = ψ^(2j+1), with both sides taken through galois's NTT.
       In the evaluation domain the result must equal galois's NTT of the
       coefficient-domain result.
   * - ADD, SUB, MUL, MAC
     - Sampled coefficients against Python integers, and q - 1 squared is 1.

``dv/model/test_model_ops.py`` runs these checks on the model at N = 2^12
and 2^13, rescale and mod-switch in both domains with the centred-remainder
edges 0, h, h + 1 and r - 1, and BCONV with shifted source and destination
ranges. It also checks every row of the Job checks table, that every source
count up to 48 passes CAPACITY at the largest N of each build, the working set
formula with and without slices, and that a MODSWITCH of 48 limbs and a BCONV of 19 limbs at N = 2^16 run in a
few seconds.

The top-level tests of these jobs are in ``dv/tests/ops_tests.py``. Each is a
plan of phases. A phase binds contexts, submits jobs of several contexts at
once, waits for them with a watchdog in cycles, clears any fault so the job
behind it runs, and then checks each job's status against the outcome the
test intends and the destination against the independent check. The design
is compared with the model as in every other top-level test. The same plans
also run on the model alone (``test_plan_on_model``), which checks the
intended outcomes and the independent checks without a simulator. Four pytest
files per build (``test_top_<build>_ops_alu.py``, ``_auto.py``, ``_conv.py``
and ``_faults.py``) share the build's Verilator model. Every plan uses the
random memory profile.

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
       over ADDR0, MUL writing over ADDR1, and q - 1 squared at the largest
       N and the largest modulus.
   * - auto_coefficient, auto_evaluation
     - g = 1, 5, 25, 5^7, 5^(N/4 + 3) and 2N - 1 at N = 2^12, two of them at
       every other N, with one and two limbs on two contexts, and
       conjugation and 5^5 at the slot's Q + P limbs. The N = 2^12 results
       get the independent check.
   * - rescale_both_domains, modswitch_both_domains
     - Both domains at every N with two and three limbs, and at the slot's Q
       at N = 2^12 with the q - 1 coefficient, the evaluation-domain job in
       place. Results up to N = 2^13 get the independent check.
   * - bconv_shapes
     - Three source and destination ranges at every N with one and two
       source limbs, the build's Q source limbs (48 full, 24 small) into 8
       at the largest N in slices of 16 with the q - 1 coefficient, and 48
       source limbs (44 in the small build) at N = 2^12, the last two with
       the independent check.
   * - ops_field_faults
     - FIELD for RESCALE of one limb, MODSWITCH above the slot's Q, ADD above
       Q + P, even g, g = 2N + 1 and FLAGS 2 on AUTOMORPHISM, and overlapping
       BCONV ranges. FIELD for a sliced BCONV of 20 limbs whose destination
       meets its source or its table. ALIGN
       for a misaligned ADDR1 of ADD, RESCALE and BCONV, with FAULT_ADDR.
       Each fault is followed by an exact job after CLEAR_FAULT, while
       another context runs its own jobs.
   * - ops_data_errors
     - SLVERR on one block of each operand stream: NTT source, ADD ADDR0,
       MUL ADDR1, the MAC accumulator, the RESCALE table, the BCONV source
       and table, the AUTOMORPHISM source. SLVERR on a destination block of
       INTT, SUB, BCONV, MODSWITCH and AUTOMORPHISM. Each gives READ or
       WRITE with the block address in FAULT_ADDR while another context's
       jobs stay exact, and the same job then runs again exactly.

Faults at the end of a job, table factors and stop time
--------------------------------------------------------

``dv/tests/fault_tests.py`` runs from ``test_top_<build>_faults.py``. The
Both builds run every test below.
The ECC tests use a testbench hook that counts the reads one scratchpad read
client makes for the armed context's job and flips two bits of the bank 0
word of a chosen read in its handshake cycle.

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
     - The same for the last read of the last task of agt_ntt (INTT),
       agt_alu (MUL), agt_bconv (BCONV) and agt_perm_auto (conjugation).
       Both tests also pass on the RTL before the sequencer waited for
       ``busy_o`` (small build), because every unit completes a task well
       over the five cycles an ECC fault takes after its last read. The wait
       makes that order hold by design, and agt_cmd_seq asserts that no job
       ends while its slot is busy.
   * - factor_bconv
     - BCONV with a conversion factor equal to its modulus, one at
       2^36 - 1, and one in the second group of five outputs. Each ends
       with FIELD and is followed by the same job with the right table,
       exact, beside another context's jobs.
   * - factor_keyswitch
     - KEYSWITCH (N = 2^12, Q = 6, K = 3, α = 2, l = 4) with a ModUp factor
       of digit 0 to the first special limb at its modulus, and one with a
       ModDown factor at q_0. Each ends with FIELD and is followed by an
       exact KEYSWITCH that passes the decryption check.
   * - prefetch_key_limbs
     - A KEYSWITCH with l = 4 below Q = 6 whose key limbs l to Q - 1 and
       unused digits answer SLVERR, adaptive and degree one. The job must
       end done and exact, and every read must lie inside one of its
       operands. The reads of those blocks are printed as
       ``PREFETCH_UNREAD_KEY`` lines: 6 bursts adaptive and 4 at degree one
       in the small build, 3 and 5 in the full build.
   * - checked_no_workspace
     - KEYSWITCH jobs that fail FIELD (l above Q, α above K), ALIGN and the
       overlap check, with the workspace filled beforehand. None may read or
       write any of its operands, the memory must match the model, and an
       exact KEYSWITCH follows.
   * - stop_bound_bconv
     - A BCONV of 19 source limbs into 8 at the largest N, killed as soon as
       agt_bconv holds both of its conversion groups, at 200-cycle memory
       latency. The cycles from the kill to the status write must stay within
       the Interface specification's stop bound and are printed as a
       ``STOP_BOUND`` line (38,984 cycles against 118,856 in the small
       build at N = 2^14, and 38,984 against 166,088 in the full build at
       N = 2^16, where a limb has as many rows). The same job then runs exactly.

``dv/unit/strm/strm_evict_tests.py`` (``test_strm_evict.py``, both builds)
fills a port's 32 read slots with landed, unclaimed prefetches of one job,
then starts a load of another job whose first block misses on that port. Its
stream has nothing ahead of that block, so it reads the evicted slot as soon
as the slot is reported landed, and its rows must hold the new block. A load
whose bursts the memory holds takes the port's remaining slots first. With the
read port's landed output reporting the slot in allocate as landed, the small
build's run stops at the read port's assertion against an unpacker read of a
slot that has not landed, while the full build's run passes, so only the small
build reproduces that race.

Key switching jobs
------------------

``dv/tests/ksw_tests.py`` runs KEYSWITCH on both builds from
``test_top_<build>_ops_ksw.py`` against the block model. The tests generate
the secret keys and the switching key themselves, and every KEYSWITCH that
completes is also checked by decryption: (d0 + d1·s') - c·s must lie within
the noise bound of hybrid key switching, by big-integer CRT. That check
catches an error that the model and the RTL share.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - ksw_digits
     - dnum 1 to 4 at N = 2^12 with l = Q on two contexts, behind and in
       front of a third context's jobs
   * - ksw_levels
     - l below Q with a short last digit and one short digit, ADDR2 = ADDR0
       and ADDR3 = ADDR0 (full build in ``make ksw-long`` only)
   * - ksw_sliced
     - ALPHA = K = 24 at the largest N of the build, so the special limbs
       convert in slices, while a context runs NTT jobs (full build in
       ``make ksw-long`` only)
   * - ksw_field_faults
     - every FIELD rule, ALIGN of each address, each forbidden overlap in
       both directions, touching ranges that pass, and the order of the
       checks. Its last job is a KEYSWITCH with l = 4 below Q = 6 that must
       complete, so the full build's default set runs l below Q too
   * - ksw_kill, ksw_key_error
     - a kill and an SLVERR on a key block in mid job while another context
       runs NTT, ADD and MUL jobs, which must stay exact (ksw_kill of the
       small build per landing, the others in ``make ksw-long``)
   * - ksw_own_key_error
     - an SLVERR on a block of key limb (0, 1, 0), which only the own-limb
       MAC of the second ModDown reads, beside the same jobs. The KEYSWITCH
       must end with READ and the block in FAULT_ADDR, and then run exactly
       (small build)
   * - ksw_work_write_error, ksw_ecc_error, ksw_bounds_error
     - an SLVERR on a workspace store, a double-bit error in a stored
       scratchpad word and an emptied partition, each injected twice on
       entry to a phase of agt_ksw (see below) while another context keeps
       its ring filled with NTT, ADD and MUL jobs. The KEYSWITCH must end with
       WRITE (FAULT_ADDR the block), ECC or BOUNDS, the other context's jobs
       and all memory outside the job's destinations and workspace must
       match the model, and the same KEYSWITCH must then run exactly. The
       other context's result blocks per cycle are printed against a clean
       run as ``KSW_MID_FAULT`` lines (both builds in ``make ksw-long``
       only)
   * - ksw_largest_dnum1, ksw_largest_dnum2
     - N = 2^16 and l = Q = 48 at dnum 1 (α = K = 48) and dnum 2 (α = K =
       24), both converted in slices, against the model and the decryption
       check. They take hours, so ``test_top_full_ksw_largest.py`` holds
       them only with ``AGT_KSW_LARGEST=1``. Each writes the cycle and wall
       time of every phase it enters to ``<name>_phases.txt`` in the build
       folder, so a run that is cut short still shows how far it got

Neither largest shape has finished on the RTL yet. On a shared machine the
testbench ran at about 320 cycles a second. The dnum 1 job took 660,000 and
781,000 cycles for the first two of its three DOUT slices and was stopped in
the third, at 1.66 million cycles after 88 minutes, so one whole job takes
several hours.

The mid-job faults are timed by the testbench probe ``ksw_phase`` of
agt_ksw's phase register. At the shape N = 2^12, Q = l = 4, α = K = 2 they
land on entry to these phases.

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

We expect WRITE for the workspace store because the streaming form stores
every accumulator limb it updates through a pass write stream, as the Key
switching document describes.
The interface specification lets the job keep accumulators elsewhere, so a
design that never stores those blocks would fail this test without breaking
the specification.

The faults that the review of the streaming schedule found (T1 to T7 in the
Design review document) have four tests of their own. They look only at the
ports and registers, so they hold for any schedule that keeps the
specification, and they time each event from the AXI requests the memory
accepts rather than from a cycle count or the phase probe. Each runs the
KEYSWITCH of ksw_kill (N = 2^12, l = Q = 4, α = K = 2, two digits) at a fixed
200-cycle latency, and each KEYSWITCH that completes gets the model and the
decryption check.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - ksw_late_accumulator
     - T1. The memory answers the first four blocks of every workspace limb
       1,000 cycles late, so a pass that reads an accumulator back waits for
       it while the key reads land. The job must end done and exact, and at
       least one read must have been delayed.
   * - ksw_beside_ntt
     - T2. Every other job slot gets a context that keeps its ring filled
       with NTT jobs (three in the full build, one in the small build). Their
       result blocks per cycle over 30,000 cycles alone and over the
       KEYSWITCH are printed as ``KSW_BESIDE_NTT`` lines. Every job must match
       the model, and agt_strm's slot limit assertions are on.
   * - ksw_kill_alu_wait
     - T3. The kill lands at the first read of a workspace block, the start
       of the first pass that reads an accumulator back, and an ADD of
       another context is submitted in the same cycle. The ADD's time from
       doorbell to status write, less its time on an idle block, must stay
       within four agt_alu tasks at the largest N (8448 cycles in both
       builds), and the kill's status write must follow within the stop
       bound of the Interface specification (KEYSWITCH at N = 2^12 plus 200
       cycles of latency and 512).
   * - ksw_kill_transform
     - T7. Two kills in mid-transform while another context streams NTT,
       ADD and MUL jobs: half a limb transform after the first read of digit
       1's last source block has had its latency (the inverse transforms),
       and half a limb transform after the first read of digit 1's key past
       the 16 blocks a prefetch from digit 0 can reach (the forward
       transforms of its first outputs). Each kill must end within the stop
       bound with no request of the job's operands more than 16 cycles after
       the kill write, and the same KEYSWITCH must then run exactly.
   * - ksw_phase_overlap
     - Phase steps of the Key switching document. One KEYSWITCH at N = 2^12,
       l = Q = 8, α = K = 4 and 200-cycle latency, exact against the model.
       The workspace writes whose B arrives after the phase probe shows DIN
       of digit 1 (up to DOUT of digit 1) and after it shows the first MIN
       (up to the job's end) must add up to at least two limbs each, so DIN
       and MIN start behind the last conversion of the DOUT before them and
       not behind its last pass. The small build measured 13.3 and 8 limbs.
   * - ksw_sliced_late_inputs
     - ``make ksw-long`` only. The shape of ksw_sliced_long (N = 2^14,
       l = Q = α = K = 20, a digit in two input slices) with every read of
       the second slice's source limbs answered 20,000 cycles late, so the
       DOUT of the first slice has drained long before the second slice's
       inputs are scaled. DOUT of the second slice must wait for its whole
       DIN, and the job must be exact with the decryption check.

In the small build (``python3 -m pytest -p no:xdist -s`` on these four tests
of ``dv/tests/test_top_small_ops_ksw.py``), the late accumulator job took
60,496 cycles with 99 reads delayed. The ADD waited 373 cycles against 8448
and the kill's status write came 550 cycles after it against 36,936. The NTT
context lost 25.0% of its result blocks per cycle beside the KEYSWITCH (0.0120
alone, 0.0090 beside). The kills in the inverse and forward transforms
stopped in 1219 and 534 cycles. The full build runs all four in ``make
ksw-long``. There the three NTT
contexts lost 22.5%, 19.6% and 20.8% beside a KEYSWITCH of 28,247 cycles
(0.0222 to 0.0225 result blocks per cycle alone, 0.0172 to 0.0178 beside).
Its long forms (``AGT_KSW_LONG=1``) took 30,128 cycles for the late
accumulator job with 98 reads delayed, an ADD wait of 38 cycles and a stop
of 268 cycles against 24,520, and stops of 455 and 177 cycles in the
transforms.

``make ksw-rate`` runs one KEYSWITCH per build at 200-cycle latency and
reports its cycles, the multiplier utilization defined in the Architecture
document's budgets, the cycles of each phase from the testbench probe of
agt_ksw's phase register, and prefetch efficiency from counters of
prefetched and claimed blocks at the testbench top. It then runs the same
job again while another context keeps its ring filled with NTT jobs, and
reports the same figures against the budget with that context streaming
(``ksw_budget.py --other-streams 1``) together with the NTT context's result
blocks per cycle alone and beside the job. Only the full build's job alone
is held to a target, by a test of its own. For each run the probe's phases are also gathered into the
budget's phases (TABLE, DIN and DOUT of digit j as digit j, MIN and
MOUT of component c as ModDown) and printed beside the budget's cycles. The
largest degree of a prefetch table hit, from the probe ``pf_degree_max``,
is printed with whether it reached the cap of 16, and a degree above 16
fails the test. The specification gives no counter of table entries, so
no test can see an entry retire except through the reads it would issue.

``make ksw-rate`` ran the full build at the target shape (N = 2^16, l = Q = 48,
α = K = 16) and the small build at N = 2^14, l = Q = 24, α = K = 8, both on
the streaming form and at 200-cycle latency. The budget columns are
``ksw_budget.py`` at the measured unit rates, with ``--other-streams 1`` for
the runs beside NTT jobs. The small build was run on the present RTL, the full
build on the streaming form before the cap change of review row V1, which left
the small build's cycle count as it was. ``test_ksw_utilization_target`` of
the full build reads the report and fails below 70%, and it is listed as an
expected failure.

.. list-table:: ``make ksw-rate``, streaming form
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run
     - Cycles
     - Utilization
     - Budget
     - Prefetch claimed of issued
   * - Full, alone
     - 1,834,673
     - 59.8%
     - 1,466,407, 74.8%
     - 143,593 of 143,619 (100.0%)
   * - Full, one context with NTT jobs beside it
     - 1,874,786
     - 58.5%
     - 1,533,547, 71.5%
     - 149,217 of 149,318 (99.9%)
   * - Small, alone
     - 880,490
     - 42.2%
     - 754,546, 49.3%
     - 16,300 of 16,422 (99.3%)
   * - Small, one context with NTT jobs beside it
     - 965,692
     - 38.5%
     - 791,009, 47.0%
     - 16,269 of 16,376 (99.3%)

The largest degree of a table hit reached its cap of 16 in every run. The NTT
context moved 0.0225 result blocks per cycle alone and 0.0042 beside the
KEYSWITCH in the full build, a loss of 81.3%, and 0.0117 and 0.0030 in the
small build, a loss of 74.4%. Gathered into the budget's phases, the runs took
the following cycles.

.. list-table:: Phases of the streaming form against the budget, alone and beside NTT jobs
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Phase
     - Full alone (budget)
     - Full beside (budget)
     - Small alone (budget)
     - Small beside (budget)
   * - Digit 0
     - 374,559 (359,717)
     - 380,504 (359,717)
     - 175,013 (158,952)
     - 182,177 (156,957)
   * - Digit 1
     - 430,813 (293,324)
     - 439,394 (308,039)
     - 220,180 (147,169)
     - 248,947 (160,813)
   * - Digit 2
     - 431,548 (306,990)
     - 439,633 (327,123)
     - 219,994 (178,327)
     - 249,259 (185,043)
   * - ModDown 0
     - 298,757 (284,016)
     - 307,446 (299,144)
     - 132,532 (146,937)
     - 142,802 (151,803)
   * - ModDown 1
     - 298,760 (222,361)
     - 307,573 (239,525)
     - 132,535 (123,162)
     - 142,213 (136,394)

Once agt_ksw stepped the phases by dependency, ``make ksw-rate`` ran the job
alone again in both builds (the full build on commit 18cbe00, the small one
on 9bcb102, whose RTL is the same). The fix of row D5 of the Design review
for a pass granted in the cycle of a phase step came after these runs and was
not measured. The runs beside NTT jobs were stopped before their end and have
no figures on this RTL. The budget columns give
the streaming schedule and, in parentheses, the RTL's form (``ksw_budget.py
--form rtl``).

.. list-table:: ``make ksw-rate``, phases stepped by dependency, job alone
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Build
     - Cycles
     - Utilization
     - Budget (RTL form)
     - Prefetch claimed of issued
   * - Full
     - 1,799,114
     - 60.9%
     - 74.8% (62.8%)
     - 136,161 of 136,197 (100.0%)
   * - Small
     - 832,026
     - 44.7%
     - 49.3% (43.7%)
     - 13,226 of 13,337 (99.2%)

The largest degree of a table hit reached its cap of 16 in both runs. The
phases are given in the Key switching document, section Measured rate.

Digit overlap, in-place ModDown and concurrent key switches
-----------------------------------------------------------
When the sequencer lets the next digit's inputs load while the passes of the
digit before still drain, a kill or a fault can meet two phases in flight.
``dv/tests/ksw_overlap_tests.py`` runs from ``test_top_<build>_ksw_overlap.py``
and looks only at the ports. A KEYSWITCH of N = 2^12, Q = l = 6, K = 3 and
α = 2 (three digits) runs on one context while another keeps its ring filled
with NTT, ADD and MUL jobs, at a fixed 200-cycle latency.
The trigger is taken from the AXI read addresses. Every pass of digit j reads a
key limb of an extended limb outside the digit, and with l = Q the job reads
every such block, so digit j still reads keys while one of those blocks has not
been requested or is outstanding at the memory. A source read of digit j + 1 at
least 16 blocks into that digit cannot be a prefetch of digit j. A clean run
records which of digit j + 1's source reads came while digit j still read keys,
and the struck run hits the middle one of them. Where none did, as when the
phases run one after the other, the strike falls back to the first source read
of digit j + 1, and the test prints ``overlap=0``. A strike point that the clean
run found inside the overlap must still be inside it in the struck run, or the
test fails.
.. list-table::
   :widths: 22 78
   * - Test
     - What it runs
   * - ksw_overlap_kill, ksw_overlap_key_error
     - A kill at the strike point, or an SLVERR on the last key read of digit
       j that is outstanding there (with no overlap, on a key block of digit
       j + 1 past the prefetch reach). Status KILLED or READ with that block in
       FAULT_ADDR, the status write within the stop bound of the Interface
       specification (KEYSWITCH at N = 2^12 plus 200 and 512), counted from
       the kill write or from the first erroneous beat, no read or
       write of the job's operands outstanding at the status write or issued
       after it, no request of a killed job's operands 16 cycles after the
       kill write, a BCONV of the largest partition on a third context, and the
       same KEYSWITCH on a new source exact against the model and decrypted.
       Digit 2 beside digit 1's MAC passes, and with ``AGT_KSW_LONG=1`` digit 1
       beside digit 0 as well
   * - ksw_in_place_moddown
     - ADDR2 or ADDR3 equal to ADDR0 at dnum 1 to 4, l = Q and l below Q, on
       a workspace of random words, two contexts at a time beside a third.
       Then ADDR2 = ADDR3 = ADDR0, which faults FIELD and writes nothing, an
       exact in-place job on the same context, and a destination one limb past
       the source, which must end done and leave everything but both
       destinations and the workspace as it was
   * - ksw_two_at_once
     - Two KEYSWITCH jobs of different contexts and slots submitted together
       (dnum 3 with dnum 4, dnum 2 with dnum 2), each exact and decrypted.
       Their operand requests must overlap in time. The full build adds a
       third context's jobs, and ``AGT_KSW_LONG=1`` a pair at N = 2^13 and
       2^12
The small build runs all four in ``make test`` and the full build in ``make
ksw-long``.
On the RTL that steps phases by dependency (commit 9bcb102), 20 of digit 2's
40 source reads past the prefetch reach came while digit 1 still read keys, in
both builds. The kill at the middle one stopped in 772 cycles in the small
build and 328 in the full build, against stop bounds of 36,936 and 24,520, and
the key read error in 688 and 351 cycles. The two key switches of
ksw_two_at_once shared 132,622 and 66,190 cycles of operand requests in the
small build and 44,172 and 19,916 in the full build. On the phase-barrier form
before it no source read overlapped, and the kill at the first source read of
digit 2 stopped in 341 cycles (small) and 229 (full), and the key read error in
1,454 cycles (small).

Strikes at slices, in place and beside a second key switch
----------------------------------------------------------
``dv/tests/ksw_strike_tests.py`` runs from ``test_top_<build>_ksw_strike.py``
and strikes a KEYSWITCH where the overlap tests above do not: at a slice
boundary, in the last ModDown run in place, beside a second context's
KEYSWITCH, with the special-limb writes held at the B channel, at dnum 4 and
with l below Q. Each test runs one KEYSWITCH on context 1 at a fixed 200-cycle
latency, beside context 2's stream of NTT, ADD and MUL jobs or, in the
beside tests, context 2's own KEYSWITCH (N = 2^12, Q = l = 8, K = 2, α = 2)
on another job slot. The strike point is taken from the AXI addresses of a
clean run, which must itself end done, exact and decrypted, and the struck
run kills the job there or answers SLVERR to the latest outstanding key read
of the job that has sent no beat (to the next key block of the clean run's
order if none is outstanding). Where the clean run has no point where the test
aims, the strike falls back to the first point of the kind named below, and
the test prints ``aimed=0``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Shape and strike point
   * - ksw_strike_slice_kill, ksw_strike_slice_key_error
     - The build's largest N, Q = K = α = l = 20, one digit of 20 limbs, which
       converts in two input slices of 10 because a slice takes at most 18.
       The middle one of the first reads of the second slice's source blocks
       (past the 16-block prefetch reach) that came while a key read or a
       workspace read or write of the job was outstanding
   * - ksw_strike_in_place_kill
     - N = 2^12, Q = l = 6, K = 3, α = 2 with ADDR2 = ADDR0, so the ModDown of
       component 0 runs last and writes over the source. The middle one of
       the writes of ADDR2 issued once at least one destination limb had
       every block written and before the last one had
   * - ksw_strike_beside_kill, ksw_strike_beside_key_error
     - The three-digit shape of ksw_overlap_kill at the same point (digit 2's
       source beside digit 1's key reads), while context 2's KEYSWITCH runs.
       That job must still be in flight at the strike, end done and be exact
       and decrypted
   * - ksw_strike_held_kill, ksw_strike_held_key_error
     - The build's largest N, Q = l = α = 2 and K = 20, more special limbs
       than a slice takes. Every write of the last digit to the special limbs
       of the first ModDown's accumulator (taken at workspace limbs l to
       l + K - 1) gets 3,000 cycles of extra B latency, in every run. The
       last of those writes, when MIN of that component is due, aimed while an
       earlier one still waits for its B response
   * - ksw_strike_dnum4_kill, ksw_strike_dnum4_key_error
     - N = 2^12, Q = l = 8, K = 2, α = 2 (four digits), digit 3's source
       beside digit 2's key reads, as in ksw_overlap_kill
   * - ksw_strike_levels_kill, ksw_strike_levels_key_error
     - N = 2^12, Q = 6, l = 5, K = 3, α = 2, digit 2 (one limb) beside digit
       1's key reads

After the strike each test checks what ksw_overlap_kill checks: status
KILLED, or FAULT with cause READ and the failed block in FAULT_ADDR, the
status write within the stop bound (the Interface specification's KEYSWITCH
row at the job's N, plus 200 cycles of latency and 512, and the 3,000 cycles
of the hold in the held tests), no read or write of the job's operands
outstanding at the status write or issued after it, no request of a killed
job's operands 16 cycles after the kill write, the registers of the context
and slot, a BCONV of the largest partition on context 3 and the same
KEYSWITCH on a new source exact and decrypted. Right after the status the
whole memory must match the model outside the job's destinations and
workspace and outside the other contexts' rings and jobs in flight, so the
in-place test allows the killed job to change its source only because ADDR2
lies on it.
``test_plan_on_model`` runs each shape's KEYSWITCH on the model alone with the
decryption check, so the layouts of the long forms are checked in CI too.
The small build runs four of them in ``make test``, the kill in place, the
kill beside the other KEYSWITCH, the key read error at dnum 4 and the kill
with l below Q, so that each case and each kind of strike is run on every
landing. The other three small-build tests, the slice and held tests of both
builds and every test of the full build are long forms of ``make ksw-long``.

On the RTL of commit 95f097a all seven tests of ``make test`` passed on the
small build. Every strike landed where it aimed. The status write came 756
cycles after the kill in place (77,133-cycle clean run, strike at the 63rd of
108 writes of ADDR2),
1,597 and 1,422 cycles after the kill and the key read error beside the other
context's KEYSWITCH (124,462 cycles with both jobs), 546 and 396 at dnum 4
(108,271 cycles) and 1,223 and 2,074 with l below Q (69,918 cycles), against
the stop bound of 36,936. On the full build the same seven tests passed. The
kill in place stopped in 221 cycles, the kill and key read error beside the
other KEYSWITCH in 536 and 539, at dnum 4 in 281 and 433, and with l below Q
in 532 and 509, against 24,520. The slice and held tests have not been run
on either build.
KEYSWITCH schedule tests
------------------------
``dv/tests/ksw_sched_tests.py`` runs from ``test_top_<build>_ksw_sched.py``
and checks the shapes and operand placements where a change of the KEYSWITCH
schedule is most likely to break, every result against the model and, where
the job ends done with defined destinations, by decryption. Each plan also
runs on the model alone (``test_plan_on_model``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it runs
   * - ksw_single_digit
     - One digit (ceil(l/α) = 1) at dnum 1 to 4 and N = 2^12 and 2^13, with
       l = Q, l = α and l below α, α = K = 1, ADDR2 or ADDR3 equal to ADDR0,
       and the source read from key polynomial (0, 0), which passes the
       overlap check because both are only read. Two contexts at a time beside
       a third context's jobs, on a workspace of random words
   * - ksw_sliced_single
     - One digit above the slicing limit at the build's largest N (Q = K =
       α = 20, l = 3) with ADDR3 = ADDR0
   * - ksw_sched_in_place
     - ADDR2 or ADDR3 equal to ADDR0 at one to four digits. Then the partial
       overlaps the specification allows (a destination ending on source limb
       0, starting in the source's last block or on limb 2, one block past
       ADDR0 with the other destination below it), each of which must end done
       and leave everything outside both destinations and the workspace
       unchanged, followed on the same context by an exact in-place job. Then,
       with a destination at the source, a second destination, the workspace,
       the key or the table overlapping it, each of which faults FIELD with
       FAULT_ADDR zero and writes nothing, and the context's next job
   * - ksw_sched_two_at_once
     - Two KEYSWITCH jobs of different contexts and slots at once, one of
       them in place, under random latency of 1 to 200 cycles with 30% stalls
       and then 50 to 400 cycles with 50% stalls on every channel. Their
       operand requests must overlap in time
   * - ksw_random_shapes
     - Two phases of two random shapes (dnum 1 to 4, α 1 to 4, K from α to 5,
       any l, N = 2^12 or 2^13, a destination at the source in half of them),
       each phase under a drawn memory profile. ``AGT_KSW_SEED`` sets the
       draw (7301 by default), which the test prints as ``KSW_RANDOM``.
       ``AGT_KSW_LONG=1`` draws four phases and a sliced shape at the largest N
   * - ksw_moddown_kill, ksw_moddown_read_errors, ksw_moddown_single_digit
     - The KEYSWITCH of N = 2^12, Q = l = 6, K = 3 and α = 2 beside another
       context's stream at 200 cycles of latency, and for the last test one
       digit of Q = K = α = l = 4 with ADDR2 = ADDR0, whose ModDown of
       component 1 runs first. The first ModDown is taken to start at the
       first write of its destination, or earlier at a read of a special limb
       of its accumulator's workspace limbs after every digit has written it. A kill strikes while the last digit's key reads
       still go after that mark, and an SLVERR hits the first read of a
       source block and of a key block after it. Where the clean run has no
       such request, the strike falls back to the mark or to the last such
       read before it, and the test prints ``aimed=0``. The checks after the
       strike are those of ksw_overlap_kill, with the job's source, table and
       key compared with the model right after its status

The small build runs all of them in ``make test`` except ksw_sliced_single,
which is a long form of ``make ksw-long``, as is every test of the full build.
A source read inside ModDown exists only on a schedule that adds the own-limb
products there. On the schedule of this tree every source limb is read in the
digit phases, so the source read error falls back to the last source read.
``MODDOWN_READS_SOURCE`` in the test file is set once the Interface
specification has ModDown read the source, and the source and key strikes
must then land in ModDown.

On the small build of this tree, the three-digit clean run (85,024 cycles)
had 942 requests after the ModDown mark, a read of accumulator 0's special
limbs, 443 of them while the last digit's key reads still went, 127 first key
reads and no source read. The kill stopped in 1,426 cycles, the key read error
in 3,688 and the source read error, at the last source read before the mark,
in 948, against the stop bound of 36,936. The one-digit run (37,128 cycles)
had no source or key read after its mark, so all three strikes fell back, and
stopped in 367 (kill), 1,136 (source) and 310 (key) cycles. The two jobs of
ksw_sched_two_at_once shared 130,010 cycles of operand requests in their first
phase.

Dependency rules of the KEYSWITCH sequencer
-------------------------------------------
``dv/unit/ksw`` checks the tasks and streams that agt_cmd issues for a
KEYSWITCH against ``ksw_rules.py``, which knows the job's shape and operand
addresses and nothing of the schedule. The rules are:
* a task reads a scratchpad buffer only after the last task that wrote it has
  completed, and only if the job wrote it;
* a task writes a buffer only after every task that read it since its last
  write has completed, and after that write has completed;
* a read of a memory range (a load or a read stream) starts only after every
  write of the range has sent its end record, and a workspace limb is never
  read before the job has written it;
* a write of a memory range starts only after every read of it has ended,
  except a read and a write stream taken by the same pass, and no source block
  is read after a destination write over it;
* a pass takes only open streams of one pass's ids, never a stream that
  another pass took or that was discarded, and at most two passes are open;
* nothing is issued or opened after a kill or fault, except a task or opening
  already offered, and at the job end nothing is outstanding or open;
* every key limb of every used digit is read exactly once, no other key limb,
  every destination limb is written exactly once, every table limb is loaded
  once, every source limb is read, and the conversion inputs of every output
  are covered once per digit and twice in ModDown, however they are sliced.
``test_ksw_rules.py`` replays a legal trace of eight shapes through the rules
and ten traces that each break one rule. ``test_ksw_unit.py`` builds agt_cmd
with its stream ports on the harness ``tb_ksw.sv`` and runs the models of
``dv/unit/cmd/cmd_env.py`` around it, with agt_strm's stream openings, discards
and end records added. Units are ready on a random share of cycles and complete
in their own order after random latencies. A read stream's first vector comes
up to 1,500 cycles after its opening (3,000 in ksw_two_slots), and a write
stream's end record up to 400 cycles (2,000) after its pass. The tests run eight
shapes (dnum 1 to 4, l below Q, one-limb digits, in place), two job slots at
once, a sliced shape at the largest N and kills at random points, each followed
by the same job. The bench's cycle watchdog fails a job that stops making
progress. ``make test`` runs ksw_shapes and ksw_kills on the small build, and
``make unit-long`` the other two and the full build. Because agt_ksw steps phases by dependency, a digit's source loads must
also meet an open key stream of an earlier digit at least once, or the bench
never had two digits in flight.
On the RTL that steps phases by dependency, ksw_shapes ran 8 jobs, 1,180 tasks
and 1,086 streams in 302,800 cycles with 15 loads of a phase beside the passes
of the phase before, against 307,290 cycles and none on the phase-barrier
form. There the four kills of ksw_kills ended between 55 and 384 cycles after
the kill, and all four passed on both forms.
``test_ksw_plan`` drives agt_ksw alone through ``tb_ksw_plan.sv`` for ten
shapes. It checks the order of the phases, that every limb of a phase starts
one thread over the phase's slices, that the last digit's DOUT takes the
special limbs first, and ``step_ok_o`` in every cycle against the step rules of
the Key switching document, with one cycle in four showing random levels in
which the bench does not step. The step rules
it checks are those of the Key switching document, so it shows that agt_ksw
keeps them, and test_ksw_unit shows that they keep the dependency rules.
With ``dv/mutants/run.py --test``, test_ksw_plan killed all five mutants M80
to M84 of agt_ksw's step lines, each on a step or thread check, and
test_ksw_unit killed all five mutants M85 to M89 of agt_cmd_seq's: three on
its cycle watchdog and two on agt_cmd_seq's own assertions. Built with
``--no-assert``, the rules found those two alone, as an accumulator read
before the end record of its write and as a load into an input buffer that a
conversion still read.

Use case acceptance
-------------------

``dv/tests/usecase_tests.py`` holds the acceptance tests of relinearization
and rotation and of fault containment, run from
``test_top_<build>_usecases.py``. The first two submit whole job sequences
on one ring, at N = 2^12 with Q = l = 8, α = K = 3 (dnum 3) and 200-cycle
memory latency. Every job is compared with the model as in every other
top-level test. The test also encrypts its own messages under a ternary
secret s that it generates, as software would: c0 = -a·s + Δ·m + e with a
uniform, e at most 4 in magnitude, Δ = 2^30 and message coefficients in
[-8, 8]. The switching keys are built with ``agt_model.keys.make_key`` from
s^2 (relinearization) or s(X^g) (rotation) to s. The result of each
sequence is then decrypted by big-integer CRT. Its phase c0 + c1·s must be
within the key-switch noise bound of the exact phase, and the phase divided
by the scale and rounded must be the expected message. For rotations, the
decoded message's values at the roots ζ^(5^j) must also be the message's
values rotated by k, or conjugated.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it runs
   * - uc1_relinearize
     - MUL, MUL, MAC and MUL form the tensor product (d0, d1, d2) of two
       ciphertexts, KEYSWITCH takes d2 under the relinearization key, and
       two ADD jobs add the result into (d0, d1). The result must decrypt to
       Δ^2 times the negacyclic product of the messages.
   * - uc1_rotate
     - For g = 5^k with k = 1, 2, 7, -1 and -3, and g = 2N - 1, one sequence
       each: AUTOMORPHISM (EVAL) of c0 and c1, KEYSWITCH of the rotated c1
       under the Galois key of g, and ADD of the rotated c0 and the first
       KEYSWITCH output. The result must decrypt to m(X^g).
   * - uc3_key_error, uc3_kill
     - The KEYSWITCH of ksw_kill and ksw_key_error, with the same SLVERR on a
       key block and then one on the middle one of the key blocks that the
       clean run read, or a kill at the same point, a second kill 200 cycles
       after entry to the first DOUT and a third at the read that takes the
       job's key reads past half of the clean run's, while another context
       keeps its ring filled with NTT, ADD and MUL jobs (full build only with
       ``AGT_KSW_LONG=1``). After each, at the job's status write no read or
       write of its operands may be outstanding. After it, none may be issued
       until the same KEYSWITCH is submitted again, and no read of the
       context's ring until software enables it again. A killed job may issue
       no request of its operands later than 16 cycles after the kill write,
       and its status write must come within twice the stop bound of the
       Interface specification taken at 1,000 cycles of memory latency.
       A BCONV of 19 limbs at the largest N of the build, whose working set
       is the largest partition any job can have (7168 of the 7296 rows),
       then runs on a third context and must complete. The host then writes
       a new source, so that no data the first job read ahead can pass, and
       the KEYSWITCH must run exactly, with the decryption check. The other
       context's jobs must match the model throughout.

Each use case 1 sequence prints a ``UC1_UTILIZATION`` line with its cycles
from the doorbell to the last status write and its multiplier utilization as
the Architecture document's budgets define it. Useful products are those of
``dv/model/ksw_budget.py`` for the KEYSWITCH and l·N for every MUL and MAC,
and ADD and AUTOMORPHISM have none. The figure is reported, not checked,
because the target is stated for N = 2^16 only. The ports show no
difference between a prefetch and a demand read, so the containment tests
check that no read at all of the job's operands follows its status write.

Use case 1 in every job slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make uc1-rate`` (``dv/tests/uc1_rate_tests.py``, outside CI) runs use case 1
with every job slot busy. Each job slot gets a context of its own (four in
the full build, two in the small one), bound to the parameter slot of the
shape above. Every context runs a relinearization and then its share of the
rotations by k = 1, -3 and 7 and the conjugation (one each in the full build,
two each in the small one) on ciphertexts of its own. The test first runs each
context's sequence alone, one after the other, and then all of them at once
on fresh ciphertexts and buffers. Every job of both runs is compared with the
model and every result is decrypted as above. The test writes its
``UC1_RATE`` lines to ``build/reports/uc1_rate.txt`` only after the registers
and the whole memory have matched the model at the end.

Utilization is counted as for ``UC1_UTILIZATION``. A context's figure is its
useful products over all lanes and its own cycles from doorbell to last
status write, and the aggregate is the sum of all contexts' products over the
cycles from the first doorbell to the last status write. At the unit
boundaries the testbench counts, per unit and job slot, the cycles in which a
task waits for its unit and the cycles in which the unit holds a task. It
also counts the cycles in which a sequencer's stream opening waits in
agt_cmd_open, those in which agt_strm refuses an opening for lack of landing
slots, those in which a store waits for the packer behind a write stream run,
and how many KEYSWITCH jobs are inside a phase at once.

.. list-table:: Use case 1, N = 2^12, l = 8, dnum 3, 200-cycle latency, ``make uc1-rate``
   :header-rows: 1
   :widths: 22 26 26 26

   * - Build, run
     - Cycles
     - Utilization
     - Each context
   * - Full, one context at a time
     - 99,546 per context, 398,184 for the four
     - 11.0%
     - relinearization 55,388 cycles (10.2%), rotation 44,158 (12.0%)
   * - Full, four job slots at once
     - 196,720
     - 22.3% (2.02 times one at a time)
     - 188,178 to 196,716 cycles, 5.6% to 5.8%
   * - Small, one context at a time
     - 333,482 per context, 666,964 for the two
     - 19.5%
     - relinearization 128,170 cycles (17.6%), each rotation 102,656 (20.7%)
   * - Small, two job slots at once
     - 555,297
     - 23.4% (1.20 times one at a time)
     - 552,943 and 555,293 cycles, 11.8% and 11.7%

The table above was measured before the four limb contexts of the
transform datapath and the KEYSWITCH phase steps were merged. ``make
uc1-rate`` ran again on the merged tree (commit 2b2282d). One context at a
time took 92,740 cycles in the full build (11.8%) and 317,301 in the small
build (20.5%). Every job slot at once took 190,614 cycles in the full build
(23.0%, 1.95 times one at a time) and 553,138 in the small build (23.5%,
1.15 times), every result exact and decrypted. agt_strm refused the waiting
opening for lack of landing slots in 134,447 cycles of the full build's run.
The tables below give the waits of the earlier run.

Every result of both runs matched the model and decrypted to the expected
message, rotation or conjugation. The counts at the unit boundaries show
where the sequences wait for each other.

.. list-table:: Waits with every job slot busy (cycles of the run)
   :header-rows: 1
   :widths: 46 27 27

   * - Count
     - Full (196,720 cycles)
     - Small (555,297 cycles)
   * - Every job slot inside a KEYSWITCH phase
     - 134,558
     - 432,299
   * - Stream opening of a job slot waiting in agt_cmd_open, per job slot
     - 93,954 to 111,713 (2,528 alone)
     - 242,687 and 246,262 (3,348 alone)
   * - agt_strm refusing the waiting opening for lack of landing slots
     - 132,132
     - 310,108
   * - Each context's cycles beyond its run alone
     - 88,632 to 97,170
     - 219,461 and 221,811
   * - NTT task of a job slot waiting for agt_ntt, per job slot
     - 44,672 to 65,351
     - 114,165 and 128,109
   * - agt_alu holding a task
     - 86.4% (61.9% alone)
     - 85.7% (69.6% alone)
   * - A store waiting for the packer behind a write stream run
     - 157
     - 0

The sequences lose most of their overlap at the opening of pass streams. Each
job slot's openings waited about as long as its sequence took beyond its run
alone, and in two thirds (full) and over half (small) of the run agt_strm held
back the waiting opening because the landing slots of a port had no room for
its caps (Memory streaming document, section Sharing the landing slots). The
KEYSWITCH jobs of all job slots are inside their phases together for most of
the run, but their passes take the landing slots in turn, so a pass of one job
slot often cannot open its key and accumulator streams while other job slots'
passes hold the caps. The transform datapath is the second wait. agt_alu,
through which every pass of every job slot goes, holds a task in 86% of the
run. The packer costs almost nothing here. Before a write stream run could be
parked the full build's stores waited behind runs for 214 cycles and the run
took 197,626 cycles, and the small build's figures did not change.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Test
   * - Every N of the build, forward and inverse
     - every_ring_degree
   * - One limb and the largest limb count in one job
     - every_ring_degree
   * - Operand q - 1 at the largest modulus
     - top_operands
   * - More contexts eligible than job slots
     - many_contexts
   * - Back-to-back jobs of one context at different N
     - ring_degree_switch
   * - Rebind and commit while the context's job is in flight
     - ring_degree_switch, mixed_set_refused
   * - Each dispatch fault cause and each precedence pair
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
   * - Read responses out of order and interleaved, 200-cycle latency
     - every test with the random profile
   * - Every new opcode at every N of the build
     - alu_every_degree, auto_coefficient, auto_evaluation,
       rescale_both_domains, modswitch_both_domains, bconv_shapes
   * - One, two and the slot's largest limb count for each new opcode
     - alu_wide_and_top, auto_*, rescale_both_domains,
       modswitch_both_domains, bconv_shapes
   * - Both domains of AUTOMORPHISM, RESCALE and MODSWITCH
     - auto_coefficient, auto_evaluation, rescale_both_domains,
       modswitch_both_domains
   * - Conjugation, g = 1 and several 5^k
     - auto_coefficient, auto_evaluation
   * - MUL and MAC with identical operands, q - 1 squared at the largest
       modulus
     - alu_wide_and_top
   * - Destination equal to a source
     - alu_wide_and_top, rescale_both_domains, modswitch_both_domains
   * - Largest BCONV at the largest N, in slices, and a sliced BCONV whose
       destination meets an operand it reads
     - bconv_shapes, ops_field_faults
   * - FIELD, ALIGN and CAPACITY of the new opcodes with another context busy
     - ops_field_faults
   * - Error response on every operand stream and on a destination
     - ops_data_errors

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Finding
     - Coverage
   * - R1
     - alu_wide_and_top: MUL with both sources the same polynomial and MAC
       with all three operands the same, with q - 1 at the largest modulus.
   * - R2
     - stale_prefetch, in adaptive, degree-one and off modes, on a ring of
       four entries that wraps around twice. bad_descriptors also wraps its
       ring.
   * - R3, R6
     - ``make ksw-rate`` reports prefetch efficiency on a KEYSWITCH and its
       multiplier utilization at the top level. Added traffic on short
       streams is measured in the agt_strm unit only.
   * - R4, R5
     - ksw_digits, ksw_levels and ksw_sliced against the model and the
       decryption check, both builds.
   * - R7
     - ring_degree_switch shows that a job in flight keeps its slot across a
       rebind. The throughput loss of other contexts is not measured yet.
   * - R8
     - status_write_error, for a done job and for a kill. The same error
       during a fault's status write-back is not tested yet.
   * - R9
     - ntt_rate on both builds at their largest N under ``AGT_NTT_RATE=1``.
   * - R10
     - reset_in_traffic.
   * - S1
     - ksw_levels: Q = 12, ALPHA = 4 with LIMBS 10, 11, 6 and 3, against the
       model and the decryption check. The shape Q = 48, LIMBS = 40 is not
       run.
   * - S2
     - agt_strm unit tests read_waits_for_write_response and T4, and the
       responders' check that no read is issued over a range whose write
       still waits for its B response, in every top-level test.
   * - S3
     - mixed_set_refused, and the agt_csr unit test of refused shadow
       writes.
   * - S4
     - ksw_levels with ADDR2 = ADDR0 and with ADDR3 = ADDR0, and
       ksw_field_faults with every overlap the specification forbids.
   * - S5
     - ksw_sliced at the largest N of each build (ALPHA = K = 24), which in
       the small build is the 24-limb dnum 1 shape, and ``make ksw-largest``
       with 48 limbs at dnum 1 and 2 (N = 2^16), both of which passed.
   * - S6
     - ``make ksw-rate`` on the streaming form (section Key switching jobs)
       and ``make ksw-budget``.

Mutants
-------

The mutants are deliberate test bugs. ``dv/mutants/mutants.tsv`` lists 109
one-line faults in the RTL, each with the file, line, old text, new text and
the unit test that must catch it. ``dv/mutants/draw.py`` drew the lines with
``shuf`` from a fixed random source, half from control lines and half from
datapath lines, across the units whose tests pass, and gave each the first
operator of a fixed list that applies. ``make mutants`` applies each fault to
a copy of the committed tree under ``build/mutants`` and runs its test there.
A mutant counts as killed only when its test fails in simulation, which
includes an assertion or the cycle watchdog. A build error or a wall-clock
time-out is not a kill.

The first 30 rows cover the units of the transform path. When agt_alu,
agt_bconv and the automorphism path first passed their own tests, rows were
drawn for them (``--units alu bconv`` with seed 3, and ``--units perm --files
'agt_perm_[ao]*.sv'`` with seed 4), and when the sequencer was rewritten, two
rows were drawn for agt_cmd with seed 6. Each draw was committed before its
first run. Rows left the table only when their fault did not build (M05, M34,
M37, M39 and M43, each an out-of-range select or a width change that
Verilator stops on) or their line was gone (M17 and M25, in the old
sequencer), and a row was drawn in place of each. A row whose line moved is
found again by its text. When ``agt_twid`` was split, M02 and M18 moved with
their lines into ``agt_twid_derive`` and M30 into ``agt_twid_seed``, and the
text of M18 follows the derivation's operand select, which is now made per
lane. M69 and M70 were written for the timing change of the read pass
streams (Synthesis and timing, Read pass streams of agt_strm). M69 lets the
parallel count of ``agt_strm_wstream`` count at most one response or skip
per stream and cycle, and M70 leaves the engine caps out of the slot budget
tree of ``agt_strm_share``. When the room of an opening was made a check per
possible raise, the line of M57 (the raise added after the admission choice)
was gone, and M72, which takes the room as if no load stream were raised,
was written in its place. M71 restores the old load order of the sequencer,
the next thread's first operand behind a thread's first, and the agt_cmd
unit test load_pairs_back_to_back kills it.

Rows were also drawn for the KEYSWITCH operand overlap check
(``agt_ksw_setup``), the read pass streams of agt_strm, the pass streams of
``agt_ksw_pass`` with the opening port ``agt_cmd_open``, and the stream fetch
of agt_alu. The KEYSWITCH phase planner ``agt_ksw`` got M73 to M76
(``--units cmd --files agt_ksw.sv --seed 7 --first-id 73``), drawn with
the small build's top-level test ksw_digits. That test runs dnum 1
to 4, so it reaches the phases of every digit and both the first digit's
products and the later digits' accumulating ones. The pull ports
``agt_strm_pull`` got M77 to M79 (``--units strm --files agt_strm_pull.sv
--seed 7``), which run against ``test_strm_read[small]``, the agt_strm bench
that drives them. M75 and M76 fail ksw_digits in its first set of jobs,
whose switched results are beyond the decryption check's error bound. M74
keeps agt_ksw in K_SETUP, so ksw_digits stops on its watchdog in the same
set, and M77 to M79 stop on the bench's cycle watchdog in
read_streams_exact. M73 survives ksw_digits and is resolved below.

The packer's parking of a write stream run got M95 to M99 (``--units strm
--files agt_strm_pack.sv --seed 95 --first-id 95 --since bb20d9c``). The
option ``--since`` limits a draw to the lines that ``git diff`` shows as
changed since a revision, here the parking lines. All five run against
``test_strm[small]``. M95 stops the group's row count, so the run never
parks, and store_behind_write_stream fails with a store that waited 5,570
cycles against its bound of 352. M96 parks at every group end, M97 keeps the
parked flag after the run resumes, and each fails an assertion of
agt_strm_pack in the write stream tests. M98 forgets the parked run, and
store_behind_write_stream stops on its cycle watchdog. M99 survives and is
resolved below.

The scratchpad had only the waived M28 and ``agt_param`` had no row, so each
got two, M100 and M101 on ``agt_spad`` (``--units spad --count 2 --seed 100
--first-id 100``) and M102 and M103 on ``agt_param`` (``--units param
--count 2 --seed 102``). Their unit tests killed M100 and M103 in the first
run, and M101 and M102 survived it.

The four limb contexts of the transform datapath got M90 to M94 (``--units
ntt --since bb20d9c --seed 9 --first-id 90``), drawn only from the
lines changed since that commit and run against ``test_transforms_small``.
M90 keeps a root square outstanding and M92 keeps the twiddle generator on
its current limb, so forward_inverse_each_n stops on its cycle watchdog. M91
never moves the generator to another limb's slot, and the bench's assertion
that sets are made only for a slot with a limb stops it. M93 and M94 change
only which limb's pass the generator takes next, so every result stays exact,
and the bench's pass_order test kills them. M93 takes the youngest of two
late limbs first, and M94 never takes another limb while the current one has
a pass left. M94 was drawn on a rule that took another limb with its tables
built, which the next rule (another limb with its root squares done) already
covered, because tables are built in task order. M94 survived that RTL. The
first rule was then folded into the second, and the row's text now finds
the merged rule, which it kills.

The second form of the twiddle unit's table derivation (wide table steps on
the product lanes, forwarded root squares, a set generator that follows the
table copy) got M104 to M119 (``--units ntt --count 16 --since 15ff51e
--first-id 104``), drawn from the lines changed since that commit and run
against ``test_transforms_small`` with ``dv/mutants/run.py --ids M104 ...
M119``. Fifteen were killed. M104, M114, M115 and M118 give wrong table
entries, and forward_inverse_each_n finds 3,696 to 4,096 wrong coefficients
at N = 2^12. M105 to M108, M110 and M113 stop the table derivation, and the
same test ends on its cycle watchdog. M111 lends the product lanes while the
set generator runs, and the assertion that the two never share a lane stops
it. M112 forwards a square when none has come back and M119 forwards one
with the step of the square before, and the assertion on returning squares
stops both. M117 marks a square as a table entry, and the assertion that no
entry comes back before it issued stops it. M109
never lets the generator start before a table is fully copied, which only
costs time, and the bench's sets_follow_copy test kills it. M116 turned a
nonblocking assignment into a comparison, which does not build, so its row
left the table, and no id of the draw was left for a row in its place.

When agt_ksw took over the KEYSWITCH phase steps from the sequencer, M80 to
M89 were drawn on the lines that change added to agt_ksw and agt_cmd_seq
(``--units cmd --files agt_ksw.sv --since bb20d9c --first-id 80`` and the same
for agt_cmd_seq.sv from M85, both with ``--count 5``). The line of M76 went
with that change, since the chain output it mutated is gone, so M76 left the
table. The lines of M75 (the DOWN program choice), M82 (the chained step) and
M83 (the step rule of a later slice) went when the own-limb products moved
into ModDown and DOUT and MOUT started once their inputs were loaded, so
those three rows left the table as well. What they found is told below as
it was run, on the RTL of that time. Most rows run ksw_digits. M83 makes DIN of slice 0
wait for a barrier and lets DIN of a later slice chain, so it needs digit
slices, and M87 and M89 make a phase step later or earlier on the conversion
and special-limb state, so they run ksw_phase_overlap. In one run with
``dv/mutants/run.py --ids M80 ... M89``, M80 stopped on agt_cmd_seq_slots'
assertion on older threads, the jobs of M81, M85, M86 and M88 did not end
within ksw_digits' cycle bound, M82 ended a job with a fault status, M84 gave a switching error far beyond the decryption bound, M87
stopped on agt_cmd_seq's assertion that no special limb is loaded before its
last write, and M89 failed ksw_phase_overlap with 8,192 and 7,168 workspace
bytes written behind DIN and MIN against 36,864. M83 survived ksw_sliced and
is resolved below.

Survivors are resolved as follows:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Mutant
     - Resolution
   * - M15
     - Killed by the agt_cmd unit test kill_at_dispatch, written for it, which
       kills the context in every cycle from the dispatcher's read to its
       issue.
   * - M22
     - Proved equivalent by eqy (``dv/formal/eqy/run_m22.sh``), because the
       wider slice is truncated to the register's width. ``make mutants``
       runs the proof in place of a test.
   * - M23
     - Killed by the full-build transform test, because only N = 2^15 in the
       full build uses a two-vector corner turn.
   * - M13
     - Waived (``dv/mutants/waivers.tsv``). The abort input is a level held
       until every task has completed, so the lost assignment is made again
       in the next state.
   * - M28
     - Waived. The extra RAM reads change only the response bus in cycles
       without a valid response.
   * - M47
     - Runs against the full-build unit test of the automorphism path,
       because the changed condition (lane bit 7 of a column pass) exists
       only where a row has 256 lanes. The small-build test cannot reach it.
   * - M70, M72
     - Killed by the agt_strm_share unit test (``test_strm_share.py``),
       which checks the slot budget's decisions cycle by cycle. A fault
       there may only delay an opening by a cycle, which no test of the
       whole agt_strm unit could see.
   * - M69
     - Runs against the full-build agt_strm unit test, which kills it. The
       small build has one port, so its benches never give one pass stream
       two write responses or skips in the same cycle, and the mutant
       survives ``test_strm[small]`` and ``test_strm_read[small]``.
   * - M73
     - Runs against the small build's top-level test checked_no_workspace,
       which kills it. The fault reports agt_ksw ready in every state but
       K_READY, so the sequencer leaves S_PHASE while the planner still runs
       its setup. Threads still wait for the planner's next thread, which is
       generated only in K_READY, so a job that passes the operand overlap
       check runs as before and the mutant survives ksw_digits. A job that
       fails the check reaches K_FAULT after the sequencer has left S_PHASE,
       so its fault is never taken and the job never ends.
       checked_no_workspace stops on its watchdog at its first such job.
   * - M99
     - Proved equivalent by k-induction with SymbiYosys
       (``dv/formal/mutants/run_m99.sh``), which counts reset values. The
       miter compares the outputs and every register of the original and the
       mutated copy from a reset in the first step, with ``yield_q`` allowed
       to differ only while ``group_rows_q`` is zero, so ``hold_rows`` is the
       same in both and the proof closes at depth 2 on the small build.
       eqy is not used for this row, because it also passed a reset value of
       one for ``park_q``, whereas the miter fails on that copy in its second
       step. On the full build the base case passed, but the induction step
       was stopped undecided after 29 minutes with bitwuzla and 10 minutes
       with yices, so the proof stands for the small build only.
   * - M101
     - Killed by the scratchpad test ports_round_robin
       (``test_spad.py::test_spad_ports[small]``), written for it. The fault
       stops the pointer of the write arbiter, so the lowest requesting
       write client wins every cycle. The other scratchpad tests drain every
       queue in the end and never looked at the order, but with all clients
       requesting, the ports must grant them in turn (Scratchpad, Ports).
   * - M102
     - Proved equivalent by eqy in the small build
       (``dv/formal/eqy/run_m102.sh``), because the wider slice is truncated
       to the width of ``ram_wr_data``. The five constant RAMs are black
       boxes in the proof, and their inputs are compared. A run with the
       RAMs mapped to flip-flops, as for M22, made 38,640 partitions and was
       stopped after about 2,400 of them.
   * - M83
     - M83 chains DOUT of a later input slice behind its DIN and puts a
       barrier before DOWN. It survives ksw_sliced, whose digit needs no
       slices, and ksw_sliced_long (``make ksw-long``), where the later
       slice's DIN has ended by the time the DOUT before it has drained.
       ksw_sliced_late_inputs, written for it, delays every read of the
       second slice's source limbs by 20,000 cycles, so that DOUT of the
       slice would convert inputs that are not yet scaled. Run against it
       (``AGT_KSW_LONG=1 dv/mutants/run.py --ids M83 --test
       "dv/tests/test_top_small_ops_ksw.py::test_top[ksw_sliced_late_inputs]"``),
       M83 gives a switching error far beyond the decryption bound, and the
       test passes on the RTL as it is.


A mutant's test runs with ``COCOTB_MAX_FAILURES=1``, so a killed mutant ends
its simulation at the first failed cocotb test instead of running the rest.
``python3 dv/mutants/run.py --ids M50 --test <node id>`` runs a mutant
against another test, which is how a faster killing test is tried before its
row is changed. A row's test is changed only to a test that killed it in
such a run.

Recorded runs
~~~~~~~~~~~~~

``dv/mutants/runs.tsv`` keeps the last run of each row: the commit it ran on,
its outcome, the test it ran and a hash of the row's file, line, old and new
text. ``run.py --record`` writes it, and the file is committed with the
results. ``make mutants`` (``run.py --stale --record``) runs only the rows
whose record no longer stands:

- a row without a record, such as a row drawn since the last run,
- a row whose fault or test differs from the recorded one, and
- a row whose RTL file, or the folder of its test (``dv/unit/strm`` for
  ``test_strm_read[small]``), changed in a commit after the recorded one.

Every other row is reported with its recorded outcome, so the target fails
when any row of the table, run now or recorded, is neither killed, proved
equivalent nor waived. A failed or timed-out record stays failed until its
row runs again. ``python3 dv/mutants/run.py --stale --list`` lists the rows
that would run and why, and ``make mutants-all`` runs and records every row.
Files outside the test's folder that a bench uses (``dv/unit/common``,
``dv/tb``, the checkers of ``dv/formal`` and ``dv/conftest.py``) are not
watched, so a change there should be followed by ``make mutants-all``.

Before the records were kept, the whole table was last run on the present
RTL in two parts, because the first ``make mutants`` stopped when the
machine's disk filled. The first part (commit 5d31dc1) decided M01 to M49,
M53 and M55, and the second (``run.py --ids`` on commit d081156, whose RTL is
the same) M50 to M52, M54, M56 and M58 to M69. Their records in
``runs.tsv`` were taken from these results, and every later record was
written by ``run.py --record``. The rows M70 to M79 had run only on their own
branches when they were written, so they were run again. The table below gives
the commit each row last ran on, as ``runs.tsv`` records it. The RTL has not
changed since 5d31dc1.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Commit
     - Rows
     - Outcome
   * - 5d31dc1
     - M02, M06, M08, M12 to M15, M18, M20, M22, M23, M29 to M31, M33, M35, M36, M38, M47 to M49, M53, M55
     - killed, except M13 (survived, waived), M22 (proved)
   * - d081156
     - M50 to M52, M54, M56, M58, M60, M65 to M69
     - killed
   * - f118bdf
     - M01, M03, M04, M07, M09 to M11, M16, M21, M24, M26 to M28, M32, M40 to M42, M44 to M46, M59, M61 to M64, M70, M72, M77, M78
     - killed, except M28 (survived, waived)
   * - d753944
     - M71, M79
     - killed
   * - d7fd734
     - M19, M73 to M76
     - killed
   * - 0989019
     - M100 to M103
     - killed, except M102 (proved)

Mutants in CI
~~~~~~~~~~~~~

``make mutants-ci`` runs the 30 rows below, named in ``CI_MUTANTS`` of the
Makefile. They cover every unit with rows in the table, roughly in
proportion to its size, with 15 rows in control logic and 15 in the
datapath, and were taken from the rows whose test is a unit bench of the
small build. The table has no row in ``rtl/pkg`` or ``rtl/top``. All 30
are killed rows. The spad rows M100 and M101 and the agt_param row M103 took
the places of M28, which survives as its waiver describes, M77 and M62. M77
ran longest of the 30 (it stops on the bench's cycle watchdog after about two
minutes), and M78 keeps a row on ``agt_strm_pull`` with the same test. M62
was one of two cmd datapath rows on ``test_ksw_pass[small]``.

Each row runs a single parametrized case of a unit bench. For most rows the
Verilator build of that bench is most of the run's CPU time (M40 fails its
first cocotb test after less than a second of its 66 CPU-seconds), so a row
keeps the bench of its own unit. Only the strm rows that ran for minutes
(M19, M77 and M78) were tried against the other strm benches. M19 was moved
from ``test_strm[small]`` to ``test_strm_read[small]``, whose delivery
assertion fires within a microsecond of simulated time. M77 and M78 keep
``test_strm_read[small]``, which stops on its cycle watchdog after about two
minutes, because ``test_strm[small]``, ``test_strm_drops[small]`` and
``test_strm_evict[small]`` let them survive.

The kill runs were ``run.py --ids --record`` on two cores. Their CPU-seconds
include the Verilator build. The machine's ccache was not emptied for these
runs, and M19's figure comes from a second build of the same copy, which the
cache served. The last column gives each row's CPU-seconds in the two-core
CI run, whose ccache started empty.

.. list-table::
   :header-rows: 1
   :widths: 9 10 11 42 12 8 8

   * - Mutant
     - Unit
     - Class
     - Test
     - Kill run
     - CPU-s
     - In CI
   * - M01
     - strm
     - control
     - ``test_strm.py::test_strm[small]``
     - f118bdf
     - 38
     - 50
   * - M03
     - cmd
     - control
     - ``test_cmd.py::test_cmd[small]``
     - f118bdf
     - 32
     - 45
   * - M04
     - csr
     - control
     - ``test_csr.py::test_csr[small]``
     - f118bdf
     - 21
     - 22
   * - M07
     - csr
     - control
     - ``test_csr.py::test_csr[small]``
     - f118bdf
     - 19
     - 19
   * - M09
     - common
     - control
     - ``test_common.py::test_common``
     - f118bdf
     - 6
     - 6
   * - M10
     - ntt
     - control
     - ``test_ntt_small.py::test_transforms_small``
     - f118bdf
     - 31
     - 55
   * - M11
     - ntt
     - control
     - ``test_ntt_small.py::test_transforms_small``
     - f118bdf
     - 36
     - 56
   * - M16
     - ntt
     - datapath
     - ``test_ntt_small.py::test_transforms_small``
     - f118bdf
     - 30
     - 29
   * - M19
     - strm
     - datapath
     - ``test_strm.py::test_strm_read[small]``
     - d7fd734
     - 8
     - 23
   * - M21
     - csr
     - datapath
     - ``test_csr.py::test_csr[small]``
     - f118bdf
     - 8
     - 9
   * - M24
     - perm
     - datapath
     - ``test_ntt_small.py::test_transforms_small``
     - f118bdf
     - 34
     - 28
   * - M26
     - ntt
     - datapath
     - ``test_ntt_small.py::test_transforms_small``
     - f118bdf
     - 36
     - 36
   * - M27
     - cmd
     - datapath
     - ``test_cmd.py::test_cmd[small]``
     - f118bdf
     - 21
     - 21
   * - M32
     - bconv
     - control
     - ``test_bconv_small.py::test_bconv_small``
     - f118bdf
     - 45
     - 51
   * - M40
     - perm
     - control
     - ``test_perm_small.py::test_unit_small``
     - f118bdf
     - 66
     - 71
   * - M41
     - perm
     - control
     - ``test_perm_small.py::test_unit_small``
     - f118bdf
     - 38
     - 50
   * - M42
     - perm
     - datapath
     - ``test_perm_small.py::test_unit_small``
     - f118bdf
     - 47
     - 51
   * - M44
     - alu
     - control
     - ``test_alu_small.py::test_alu_small``
     - f118bdf
     - 33
     - 38
   * - M45
     - bconv
     - datapath
     - ``test_bconv_small.py::test_bconv_small``
     - f118bdf
     - 26
     - 28
   * - M46
     - bconv
     - datapath
     - ``test_bconv_small.py::test_bconv_small``
     - f118bdf
     - 25
     - 29
   * - M59
     - cmd
     - control
     - ``test_ksw_pass.py::test_ksw_pass[small]``
     - f118bdf
     - 20
     - 19
   * - M61
     - cmd
     - datapath
     - ``test_ksw_pass.py::test_ksw_pass[small]``
     - f118bdf
     - 8
     - 18
   * - M63
     - alu
     - control
     - ``test_alu_small.py::test_alu_small``
     - f118bdf
     - 19
     - 19
   * - M64
     - alu
     - datapath
     - ``test_alu_small.py::test_alu_small``
     - f118bdf
     - 31
     - 33
   * - M70
     - strm
     - datapath
     - ``test_strm_share.py::test_strm_share[small]``
     - f118bdf
     - 4
     - 5
   * - M72
     - strm
     - control
     - ``test_strm_share.py::test_strm_share[small]``
     - f118bdf
     - 3
     - 3
   * - M78
     - strm
     - datapath
     - ``test_strm.py::test_strm_read[small]``
     - f118bdf
     - 149
     - 161
   * - M100
     - spad
     - control
     - ``test_spad.py::test_spad[small]``
     - 0989019
     - 9
     - not run
   * - M101
     - spad
     - datapath
     - ``test_spad.py::test_spad_ports[small]``
     - 0989019
     - 7
     - not run
   * - M103
     - param
     - datapath
     - ``test_csr.py::test_csr[small]``
     - 0989019
     - 7
     - not run

The 30 took 857 CPU-seconds in the kill runs. The set before M100, M101 and
M103 replaced M28, M62 and M77 took 1,178 in the two-core CI run of dc2fa40
(section Continuous integration), and the present set has not run in CI.

Continuous integration
----------------------

``.ci/run`` installs the Debian and Python packages, checks the tool
versions and runs ``make ci``. That target runs ``lint``, ``elab-small``,
``coverage``, ``formal`` and ``mutants-ci`` side by side
(``make -j 5 --output-sync=line``), so their output lines interleave but
each stays whole. ``make coverage`` runs the per-landing tests on coverage
builds, so CI does not run ``make test`` as well. ``make mutants-ci`` runs
the 30 rows of section Mutants in CI, and ``make mutants`` runs the other
rows outside CI as their records ask (section Recorded runs). Pytest workers default to the
number of cores the process may use (``nproc``, which follows ``taskset``),
and ``PYTEST_WORKERS``, ``AGT_BUILD_JOBS`` and ``MUTANT_JOBS`` override the
counts of workers, compile jobs and mutant copies.

CI must finish in about 30 minutes on 8 cores and well inside 120 minutes on
2. On two cores the five targets keep both cores busy almost to the end, so
the run takes about its CPU time divided by two, and every CPU-second counts.
The Verilator builds were a large part of it, the full build's top level
above all, so CI builds the full build at the top level and for the agt_strm
and agt_cmd unit benches only, whose ports and job slots differ most between
the builds, and leaves the other full-build unit benches to ``make
unit-long``. Two build settings cut the rest:

- The top-level models are verilated with ``--output-split-cfuncs 2000``, as
  the unit benches already were. Unsplit, the full build's model had
  functions of up to 71,000 lines, and its build took 12 minutes of the
  last 8-core CI run, most of them in gcc on those functions. Split, the
  whole build (Verilator and gcc) took 650 CPU-seconds, 7 minutes on two
  cores. The split model simulates about 12% slower (the full build's
  every_ring_degree took 260 CPU-seconds against 233 unsplit, side by side
  on one core each), which costs far less than the compile saves.
- Every build compiles through ccache where it is installed, and ``.ci/run``
  installs it. Each model links the Verilator runtime library, about 40
  CPU-seconds of compiling, which is then compiled once per set of flags
  instead of once for each of the forty or so models of a run (the unit
  benches, the top levels and the mutant copies). The agt_strm_share bench
  took 45 CPU-seconds to build with an empty cache and its full-build form
  13 with the runtime cached.

Each test's CPU seconds, counted from its setup with the builds it ran,
are kept in the JUnit results as the property ``cpu_seconds``.

The whole ``.ci/run`` was also run on 8 cores on a clean clone of commit
2b2282d, with an empty HOME, after the KEYSWITCH phase steps, the four limb
contexts of the transform datapath, the packer's parking and their tests had
been merged. Other simulations ran beside it for part of the time. It passed
in 1,238 seconds (21 minutes) with 7,066 CPU-seconds of user and system
time: 505 tests passed and the two ``test_ntt_rate_target`` tests failed as
expected, every unit met the coverage target (97.7% of lines and 98.6% of
branches in all) with all 25 cover points hit, the 30 rows of ``make
mutants-ci`` were killed in 1,169 CPU-seconds, and the proofs of ``make
formal`` passed. The tree of that run was not measured on two cores. By its
CPU time it would take about an hour there.

The whole ``.ci/run`` was run on a clean clone of commit dc2fa40 with an
empty HOME, so with an empty ccache, limited to two cores (6 and 7) with
``taskset`` while other jobs kept the machine's other six cores busy. It
passed in 3,025 seconds (50 minutes) and used 5,650 CPU-seconds, the user
and system time that ``time`` gave for it. 407 tests passed and the two
``test_ntt_rate_target`` tests failed as expected, every unit met the
coverage target and all 25 cover points were hit, the 30 rows of ``make
mutants-ci`` were killed except M28, which survived as its waiver describes,
and the 18 proof tasks of ``make formal`` passed. ``make mutants-ci`` took
1,178 CPU-seconds by the count of ``run.py``, and its last mutant ended
about 19 minutes into the run. The parts of ``make coverage`` are sums of
``cpu_seconds``. The other targets were not measured one by one.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Part of the run
     - CPU-seconds
   * - ``make coverage``, the sum of its tests
     - 4,256
   * - Top-level tests of the small build (71 items), with its instrumented
       build
     - 1,894
   * - Unit benches (47 items), with their builds
     - 1,247
   * - Top-level tests of the full build (34 items), with its build
     - 919
   * - Formal properties in Verilator (10 items), with their builds
     - 122
   * - Model tests (247 items)
     - 74
   * - ``make mutants-ci``, 30 rows
     - 1,178
   * - The rest: ``make formal``, ``make elab-small``, ``make lint``, the
       coverage merge and report, pytest's own time and the package
       installation
     - 216

The previous two-core run, of commit 24758a0 with eight rows in ``make
mutants-ci``, took 4,595 seconds and 9,136 CPU-seconds, 8,409 of them in
``make coverage``. It passed 406 tests against 407 (the small build's
uc1_rotate came back into CI after it), 67 commits lie between the two, and
the load on the other six cores differed between the runs. The cause of the difference was not
measured, so CPU-second figures of this machine are best compared within one
run.

Simulation is now most of the run. A new per-landing test therefore adds
about half of its CPU time to the elapsed time of the two-core run, and one
that runs for minutes should get a short form as described below. The 8-core time was
not measured again after the two build settings changed. The last 8-core
run before them took 1,550 seconds and 11,121 CPU-seconds.

The per-landing set is every test without the pytest marker ``long``.
``dv/conftest.py`` marks the long forms in its table ``LONG_FORMS``, each with
the make target that runs it, and a test may carry ``@pytest.mark.long``
itself. A new test is therefore per-landing unless it is listed there. A
test that takes more than a few minutes of simulation should get a short
form for CI and a long form behind a marker or an environment switch, with a
make target for the long form. The set keeps every unit bench of the small
build, every opcode and every fault cause on the small build's top level,
and the full build's top level with one or two tests of each area, which
together run every unit of the full build. The following run only
outside CI:

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Long form
     - What CI runs instead
     - Target
   * - ksw_sliced, ksw_levels and ksw_kill of the full build
     - ksw_sliced, ksw_levels and ksw_kill of the small build, ksw_digits
       and ksw_field_faults (with l below Q) of both builds
     - ``make ksw-long``
   * - ksw_late_accumulator, ksw_kill_alu_wait and ksw_kill_transform of the
       full build
     - the same tests on the small build, and ksw_beside_ntt of the small
       build
     - ``make ksw-long``
   * - ksw_key_error, ksw_work_write_error, ksw_ecc_error and
       ksw_bounds_error of both builds, ksw_sliced_long
     - ksw_kill of the small build for a fault in mid KEYSWITCH. READ,
       WRITE, ECC, BOUNDS and kill faults of one context among four others
       in the tenant test fault_containment of both builds, and READ and
       WRITE on every operand stream in ops_data_errors
     - ``make ksw-long``
   * - ksw_review_digits_alone, ksw_review_edge_shapes and
       ksw_review_table_limbs of the small build
     - ksw_digits and ksw_levels, and the review's ring release, stall and
       fault cases, of the small build
     - ``make ksw-long``
   * - ksw_overlap_kill, ksw_overlap_key_error, ksw_in_place_moddown and
       ksw_two_at_once of the full build, and the first digit boundary and
       longer shape lists with ``AGT_KSW_LONG=1``
     - the same four tests on the small build at the second digit boundary
     - ``make ksw-long``
   * - Every test of ``test_top_full_ksw_strike.py``, and the slice, held,
       beside key error, dnum 4 kill and l below Q key error tests of the
       small build
     - the small build's kill in place, kill beside, dnum 4 key error and
       l below Q kill
     - ``make ksw-long``
   * - Every test of ``test_top_full_ksw_sched.py``, the small build's
       ksw_sliced_single, and the longer random draw with ``AGT_KSW_LONG=1``
     - the same tests on the small build, ksw_sliced_single excepted
     - ``make ksw-long``
   * - test_ksw_unit and test_ksw_plan of the full build, and
       ksw_two_slots and ksw_sliced of test_ksw_unit on the small build
     - ksw_shapes and ksw_kills of test_ksw_unit and test_ksw_plan on the
       small build
     - ``make unit-long``
   * - uc1_rotate, ksw_field_faults and ksw_beside_ntt of the full build
     - the same tests on the small build, and uc1_relinearize and
       ksw_digits of the full build
     - ``make ksw-long``
   * - stop_bound_bconv, factor_keyswitch, prefetch_key_limbs,
       late_ecc_units, checked_no_workspace, many_contexts, stale_prefetch
       and mixed_set_refused of the full build
     - the same tests on the small build, and late_ecc_store, factor_bconv,
       top_operands and ring_degree_switch of the full build
     - ``make full-long``
   * - The short forms of the full build's tenant tests other than
       fault_containment
     - their long forms in ``make tenants``, which hold the short ones, and
       the short forms on the small build
     - ``make tenants``
   * - uc3_key_error of the small build
     - uc3_kill of the small build, and ksw_kill of the small build for a
       fault in mid KEYSWITCH
     - ``make ksw-long``
   * - rescale_both_domains, modswitch_both_domains, auto_coefficient,
       alu_every_degree, alu_wide_and_top, bconv_shapes and ops_field_faults
       of the full build
     - the same tests on the small build, auto_evaluation, ops_data_errors
       (with RESCALE tables and MODSWITCH destinations) and the tenant load
       mix (with RESCALE) on the full build
     - ``make ops-long``
   * - The full build's unit benches of agt_alu, agt_bconv, agt_ntt,
       agt_perm, agt_spad, agt_csr and agt_ksw_pass, its narrow agt_cmd bench
       and its agt_strm drop and eviction benches
     - the same benches on the small build, the full build's agt_strm,
       agt_strm_share and agt_cmd benches, and the full build's top level
     - ``make unit-long``
   * - Every Galois element at N = 2^12 in the automorphism bench
       (``AGT_PERM_SWEEP=1``)
     - 384 drawn elements
     - ``make unit-long``
   * - test_large_job_waiting of both builds
     - none; its figure is a tenant target
     - ``make tenants``
   * - Tenant tests with their throughput targets (``AGT_TENANTS=1``)
     - the short forms of both builds
     - ``make tenants``
   * - The agt_strm load-rate benches
     - the other agt_strm unit tests
     - ``make strm-rate``
   * - The mutant table's rows outside CI's 30
     - the 30 rows of section Mutants in CI
     - ``make mutants``, ``make mutants-all``
   * - KEYSWITCH at N = 2^16 with 48 limbs
     - none
     - ``make ksw-largest``
   * - Rate measurements, the full build's agt_ntt rate bench among them
     - ntt_rate at N = 2^12 with two limbs
     - ``make ntt-rate``, ``make alu-rate``, ``make ksw-rate``
   * - Elaboration of the full build
     - ``make elab-small``
     - ``make elab-full``

``make test-long`` runs ``ksw-long``, ``ops-long``, ``full-long``,
``unit-long``, ``tenants`` and ``strm-rate``.

The long forms were picked from the simulator time of each top-level test in
a whole ``make test`` of the previous selection, on 8 workers while other
builds shared the machine (load average about 35 on 8 cores). The figures
are therefore two to four times those of a quiet machine, but their order
holds.

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Test
     - Seconds
     - Now
   * - test_large_job_waiting, full build
     - 2807
     - ``make tenants``
   * - rescale_both_domains, full build
     - 1980
     - ``make ops-long``
   * - auto_coefficient, full build
     - 1837
     - ``make ops-long``
   * - modswitch_both_domains, full build
     - 1717
     - ``make ops-long``
   * - ksw_sliced, full build
     - 6420
     - ``make ksw-long``
   * - ksw_ecc_error, ksw_work_write_error, ksw_bounds_error, small build
     - 1289, 938, 550
     - ``make ksw-long``
   * - ksw_key_error, small build
     - 467
     - ``make ksw-long``
   * - auto_evaluation, full build
     - 1856
     - CI
   * - alu_every_degree, full build
     - 1702
     - CI, started first
   * - ops_field_faults, full build
     - 1653
     - CI
   * - fault_containment, full build
     - 1447
     - CI
   * - ksw_sliced, small build
     - 1431
     - CI, started second
   * - alu_wide_and_top, small build
     - 1284
     - CI
   * - ksw_kill, small build
     - 611
     - CI

The full build's Verilator build took 1035 seconds in that run, with four
compile jobs.

Tests are spread over workers with ``--dist loadgroup``. The top-level tests
(``test_top`` and ``test_plan_on_model`` of ``dv/tests``, and the tenant
tests in their short form) each run in their own simulator process on a
shared build, so they go to any free worker. Every other item is marked to
stay on one worker with the rest of its file, because some unit files share
a build folder between their items and some long forms pass figures from
one test to the next. With pytest 9.2 and pytest-xdist 3.8 the marks do not
reach the scheduler, so a unit bench locks its build folder from its build
to the end of its run. The items start longest first, by the simulator time
of the last CI run: one full-build test, which starts the full build's
Verilator build, then the agt_alu unit bench and the longest small-build
tests (uc3_kill, ksw_sliced, alu_wide_and_top and fault_containment), the
other small-build tests and unit benches, and last the full build's tests,
which are short. A long test started last would run alone at the end while
the other workers idle. The top-level builds
compile with as many jobs as the process has cores, because Verilator groups
the generated C++ into that many files and the full build's compile is the
longest single step of the run. Unit benches compile with at most four.

Coverage
--------

``make coverage`` runs the per-landing tests with ``AGT_COVERAGE=1``. Every
Verilator build except the full build's top level then gets
``--coverage-line --coverage-user`` and every instrumented simulator run
writes its own data file to ``build/coverage/data``. The full build's top
level is left plain because the C++ compile of its instrumented model had
done a quarter of its files after 27 minutes of a CI run, which CI cannot
afford. Its tests still run and must pass. The small build's top level runs
the same modules with the same cover files, so every RTL line is counted.
``dv/cover/report.py`` merges the data files with ``verilator_coverage``,
writes ``build/coverage/merged.info`` and prints
``build/coverage/report.txt``. A line is a line of the lcov output, and a
branch is one of its branch records (both arms of each ``if`` and of each
conditional operator). Each arm of a ``case`` is a line of its own. The
figures are taken per unit, one unit per folder of ``rtl``, and summed over
the small build's top level and every unit bench of both builds.

The points of agt_cover_disp that only the full build can reach (a context
switching from N = 2^16 to 2^12, and NTT and INTT at N = 2^15 and 2^16) are
counted in the agt_cmd unit bench of the full build, which compiles
agt_cmd_disp and therefore its cover file. Its tests
degree_switch_back_to_back and every_degree_both_directions reach them.

The target is 90% of lines and 90% of branches in every unit. The report
marks a unit below either figure as ``MISSED`` and names it in its Target
section, and ``make coverage`` fails. It also fails when a cover point is not
hit, when a test fails, when there is no data of the small build's top
level, when an RTL file has no data and no exclusion, when an exclusion has
no reason or matches nothing, when a cover point has no counter in the data,
or when a section of the report is missing. The pass and fail decision was
checked on synthetic figures given to ``report.py`` in place of merged data,
not on a whole run: a unit at exactly 90% passed, a unit at 89% of lines or
89.5% of branches failed, and so did a cover property at zero, a failed test
of a test-based cover point and an exclusion without a reason.

Exclusions are in ``dv/cover/exclusions.tsv``, by file and by line range,
function name or the whole file, each with its reason. The report lists each
with the number of points it removed. Files of the file lists whose modules
hold only types, constants, instances and continuous assignments have no
point that Verilator counts, and the report lists them as such. Only code
that no simulation can reach is excluded. These are functions that run only
at elaboration to compute a localparam table (the lane tables of
agt_perm_lanes, the twiddle entry tables of agt_ntt_pkg and the SECDED masks),
default arms of state cases whose register never holds another encoding, and
the failure arm of the partition overlap check that the formal proof of
agt_cmd_alloc rules out. A range names source lines, so it must move with
its code when the file changes. The report fails when a range no longer
matches any point.

Verilator 5.052 never counts a branch of a function that ends in a
``return``, even when it runs. A probe with a three-arm ``case`` of returns,
called on every arm, reported each arm at zero, while the same function
written with a result variable reported the true counts. Such lines are not
excluded and count as missed. They are most of what the report shows as
missed in agt_cmd_pkg, agt_cmd_issue, agt_ntt_pkg, agt_mulred, agt_ntt_bfly,
agt_perm_auto_pkg and agt_alu_pkg. A function that assigns its result and
returns once at the end is counted correctly.

Cover points are in ``dv/cover/cover_points.tsv``. The requirements' corner
cases and the countable rows of the Cover points table above are cover
properties in ``dv/cover/agt_cover_*.sv``. Each of these files binds its
checker into one RTL module (agt_alu_lanes, agt_cmd_disp, agt_strm_pf and
agt_top), and the coverage build adds it to every build that compiles that
module, so unit benches count too. The report reads the counters from the
coverage data, because a covergroup's ``get_coverage()`` returns 0 in
Verilator. The other rows of the table are taken from the JUnit results of
the same run, as hit when every named test passed. A cover point with no hit
is reported as ``MISSED`` and fails the target. The report also lists
every cover property of the RTL with its count.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requirement corner case
     - Cover property
   * - q - 1 squared at the largest modulus
     - agt_cover_alu: a multiplier lane of agt_alu_lanes with both operands
       q - 1 at q = 68718428161, the largest NTT-friendly prime below 2^36
       at N = 2^16 and at N = 2^14
   * - One context from N = 2^16 to N = 2^12 between back-to-back jobs
     - agt_cover_disp: a running job dispatched at N = 2^12 whose context's
       previous running job was at N = 2^16
   * - Conjugation
     - agt_cover_disp: an AUTOMORPHISM dispatched with g = 2N - 1
   * - Two interleaved streams whose next addresses collide
     - agt_cover_pf: a table write in adaptive mode where another entry
       expects the same next block, after a hit (that entry is invalidated)
       or after a new stream's insertion (that entry is taken)
   * - A kill on the cycle a reconfiguration commits
     - agt_cover_top: the kill strobe of agt_csr in the cycle the commit
       arbiter of agt_param fires

Measured coverage
~~~~~~~~~~~~~~~~~

The figures below are those of the whole ``make coverage`` in the CI run on
two cores of commit dc2fa40 (section Continuous integration), 94 simulator
runs merged. Every unit met the target and every row of
``dv/cover/cover_points.tsv`` was hit.

.. list-table::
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

Most of the lines still missed in agt_ntt and agt_perm are in their address
generators (agt_ntt_addr 20 of 27, agt_perm_auto_addr 28 of 42) and package
functions (agt_ntt_pkg 45 of 64, agt_perm_auto_pkg 109 of 136). The
requirements' corner cases were reached this many times:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Corner case
     - Count
   * - q - 1 squared at the largest modulus
     - 4096
   * - One context from N = 2^16 to N = 2^12 between back-to-back jobs
     - 1
   * - Conjugation
     - 18
   * - Two interleaved streams whose next addresses collide
     - 9096
   * - A kill on the cycle a reconfiguration commits
     - 1

The kill on a commit cycle is reached by one of the three timed trials of
kill_at_commit's short form (kill offsets of -1, 0 and 1 cycles from the
predicted commit), so a change of the commit latency can move it off that
cycle. The long form under ``make tenants`` tries eleven offsets.

Cost
~~~~

The time of each part of the run is in section Continuous integration. An
earlier partial run of 70 items, the small build's top level and the agt_cmd
and agt_ntt unit benches of both builds, was used to compare the tests'
coverage.

The coverage data of the 70 items were also compared run by run. The rate
tests of agt_ntt hit exactly the lines and branches that the transform
tests of the same build hit. Only seven runs hit points that no other run
hit: register_map (27 points of agt_csr and agt_param), ksw_sliced and
ksw_field_faults (9 each in agt_cmd), uc1_rotate (3), ksw_digits (2), the
agt_cmd unit bench of the full build (2) and fault_containment (1). A test
also checks results and ordering, so this comparison alone does not show
that a test can go.
