Base conversion
===============

The base-conversion unit (``agt_bconv``) computes output limbs of the BCONV
formula, ``z_j[k] = (sum over i < l of y_i[k] f_ij) mod p_j``, where the
inputs ``y_i`` are already scaled by ``q̂_i^-1``. It gathers up to four
consecutive TASK_BCONV tasks of one sequencer into a group, reads each input
row once per group and multiplies it by the factors of all outputs of the
group. The products are summed without reduction, and each output coefficient
is reduced once at the end. What is seen at the task ports is in the
Interface specification, section BCONV, and in the Architecture document,
section Tasks of the element-wise, permutation and conversion units.

Organisation
------------

The MAC array has ``bconv_lanes`` multipliers, arranged as four outputs over
``P = bconv_lanes / 4`` coefficient positions (64 in the full build, 16 in the
small one). A scratchpad row of ``W`` coefficients is therefore processed in
four chunks of ``P`` positions, one chunk per cycle. The unit walks a group
row position by row position. For row ``r`` it reads input row ``r`` of limb 0,
then of limb 1 and so on up to limb ``l - 1``, and each input row takes four
cycles of MACs. After the last input the four output rows of ``r`` are
reduced and written, while the array already works on row ``r + 1``.

====================  =======================================================
Storage               Contents
====================  =======================================================
Input rows            Four rows of input, one RAM per chunk, filled by reads
Running sums          One 78-bit sum per position and output, one RAM word
                      per chunk
Final sums            Two buffers of the same size, written by the last input
                      of a row position and read by the drain
Group banks           Two groups, each with its factors (48 per output, in
                      registers), table row addresses and reciprocals
Output rows           Four rows of results, one RAM per chunk, each with its
                      destination and completion
====================  =======================================================

Two group banks let the next group load its table rows and compute its
reciprocals while the current group runs, so consecutive groups follow each
other without a gap. A group bank is released when the array has issued the
last chunk of its last row. The drain does not need the bank, because the
array copies everything the drain uses (destinations, tags, moduli and
reciprocals) into the final buffer's descriptor when it starts the last input
of a row.

Pipeline
--------

Every stage holds one split multiply or one wide add. The array is
``acc + y·f`` per lane and output, with 18-bit digits.

=====  ==========================================================
Cycle  Work of the array, counted from the issue of a chunk
=====  ==========================================================
0      Input RAM read, factor selection by input index
1      Input chunk registered
2      Four 18x18 partial products
3      Middle digits added, outer digits concatenated
4      72-bit product, running sum read from RAM
5      78-bit sum, from zero for the first input
6      Sum written back, or to the final buffer for the last input
=====  ==========================================================

A running sum is read back four issues after its last update at the
earliest, because the chunks of a row are issued in turn. The write at cycle
6 therefore always lands before the next read of the same chunk at cycle 8,
and no bypass is needed.

The drain reads one output and chunk of the final buffer per cycle and feeds
the reduction, which takes nine cycles. It reserves a slot of the output row
buffer before the first chunk of a row, so results never wait inside the
reduction.

Accumulator width
-----------------

A product of two 36-bit values is below ``2^72``. A sum of at most 48 of them
is below ``48 · 2^72 < 2^78``, so the 78-bit running sum never overflows,
whatever the input values are. No input shape needs more, because the count
of a task is 1 to 48.

Reduction
---------

The task's ``mu`` is ``floor(2^(2s) / p)`` with ``s`` the bit length of ``p``.
It is good for a Barrett step on values below ``2^(2s)``, but our sums reach
``48 · 2^36 · p``, so the quotient has up to 43 bits and a reduction with
``mu`` would need up to three steps at ``s = 18``. We use a longer
reciprocal instead, ``m = floor(2^(s+43) / p)``, which has exactly 44 bits for
every modulus. A restoring divider per output computes it in 45 cycles, one
quotient bit per cycle, while the group waits in its bank. ``mu`` is not used.

For a sum ``x`` the estimate is ``u = floor(floor(x / 2^(s-1)) · m / 2^44)``.
With ``x < 48 · 2^36 · p`` and ``p > 2^(s-1)`` we have:

* ``floor(x / 2^(s-1)) < 96 · 2^36 < 2^43``, so the shifted sum fits 43 bits.
* ``u ≤ x / p``, because both truncations round down.
* ``u > x / p - x / 2^(s+43) - 2^(s-1) / p - 1 > x / p - 2.375``, so ``u`` is
  at least the true quotient minus two.

