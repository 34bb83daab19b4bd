Automorphism unit
=================

``agt_perm_auto`` runs the TASK_PERM tasks of the sequencers. A task applies
a(X) to a(X^g) to one limb of N = 2^n coefficients in the buffer at
``src_row`` and writes the result to the buffer at ``dst_row``, following the
index rules of the Interface specification, section AUTOMORPHISM. The unit is
a read and a write client of the scratchpad, like agt_alu and agt_bconv, and
shares no state with the corner turn of the transform datapath.

We hold no permutation table. Every pass moves the coefficients along
one bit field of their index with an affine map, and a self-routing Omega
network carries out each such map on a block of W coefficients. A limb takes
two passes, or three in the small build at N = 2^13 and 2^14. The first pass
reads the source and writes the destination, and the later passes rework the
destination in place, so a task needs no buffer besides its own two.

Ports
-----

The type parameters are ``task_t`` (agt_task_t), ``done_t`` (agt_done_t),
``rd_req_t`` (agt_vrd_req_t), ``rd_rsp_t`` (agt_vrd_rsp_t) and ``wr_req_t``
(agt_vwr_req_t).

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Meaning
   * - ``task_valid_i[s]``, ``task_ready_o[s]``, ``task_i[s]``
     - in, out, in
     - One task port per sequencer, served round-robin. The unit reads
       ``job``, ``tag``, ``subop[SUBOP_EVAL]``, ``log_n``, ``consts.q``,
       ``src_row``, ``dst_row`` and ``galois``.
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out, in, out
     - One completion per task with its ``job`` and ``tag`` and ``err`` = 0,
       sent after the task's last write has been accepted. Completions come
       in the order the tasks were taken.
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - Vector reads. The response follows ``SPAD_RD_LATENCY`` cycles after
       the handshake and cannot be held back.
   * - ``rd_rsp_valid_i``, ``rd_rsp_i``
     - in
     - Read data. ``err`` is ignored, because the scratchpad faults the job
       itself.
   * - ``wr_req_valid_o``, ``wr_req_ready_i``, ``wr_req_o``
     - out, in, out
     - Vector writes.

No task is taken while the reset is asserted or in the cycle after its
release. A reset drops every task the unit holds, and no completion follows
for them.

Decomposition
-------------

Both rules are affine maps of an index y of n bits. In the coefficient domain
y is the coefficient index k and the map is e = g·y mod 2N. The destination is
the low n bits of e, and bit n of e is the sign change. In the evaluation
domain y is u = brv(j), the slot index before bit reversal, and the rule of
the specification reads "destination v takes source g·v + (g - 1)/2". We run
it the other way round, so every source element computes its own destination
v = a·y + b mod N with a = g^-1 mod 2^17 and b = (a - 1)/2. This holds because
a·(g - 1)/2 = (1 - a)/2 modulo 2^16. The unit forms a with a bit-serial
Hensel lift in 16 cycles when it takes the task (bit k of g·x decides bit k
of x).

Split y into fields y = (y_A, y_B, y_C) with y_C in the low bits and each
field no wider than log2 W. Then the affine map acts field by field:

* the destination of field C is the low bits of a·y_C + b, which does not
  depend on the other fields,
* the destination of field B is the field-B bits of a·(y_B, y_C) + b, whose
  carry comes only from y_C,
* field A, at the top, gets the carry of both lower fields, and in the
  coefficient domain the bit above it is the sign.

So we move the top field first, while every lower field still holds its
source value, and the lowest field last. Each pass sees an affine map with
the odd factor a on its own field, and an offset that depends only on fields
that have not moved yet. The bits above the field do not matter to it.

A row of the scratchpad holds W coefficients, so the storage index j splits
into a lane (the low log2 W bits) and a row. In the coefficient domain y = j,
and the lane field is the lowest. In the evaluation domain y = brv(j), so the
row bits are the low bits of y and the lane field is the top one.

