Tenants under load
==================

These top-level tests check what one context can do to the others: rewrite
and commit its parameter slot, wait for a commit, queue a job that needs most
of the scratchpad, fault or be killed. In each test four load contexts (two in
the short form), bound to slots of their own, keep their rings full of jobs
that chain through their own buffers, so every result is also the next job's
source. Where a test says so, a fifth load context runs KEYSWITCH. Every
status word, register and result block is compared with the reference
model, so a fault that leaks into another context shows up as a wrong
result, a wrong status or a missing completion.

The tests live in ``dv/tests/tenant_tests.py`` and run on the top-level
testbench of each build. ``make test`` runs every test of the small build
except large_job_waiting, and fault_containment of the full build, in a short
form that checks correctness and the commit bound. ``make tenants`` runs
every test of both builds in the long form, which sets ``AGT_TENANTS=1`` and
asserts the throughput targets.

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

A load context runs either transforms only or the load mix. Transform loads
chain NTT and INTT jobs over three buffers. Mixed loads repeat the cycle below,
each job reading the result of the one before it, so the data stays in the
domain each opcode expects. The slot of a mixed load has one Q limb more than
the load's limb count, because RESCALE takes that extra limb and drops it.

.. list-table:: Load mix, l limbs per job
   :header-rows: 1
   :widths: 22 78

   * - Opcode
     - Operands
   * - NTT
     - The previous RESCALE result (the initial source at first)
   * - MUL
     - The NTT result and a fixed operand
   * - AUTOMORPHISM
     - The MUL result, evaluation domain, g = 5^k for k from 1 to 5 in turn
   * - INTT
     - The AUTOMORPHISM result
   * - ADD
     - The INTT result and the fixed operand
   * - MAC
     - The ADD result and the fixed operand, added to the last MAC result
   * - RESCALE
     - l + 1 limbs of the MAC result, coefficient domain, l limbs out

The KEYSWITCH load runs at N = 2^12 on a slot of Q = 3 and K = 2 limbs, with
l = 3 and ALPHA = 2, so each job has two digits. Its first destination is
its source (ADDR2 = ADDR0), so each job switches the result of the one before
it. Its table, key and workspace lie outside the result buffers, so only the
two destinations count as results. The model checks every job exactly like
the other loads.

Every opcode writes its own destination buffer, so the address of a result
block names its opcode. A result block counts the cycles it takes at the peak
rate of its bottleneck, the butterflies for a transform and the AXI ports for
every other opcode. We weight blocks by cost, because a window that happens
to hold more cheap blocks would otherwise look faster. A 1 KiB block holds
8192/36 coefficients, and with B butterflies and P ports the costs are:

.. list-table:: Cycles of one result block
   :header-rows: 1
   :widths: 30 70

   * - Opcode
     - Cost
   * - NTT, INTT
     - (8192/36)·log2 N / (2B), each coefficient taking (log2 N)/2 butterflies
   * - ADD, SUB, MUL
     - 3·16/P, two blocks read and one written
   * - MAC
     - 4·16/P
   * - AUTOMORPHISM
     - 2·16/P
   * - RESCALE of l limbs
     - 2l·16/((l - 1)·P), l limbs and the table read and l - 1 limbs written
   * - KEYSWITCH
     - 16/P times the blocks the job moves per destination block, counting
       its reads, its destinations and its workspace twice (written and read
       again), from the operand ranges of the Interface specification