The remainder ``x - u·p`` is then below ``3p < 2^38``, so only its low 38
bits are computed, and two trial subtractions of ``2p`` and ``p`` finish it.
The bound assumes that every factor is below its modulus, as the
specification requires of table values. The unit compares the factors of each
output with its modulus in the cycle after their table row lands, and holds
the group from the MAC array for that cycle. A group with a factor at or above
its modulus still takes its MAC cycles, but the array clears the group's
factors at its second factor stage, so its sums are zero, and the write buffer
drops its rows without a scratchpad write. Every completion of the group
carries ``err`` and cause FIELD, so the job faults. The reduction asserts its
intermediate bounds.
The factor check (36-bit compares of up to 48 factors of one output) and the
accumulate stage (a RAM read and a 78-bit add) have not been synthesized.

=====  ==============================================
Stage  Work of the reduction
=====  ==============================================
0      Sum registered
1      ``floor(x / 2^(s-1))``, a shift by 17 to 35
2      Nine partial products with the reciprocal
3      Sums along each digit weight
4      Low and high halves of the product
5      88-bit product, quotient estimate
6      Low 38 bits of ``u·p`` as four partial products
7      ``x - u·p`` modulo ``2^38``
8      Two trial subtractions
=====  ==============================================

Read schedule
-------------

All reads go through one request register, so a request never changes while
the scratchpad holds it off. Table rows have priority. A group reads one table
row per output, row ``table_row + table_idx / W``. It selects the record that
holds ``table_idx`` and rotates the record's 64 values by ``table_idx mod 64``
in six stages, so factor i is value ``table_idx + i``. The factors of the next
group are therefore read as soon as it is assembled, while the current group
still runs.

Input rows are read in the order the array uses them, row ``r`` of limb ``i``
at ``src_row + i·R + r`` with rotation ``skew(r)``. A read is issued only while
fewer than four input rows are reserved, counting reads in flight and rows
waiting in the buffer, because responses cannot be stalled. The array
consumes one row every four cycles and the round trip of a read is about six
cycles, so four rows keep it busy with room for contention. The input stream
runs ahead into the next group, so its first rows are ready when its factors
are.

Throughput and latency
----------------------

A row position takes ``4l`` cycles of MACs, and its drain takes ``4m``
cycles for a group of ``m`` outputs. With two final buffers these overlap, so
a group of ``m`` outputs over ``l`` inputs at ring degree ``N`` runs in about
``R · 4 · max(l, m)`` cycles, ``R = N/W``. For ``l ≥ 4`` and four outputs every
lane works on every cycle. The unit uses one scratchpad read every four
cycles and writes ``m`` rows every ``4l`` cycles.

A group that finds the unit idle completes its first task about 70 cycles
after the ``R · 4l`` cycles of MACs (69 in the full build, measured by
``make unit-long``). The divider takes 45 of them, and the rest are the table
read, the array pipeline, the drain and the reduction. Back-to-back groups
hide all but the last drain.

==========  ========================================  =====  ========  =====================
Build       Run                                       Lanes  Measured  Make target
==========  ========================================  =====  ========  =====================
full        four groups, l = 16, N = 2^13, m = 4      256    253.5     ``make unit-long``
small       two groups, l = 48, N = 2^12, m = 4       64     63.8      ``make test``
==========  ========================================  =====  ========  =====================

The figures are sustained MACs per cycle from the first task of the run to
its last completion. The ``rate`` case prints them as ``BCONV_RATE`` and the
latency above as ``BCONV_LATENCY``, and fails below 95% of the lane count.
``python3 -m pytest -s dv/unit/bconv`` runs it in both builds.

Rules for the sequencer
-----------------------

* The tasks of a group come from one sequencer and name the same job, source
  rows, input count, ring degree and table. The arbiter is held on that
  sequencer from the first task of a group until its last.
* ``table_idx`` is 64r + o with o + ``count`` ≤ 64, so a task's factors lie in
  record r.
* ``count`` is 1 to 48, and every output modulus is odd and between
  ``2^17`` and ``2^36``.
* Completions come in task order, after the last row of the output limb has
  been written. A factor at or above its output modulus gives every task of
  its group a completion with ``err`` and cause FIELD. A read error or
  partition fault is reported by agt_spad.

BCONV jobs in slices
--------------------

A BCONV job of l source limbs first scales every source limb by q̂_i^-1 with
an ALU MULC into its own buffer, then converts groups of four outputs from
all of them. Keeping every source limb resident would take (l + 8 + T) limb
buffers, which at the largest N of each build (256 rows per limb, 28 buffers)
stops at l = 19, and a job that large leaves no room for other contexts. A
job of more than 16 source limbs therefore runs in slices of 16 source limbs,
the last one shorter, and repeats the scale and convert phases per slice. The
TASK_BCONVs of slice k use ``table_idx`` = 64(1 + j) + 16k and ``count`` the
slice's size, so agt_bconv sees ordinary groups. The first slice stores its
partial sums, and every later slice loads the destination limb into one of
two shared buffers, adds its own partial sum with an ALU ADD and stores the
result. The Interface specification (section BCONV) gives the rule, and
because every term is exact modulo p_j the result equals the unsliced one
bit for bit.