.. list-table:: Passes in the order they run
   :header-rows: 1
   :widths: 14 14 36 36

   * - Build
     - N
     - Coefficient domain
     - Evaluation domain
   * - full
     - 2^12 to 2^16
     - column (row bits, sign), row
     - row, column
   * - small
     - 2^12
     - column B (row bits, sign), row
     - row, column B
   * - small
     - 2^13, 2^14
     - column A (row bits 6 and up, sign), column B (row bits 0 to 5), row
     - row, column B, column A

The Architecture document, section Automorphism, splits either map into a
lane permutation that is the same for every row, a corner turn, a lane
permutation with a per-row offset and the corner turn back. That is the
evaluation-domain order above with both corner turns inside one pass. The
coefficient domain needs the opposite order, because there the offset falls
on the row field. In the small build the row field has up to 8 bits, more
than the 6 bits of a row, so it is split into column A and column B, which
costs the third pass.

Worked example
~~~~~~~~~~~~~~

Full build, N = 4096 (16 rows of 256), g = 5, coefficient domain. Coefficient
1000 sits in row 3, lane 232. The column pass works on the row field (bits 8
to 11) with e = 5·1000 = 5000 = 19·256 + 136. The new row is 19 mod 16 = 3,
and bit 12 of e is set, so the value is negated. The row pass then works on
the lane field, and 5·232 = 1160 = 4·256 + 136 moves it to lane 136. The
coefficient ends at 3·256 + 136 = 904 with its sign changed, as in the
example of the Architecture document, section Automorphism.

Evaluation domain, same N and g. Source slot 1024 has y = brv(1024) = 2. With
a = 5^-1 mod 2^17 = 52429 and b = 26214, v = 2·52429 + 26214 = 131072, which
is 0 modulo 4096, so the slot goes to destination slot brv(0) = 0. The row
pass moves it along the top 8 bits of y, the column pass along the low 4.

Scratchpad access
-----------------

Every pass reads each word of the limb once and writes it once, one vector per
cycle, and each vector touches every bank once. The vectors are the patterns
of the transform datapath (Transform datapath document, section Block shapes)
and inherit the conflict-free proof of the Scratchpad document, section Bank
map. A group of G vectors holds whole field groups, so its blocks can be
permuted without the rest of the limb.

In column A the word of ``(s, t)`` arrives on lane ``(Ts + 5t) mod 16``. A
fixed word wiring for T = 2 and T = 4 puts it on lane ``sT + t`` before the
corner turn and back before the write, so that the field t is one contiguous
bit field of the block lane.

Groups of G > 1 pass the gather side of a corner-turn buffer (agt_perm_turn,
reused from the transform datapath), which turns G vectors into G blocks, and
the scatter side of a second one turns the blocks back. With G = 1 the
buffers still keep the order, and a fixed wiring turns their word-major
blocks into coefficient order.

Tags and network
----------------

The Omega network (agt_perm_omega) has log2 W stages. Each is a perfect
shuffle and a column of 2x2 switches, and switch i joins lanes i and
i + W/2. The upper input's tag bit of the stage, most significant first,
sets the switch. Two elements conflict in stage t only when their sources
agree in the low n - t bits and their destinations in the top t bits. A map
that is affine with an odd factor on one contiguous field of the lane index,
and leaves the other bits alone, never does that. Within one class of low
source bits the destinations differ by the odd factor times a nonzero
multiple of the class step, so their top bits differ. The unit registers the
network every two stages, four register stages in the full build and three in
the small build.

In the evaluation domain a field of y is a bit-reversed field of j, so the
block is wired through ``brv`` of the lane index into the network and back.
Then every pass is affine on a contiguous field of the network lane.

