Tenants under load
==================

These top-level tests check what one context can do to the others: rewrite
and commit its parameter slot, wait for a commit, fault or be killed. In each
test four load contexts (two in the short form), bound to slots of their own,
keep their rings full of NTT and INTT jobs that chain over three buffers, so
every result is also the next job's source. Every status word, register and
result block is compared with the reference model, so a fault that leaks into
another context shows up as a wrong result, a wrong status or a missing
completion.

The tests live in ``dv/tests/tenant_tests.py`` and run on the top-level
testbench of each build. ``make test`` runs them in a short form that checks
correctness and the commit bound. ``make tenants`` runs the long form, which
sets ``AGT_TENANTS=1`` and asserts the throughput targets.

Method
------

The memory answers every burst after a fixed 200 cycles with no stalls, so a
run is repeatable and two phases of one run can be compared. Random latency
and backpressure are covered by the other top-level tests.

The load contexts use these shapes (log2 N and limbs per job):

.. list-table::
   :header-rows: 1

   * - Form
     - Full build
     - Small build
   * - Long
     - (16, 1), (14, 2), (13, 2), (12, 4)
     - (14, 1), (13, 2), (12, 2), (12, 4)
   * - Short
     - (13, 1), (12, 2)
     - (13, 1), (12, 2)

The rate of the load contexts is their butterfly work per cycle, counted from
the result blocks they write. A 1 KiB result block of a context at ring degree
N counts log2 N, because each coefficient in it took (log2 N)/2 butterflies.
Counting blocks rather than whole jobs keeps the quantization error below one
block per window. A throughput loss compares two phases of the same run with
the same jobs, loss = 1 - rate(test phase) / rate(baseline phase).

Reconfiguration
~~~~~~~~~~~~~~~

``reconfig_under_load``: a fifth context runs two-limb NTT jobs on slot 0 while
the slot is rewritten and committed twice at each ring degree of the build
(12 and 13 only in the short form). Each commit is written while the
context's job holds the slot, and the context's next job and one job of a
sixth context bound to the same slot are queued behind the pending commit.
The baseline phase runs the same jobs of both contexts from slots committed
beforehand, and writes the same shadow registers of an unbound slot without a
commit. The window is the fifth context's job sequence. The test checks that
the holding job reports the old epoch and the queued jobs the new one.

Commit latency
~~~~~~~~~~~~~~

The Interface specification (section Parameter slots) bounds the commit at
N/32 + 200 cycles after the last holding job ends. A job ends before its
status write, and no port shows that cycle, so we measure from the last B
response of the holding job's data writes, which the specification places
before the job's end. The commit is visible when ``global_irq_o`` rises, with
GLOBAL_IRQ_ENABLE.COMMIT set and the status bit cleared before each commit. The
figure is therefore an upper bound of the specified interval. The bound uses
the smaller N of the old and the new parameter set.

Pending commits and head of line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pending_head_of_line``: a long job holds slot 0, the slot is committed, and
three more contexts bound to it queue jobs that must wait for the commit. The
window runs from the holding job's dispatch to its last data B response. The
baseline phase runs the same holding job without the commit and with the
three contexts idle.

A job that waits for scratchpad space cannot be shown with the opcodes this
build runs. An NTT or INTT job takes four limb buffers of N/W rows, 1024 rows
at the largest N of either build, so the job slots of either build together
never need more than 4096 of the 7296 rows, alignment included. The
dispatcher rule for a job that does not fit (it holds dispatch until it fits)
only matters once larger working sets run.

Job overlap
~~~~~~~~~~~

``job_overlap``: four contexts bound to one slot queue two jobs each, an NTT
and an INTT of eight limbs at the largest N (two limbs at N = 2^12 in the
short form). The utilization is the butterflies of all jobs,
jobs · limbs · (N/2) · log2 N, divided by B times the cycles from the first
doorbell to the last status write. The test also counts the jobs whose first
source read came before the status write of the job that ended before them.

Fault containment
~~~~~~~~~~~~~~~~~