A sliced job holds 16 + 8 + 2 + T limb buffers. The Interface specification,
section Job checks, gives the rows this takes.

The slice size follows from the rates. The ALU scales or adds one limb in N/A
cycles (A = 32 lanes in the full build and 8 in the small one, 2048 cycles at
the largest N of each), and agt_bconv converts a group of four outputs in
4n·N/W cycles for a slice of n limbs. The adds of one group hide behind the
conversion of the next as long as 4·N/A ≤ 4n·N/W, that is n ≥ W/A = 8 in
both builds. A slice then costs only the tail of its last group, four adds
and a load and store of one limb, about 11,000 cycles at the largest N. With
n = 16 an l = 48 job has two extra tails against about 196,000 cycles of
scaling and conversion for m = 8, so we expect about 89% of the unsliced
rate, and closer for more outputs. A smaller slice would leave room for more
of the other contexts' buffers but add a tail per slice and, below 8 limbs,
make the adds the bottleneck.

The table compares measured job times of ``bconv_shapes`` (random memory
latency and stalls) with the scaling and conversion work alone,
l·N/A + ceil(m/4)·4l·N/W cycles, which no run reaches, sliced or not. A short
last slice is the worst case, because its groups still take
4·max(n, 4)·N/W cycles and it adds a tail. The 19-limb job of the small
build's tenant test ``large_job_waiting`` runs as slices of 16 and 3 limbs and
took 105,673 cycles in ``make tenants``, on the RTL that the Tenants under
load document names under Results.

=====  ======================  ===========  ============  ========  ====================
Build  Job                     Slices       Work bound    Measured  Make target
=====  ======================  ===========  ============  ========  ====================
full   l = 48, m = 8, 2^16     16, 16, 16   196,608       237,103   ``make ops-long``
small  l = 24, m = 8, 2^14     16, 8        98,304        124,335   ``make test``
small  l = 44, m = 4, 2^12     16, 16, 12   33,792        46,543    ``make test``
=====  ======================  ===========  ============  ========  ====================


Ports
-----

======================  =========  ===========================================
Port                    Direction  Meaning
======================  =========  ===========================================
``task_valid_i[SEQS]``  in         Task handshake, one per sequencer
``task_ready_o[SEQS]``  out
``task_i[SEQS]``        in         ``task_t``, a TASK_BCONV
``done_valid_o``        out        One completion per task
``done_ready_i``        in
``done_o``              out        ``done_t`` with the task's job and tag,
                                   ``err`` and cause FIELD for a factor at or
                                   above its modulus
``rd_req_valid_o``      out        Scratchpad read client
``rd_req_ready_i``      in
``rd_req_o``            out        ``rd_req_t``
``rd_rsp_valid_i``      in         Data ``SPAD_RD_LATENCY`` cycles after the
                                   handshake, never stalled
``rd_rsp_i``            in         ``rd_rsp_t``
``wr_req_valid_o``      out        Scratchpad write client
``wr_req_ready_i``      in
``wr_req_o``            out        ``wr_req_t``
======================  =========  ===========================================

Verification
------------

The testbench in ``dv/unit/bconv`` runs the unit on the real ``agt_spad``, with
the testbench as a second client that loads and reads rows and contends for
both ports. Expected values come from ``bconv_ref``, the formula in exact
integers. The tests cover every modulus width from 18 to 36 bits on inputs and
outputs, edge inputs 0, 1 and ``q - 1`` in every input, the largest sum (every
input ``q - 1`` and every factor ``p - 1`` at the largest moduli, l = 48),
groups of one to four outputs with l of 1, 2, 47 and 48, the largest ring
degree, groups from every sequencer at once, held completions and scratchpad
ports with testbench traffic, a reset in mid-group followed by a task at the
end of reset, factors that start inside a record (``table_idx`` = 64r + o up
to o + l = 64, the rest of the record random), and the CRT definition, that
each result is ``x + u·Q' mod p_j`` for some ``u`` below ``l``. A factor of one
output at ``p_j`` or at 2^36 - 1, with 2 to 6 and 17 source limbs and one to
three outputs, makes every task of the group complete with FIELD and leaves
its destination rows as they were (``factor_faults``).