The tag of network lane x is x with its field replaced by the field of the sum
a·y + b of its element. The sum splits into a per-lane part a·y_lane(x),
the same for every block of the pass, and a per-block part a·y_block + b. At
the start of a pass the lane adders fill a table with the per-lane part,
adding (a << bit) for one lane bit per cycle, about ten cycles at W = 256.
The fill overlaps the drain of the previous pass. The
per-block part is one 17 x 8 multiply pair formed while the read is in
flight, plus a per-pass constant for block β of a group. Both parts are
pre-shifted so that the field lands on bits 8 to 15 (full) or 10 to 15
(small) of a 17-bit sum whatever the pass, so no lane needs a shifter. In the
first coefficient-domain pass the sum bit above the field negates the value
as (q - x) mod q before the network.

Pipeline and throughput
-----------------------

The unit holds two tasks. One is read while the other finishes its writes,
and the inverse of g for an evaluation task is formed while the task waits.
The code follows that split. ``agt_perm_auto_intake`` takes the tasks into
the two task contexts and forms the inverse of g, ``agt_perm_auto`` holds the
read sequencer, the gather corner turn, the tag stage and the network, and
``agt_perm_auto_wr`` holds the scatter corner turn, the write sequencer and
the completions.
The tag table of a pass is filled as soon as the last block of the previous
pass has left the table stage. The reads of the second and third pass start
only when every write of the previous pass has been accepted, because they
read what that pass wrote. A new task does not wait for the previous task's
writes.

Reads are issued only against credits of both corner-turn buffers (16 vectors
in the gather buffer, 32 in the scatter buffer), so the network pipeline never
stalls and a response never waits. The scatter buffer absorbs write
backpressure. The difference between the cycles per limb and the vector
cycles below is the drain between passes (about 20 cycles from the last read
of a pass to its last write) and the gap between tasks while the table of the
next pass is filled. The cycles_per_limb test prints the figures as PERM_RATE
lines.

.. list-table:: Measured cycles per limb, back-to-back tasks, no backpressure
   :header-rows: 1
   :widths: 12 10 16 18 22 22

   * - Build
     - N
     - Domain
     - Cycles per limb
     - Vector cycles (passes x R)
     - Make target
   * - full
     - 2^16
     - coefficient
     - 553
     - 512
     - ``make unit-long``
   * - full
     - 2^16
     - evaluation
     - 551
     - 512
     - ``make unit-long``
   * - small
     - 2^14
     - coefficient
     - 822
     - 768
     - ``make test``
   * - small
     - 2^14
     - evaluation
     - 822
     - 768
     - ``make test``

Verification
------------

``dv/unit/perm`` tests the unit on the real scratchpad behind a small wrapper
that loads and reads the buffers through the scratchpad's own write and read
ports. Expected limbs come from ``auto_ref.py``, which applies the index rule
of the specification to a NumPy array. ``auto_plan.py`` checks the pass plan
without a simulator. It models the per-bank addresses, the corner turns, the
wiring, the tag arithmetic and the network switch by switch and compares the
result with ``auto_ref`` for every ring degree and domain of both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Content
   * - every_galois_smallest_degree
     - 384 drawn odd g at N = 2^12, in the evaluation domain in the small
       build and the coefficient domain in the full build, or all 4096 with
       ``AGT_PERM_SWEEP=1`` (``make unit-long``)
   * - random_draws_every_degree
     - Every N and both domains with g = 1, conjugation, a power of 5 and two
       random g, 20% stalls on both scratchpad ports and a slow completion
       consumer
   * - several_sequencers_with_backpressure
     - Mixed N and domains from every sequencer back to back, each
       sequencer's job in its own partition, 50% stalls, scratchpad traffic
       from the testbench port
   * - reset_in_traffic
     - Reset during three tasks, no task taken in reset, a task pushed in the
       first cycle after it completes alone and exactly
   * - cycles_per_limb
     - Four back-to-back limbs at the largest N in each domain, printed as a
       PERM_RATE line
   * - affine_permutations
     - The network alone: every a·x + b of W = 64 and 600 drawn of W = 256
   * - plan
     - The pass plan model against the rule, four g per case (one of them
       random), both builds

``python3 -m pytest dv/unit/perm`` runs all of them with the drawn g, and
``make unit-long`` runs the sweep of all 4096 g in both builds.