A job's work is the sum of its result blocks' costs. The blocks of a job
arrive in a burst at its end, so a count of blocks in a window holds whole
jobs only, and in the small build's reconfiguration window each load context
ends only seven jobs. We therefore spread each job's work evenly from the end
of its context's previous job to its own end, and the rate of the load
contexts over a window is the spread work inside it per cycle. The block count
is still printed as ``block_loss``. A throughput loss compares two phases of
the same run with the same jobs, loss = 1 - rate(test phase) / rate(baseline
phase).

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
the holding job reports the old epoch and the queued jobs the new one. The
load contexts run the load mix. ``reconfig_keyswitch`` adds the KEYSWITCH
load, and ``reconfig_transforms`` repeats the test with transform loads, both
in the long form only. The test also prints, for each context and opcode, the
mean wait of its jobs (from the end of the context's previous job to the
job's first read) and their mean run (from there to the status write) in both
phases, the share of the window in which every job slot runs a transform, and
how busy the AXI ports are.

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

Jobs waiting for space
~~~~~~~~~~~~~~~~~~~~~~

A job whose partition does not fit becomes the waiting job. Jobs of other
contexts pass it only as the Interface specification, section Concurrency,
allows, so that the range it needs drains. Only a BCONV can take most of the
scratchpad, but in the load mix every opcode except NTT and INTT takes more
than four limb buffers, so a load job can wait for space too.

``large_job_waiting`` queues a BCONV of 19 source limbs into 8 outputs at the
build's largest N. It runs as slices of 16 and 3 limbs and takes 6912 of the
7296 rows (27 limb buffers of 256 rows in either build).
``medium_job_waiting`` (long form only) queues a BCONV of 7 limbs into 8
outputs, 4096 rows, which is more than the load contexts leave free at their
peak but leaves room for them while it runs. The load contexts run the load
mix throughout.

The job phase rings the job's doorbell and ends at its status write. Its wait
runs from the doorbell to the job's first read, and its run from there to the
status write. The baseline phase runs the load contexts alone for as many
cycles as the job phase. We report the loss over the whole window and over
the wait and the run separately, because only the wait depends on the
dispatch order. While the job runs its partition is taken, and a load job
whose partition does not fit in the rows left cannot run in any order. The
test checks that the job ends done and exact, so it was not starved. In the
long form the loss over the whole window is checked against 5% as an expected
failure, for the reason given under Results.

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
(2^12 in the short form) among load contexts that run the load mix and the
KEYSWITCH load. Each fault hits the victim's job at points given as a
fraction of its active length (0, 0.45 and 0.8, only 0.45 in the short
form). The active length is the shortest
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
of the victim after the last point of each fault, which must be exact. No
AR or AW of a killed job's operands may be first valid more than 4 cycles
after the edge that completes its kill write, and at the end no port may have
a burst outstanding. The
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

The figures below come from the long form (``make tenants``), with rates in
spread result-block work per cycle as defined above. They were measured with
the present dispatcher but before the present KEYSWITCH form, so the
KEYSWITCH load ran an older key switch. Figures marked earlier RTL come from
older RTL still. None has been repeated on the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 24 24 22

   * - Measurement
     - Full build
     - Small build
     - Target
   * - Reconfiguration, load mix
     - -0.96%, a gain
     - 3.93%
     - at most 5%, met
   * - Reconfiguration, load mix and KEYSWITCH load
     - -12.25%, a gain
     - 1.70%
     - at most 5%, met
   * - Reconfiguration, transforms only
     - -0.82%
     - 0.00%
     - at most 5%, met
   * - Commit latency after the last data B
     - 10 cycles at every N
     - 10 cycles at every N
     - N/32 + 200, met
   * - Large job, BCONV of 19 limbs in slices of 16 and 3
     - 65.5% over the window, 19.7% over the wait
     - 81.2% over the window, 10.2% over the wait
     - completes (met), loss at most 5% (missed)
   * - Medium job, BCONV of 7 limbs at the largest N, 4096 rows
     - 15.1% over the window, 15.5% over the wait
     - 43.6% over the window, 9.5% over the wait
     - loss at most 5% (missed)
   * - Pending commit, three contexts waiting
     - 0.02%
     - 0.00%
     - at most 5%, met
   * - Butterfly utilization, 8 jobs of 8 limbs at the largest N
     - 96.21% at 2^16 (earlier RTL)
     - 96.9% at 2^14
     - at least 90% (full build), met
   * - Kill completion minus commit visible
     - -3 to +6 cycles, 11 trials (earlier RTL)
     - -2 to +7 cycles, 11 trials (earlier RTL)
     - both take effect, met
   * - Fault containment, load mix and KEYSWITCH load
     - other contexts exact
     - other contexts exact
     - other contexts exact, met

The full build's kill_at_commit and job_overlap have not run to their end
on the RTL of the other figures, so their figures are marked earlier RTL.
The loss of ksw_beside_ntt (Verification plan, section Key switching jobs)
has not been measured on the present KEYSWITCH form.

A commit releases the jobs it held all at once, and released transforms
could fill every job slot. The load mix, which needs the AXI ports, would
then lose throughput while the butterfly-bound transforms leave the ports
idle. The transform rule of the dispatcher (Interface specification, section
Concurrency) therefore keeps a job of another opcode in the last free slot.
Its cost falls on contexts that send only transforms while other opcodes
wait. In the small build the fifth context's sequence took 230,120 cycles in
the baseline with the rule, against 136,665 in a run without it, because its
NTT jobs wait for slots that the load mix would otherwise leave them.

A waiting job's own run decides most of the loss of the other contexts. The
large job leaves 384 rows free, which is less than most load partitions at
the largest N, so each load chain stops within a few jobs while it runs, under
any dispatch order. Only the wait depends on the dispatch rule. Meeting 5%
would need a working set small enough for the load mix to run beside the
job, about half the scratchpad, which a slice of 16 limbs with ten output and
sum buffers does not give at the largest N.

A fault or a kill in the middle of a job does not end it at once. The job ends
when the transform tasks it has already issued are done, and these wait for
the datapath like any other. In the long form with transform loads a kill at
the middle point ended its job 1557 (full) and 3384 (small) cycles after the
kill write (earlier RTL), and a write error on the first destination block
ended the job close to its normal end. No read of a killed job was issued
after the kill, and the other contexts lost nothing.

Make target
-----------

``make tenants`` runs both builds' tenant tests with ``AGT_TENANTS=1`` and
prints one ``TENANT_*`` line per measurement, for example
``TENANT_RECONFIG build=small long=1 loss=0.0393 target=0.05``. The other
reconfigurations print ``TENANT_RECONFIG_KEYSWITCH`` and
``TENANT_RECONFIG_TRANSFORMS``, each reconfiguration also prints
``TENANT_JOB_TIMES`` per context and opcode and ``TENANT_OCCUPANCY`` per
phase, and the waiting jobs print ``TENANT_LARGE_JOB`` and
``TENANT_MEDIUM_JOB`` with their wait, run and losses.