``fault_containment``: a victim context runs two-limb NTT jobs at N = 2^13
(2^12 in the short form) among the load contexts. Each fault hits the
victim's job at points given as a fraction of its active length (0, 0.45
and 0.8, only 0.45 in the short form). The active length is the shortest
victim job of a baseline phase, from BUSY to its status B, less two memory
latencies for the last data B and the status write, so the job is still
running when the fault arrives. The faults are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Fault
     - Stimulus
   * - READ
     - SLVERR on the source block at that fraction of the operand
   * - WRITE
     - SLVERR on the destination block at that fraction
   * - ECC
     - Two bits flipped in the bank 0 word of the next scratchpad write of
       the victim's job after that fraction of its length
   * - BOUNDS
     - The victim job's partition emptied after that fraction of its length
   * - KILL
     - CTRL.KILL written after that fraction of its length

The ECC and bounds faults have no port that can cause them, so the
testbench top (``dv/tb/agt_tb_top.sv``) has two hooks, active only with the
plusarg ``+agt_fault_hooks``. They write the stored word and the partition
register from the testbench and do not change the design's logic. After each
fault the test reads the fault record, clears the fault and runs a clean job
of the victim after the last point of each fault, which must be exact. A
killed job must issue no read more than 16 cycles after its kill write
completes, and at the end no port may have a burst outstanding. The
throughput loss of the load contexts is reported against a baseline phase in
which the victim runs the same jobs without faults. It has no target, because
a faulted job leaves the datapath early and the others usually gain.

Kill at commit
~~~~~~~~~~~~~~

``kill_at_commit``: the victim's job holds slot 0, the slot is committed, and a
second context bound to it waits. A first trial measures the cycles from the
job's last data B to the commit on ``global_irq_o``. The later trials start
the kill write so that it completes at that predicted cycle plus an offset,
from -4 to +6 cycles in the long form. The model takes the kill after the
status B, as the specification says for a kill that arrives after the job
ended. Both the commit and the kill must take effect, and the waiting context's
job must run under the new epoch.

Results
-------

The figures below come from the long form (``AGT_TENANTS=1``) on both
builds. Rates are in result-block work per cycle as defined above.

.. list-table::
   :header-rows: 1
   :widths: 30 24 24 22

   * - Measurement
     - Full build
     - Small build
     - Target
   * - Throughput loss during reconfiguration
     - 0.61% (0.5849 to 0.5813), 10 commits
     - 0.00% (0.1594 both), 6 commits
     - at most 5%, met
   * - Commit latency after the last data B
     - 10 cycles at every N from 2^12 to 2^16 (9 of 10 commits waited for
       the holding job)
     - 10 cycles at 2^12, 2^13 and 2^14 (6 of 6)
     - N/32 + 200, met
   * - Throughput loss while three contexts wait for a pending commit
     - 0.00%, window 20339 cycles
     - 0.00%, window 11214 cycles
     - at most 5%, met
   * - Butterfly utilization, 8 jobs of 8 limbs at the largest N from 4
       contexts
     - 95.30% at 2^16, 7 of 7 jobs loading before the previous one's end
     - 95.28% at 2^14, 7 of 7
     - at least 90% (full build), met
   * - Kill completion minus commit visible, over the trials
     - -3 to +6 cycles, 11 trials, all exact
     - -2 to +7 cycles, 11 trials, all exact
     - both take effect, met
   * - Fault containment, 15 faults in the victim
     - every fault reported with its cause and address, others exact, loss
       -1.7% (a gain)
     - same, loss -6.2% (a gain)
     - other contexts exact, met

In the small build both phases of the reconfiguration test, and in both
builds both phases of the pending test, ran cycle for cycle alike, because
the memory latency is fixed and the dispatcher never waits on a held-back
context. The one commit that did not wait in the full build was written after
its holding job had already released the slot, which the test records and
leaves out of the bound check.

A fault or a kill in the middle of a job does not end it at once. The job ends
when the transform tasks it has already issued are done, and these wait for
the datapath like any other. In the long form a kill at the middle point
ended its job 1557 (full) and 3384 (small) cycles after the kill write, and a write error on the
first destination block ended the job close to its normal end. No read of a
killed job was issued after the kill, and the other contexts lost nothing.

Make target
-----------

``make tenants`` runs both builds' tenant tests with ``AGT_TENANTS=1`` and
prints one ``TENANT_*`` line per measurement, for example
``TENANT_RECONFIG build=full long=1 loss=0.0061 target=0.05``. On a shared
machine the long form took about 45 minutes for the full build and 25 for the
small one, one test at a time. The prefetch miss
counts of the Memory streaming document, section Prefetch miss queues, come
from ``dv/unit/strm/test_strm_drops.py``, which ``make test`` runs.
