Element-wise unit
=================

``agt_alu`` runs the element-wise subops of a TASK_ALU over a whole limb
buffer of the scratchpad. It reads the operand rows of the task, pushes their
coefficients through ``AGT_CFG.alu_lanes`` arithmetic lanes (32 in the full
build, 8 in the small build) and writes the result rows back. Any operand can
instead come from a read stream of agt_strm, and the result can go to a
write stream, which is how key switching feeds key and accumulator limbs
through the unit without copying them into the scratchpad. Each lane is
built on two instances of the Barrett multiplier ``agt_mulred`` that the
transform datapath also uses, so every subop, MODSWITCH with its two products
included, runs at one coefficient per lane per cycle.

A row holds W = ROW_COEFS coefficients (256 and 64), so the lanes take a row
in 8 chunks in both builds. A limb of N coefficients is R = N / W rows and
takes 8R cycles, 128 cycles at N = 2^12 and 2048 cycles at N = 2^16 in the
full build. Tasks follow each other in the lanes with no gap, whichever
sequencer they come from.

Task flow
---------

The unit has three parts, each in its own module:

* ``agt_alu_fetch`` keeps up to four tasks in a task table, issues the
  scratchpad reads and holds the operand rows until the lanes take them.
* ``agt_alu_lanes`` does the arithmetic.
* ``agt_alu_store`` gathers result chunks into rows, writes them and sends
  the completions.

Tasks are taken from the sequencers by a round-robin arbiter into the task
table. The read issuer walks the table in order. For each task it first reads
the table rows that hold the constants of the subop and then, row by row, the
operand rows. A row of task n + 1 is read as soon as a row slot is free,
which is while the lanes are still busy with the last rows of task n. The
constants of the next task therefore arrive well before its first row is
needed.

Read responses come back exactly SPAD_RD_LATENCY cycles after the handshake
and cannot be stalled. We keep four row slots, and a slot is booked when the
first read of its row is issued, so every response has a place to land. A
landing row is written into the operand RAMs, one ``agt_ram_1r1w`` per operand
and chunk position, and the slot becomes ready with its last operand. In the
full build each of these RAMs (4 x 1152 bits) and each result RAM of the
store (6 x 1152 bits) is over 4,096 bits, so the wrapper builds it from
register-file macros, and in the small build they stay in flip-flops. A
constant lands in the task table entry of its task, picked out of the row by
its lane.

The feeder takes a ready slot, books a row in the store and then sends one
chunk per cycle for eight cycles. The store's row FIFO has six entries, and
the result RAMs have room for six rows. Because a row is booked before its
first chunk enters the lanes, the lanes never have to stop, and a stall of
the write port only holds back the next row at the feeder. A row stays booked
for about 31 cycles, from the feed of its first chunk to its write, so about
four rows are booked at full rate and six leave two rows of slack for a busy
write port.

The store writes each full row with address ``dst_row + r`` in every bank and
rotation ``skew(r)``. After the write of the last row of a task is accepted
by the scratchpad, the completion with the task's job and tag goes into a
two-entry FIFO. A full completion FIFO holds the last row's write back, and
through the booking this stops the feeder.

Lanes
-----

Every subop goes through the same five steps, so all chunks leave the lanes
in order after 19 cycles. A step that a subop does not need adds zero or
multiplies by one.

.. list-table:: Lane pipeline, cycles counted from the lane input
   :header-rows: 1
   :widths: 14 16 70

   * - Cycles
     - Step
     - Work
   * - 1
     - first add
     - one modular add or subtract of the operands, and the choice of the
       first factor and of the addend for the third add
   * - 2
     - second add
     - RED finishes bringing its upper part below q and takes c1 off its
       lower part
   * - 3 to 10
     - first multiply
     - ``agt_mulred`` with the first factor, the addend travels alongside
   * - 11
     - third add
     - the addend is added, or for MODSWITCH the product is subtracted from it
   * - 12 to 19
     - second multiply
     - ``agt_mulred`` with c0 for MODSWITCH and 1 for the other subops

Each modular add forms x + y and x + y - q (x - y and x - y + q for a
subtract) side by side and keeps the one in range, so a step holds one wide
add of three inputs.

.. list-table:: Steps of each subop, with a, b and c the rows of src, src1 and src2
   :header-rows: 1
   :widths: 16 20 12 12 20 20

   * - Subop
     - First add
     - Second add
     - First factor
     - Third add
     - Second factor
   * - ADD, SUB
     - a + b, a - b
     -
     - 1
     -
     - 1
   * - NEG
     - 0 - a
     -
     - 1
     -
     - 1
   * - ADDC
     - a + c1
     -
     - 1
     -
     - 1
   * - MUL, MULC
     - a
     -
     - b, c0
     -
     - 1
   * - MAC
     - a
     -
     - b
     - product + c
     - 1
   * - MULADDC
     - a
     -
     - c2
     - product + c1
     - 1
   * - RED
     - upper part, less 2q if above
     - less q if above, and lower part - c1
     - 2^(s-1)
     - product + (lower part - c1)
     - 1
   * - RESCALE
     - a - b
     -
     - c0
     -
     - 1
   * - MODSWITCH
     - b
     -
     - c2
     - a - product
     - c0

RED takes any 36-bit a, which is in general above q. We split it at bit s - 1,
where s is the bit length of q, into an upper part u = floor(a / 2^(s-1)) and
a lower part below 2^(s-1) < q. Because s is at least 18, u is below
2^(37-s) and so below 4q, and the two adds bring it below q. The result is
u·2^(s-1) + lower - c1, modulo q. For example, with an 18-bit q = 149213 and
a = 2^36 - 1, u = 524287 becomes 225861 after the first add (less 2q) and
76648 after the second (less q), and (76648·2^17 + 131071) mod q = 26437, which
is a mod q before c1 is taken off. A plain ``agt_mulred(a, 1)`` would give the
same remainders, because its error bound holds for any product below 2^(2s),
but the multiplier requires reduced operands and checks that with an
assertion, so we do not use it that way.

The bit length s is found by a priority encoder when the task is taken.

Constant reads
--------------

A subop names its constants by ``table_idx`` = v, and the unit reads only the
values that the subop table of the Architecture document (section Tasks of the
element-wise, permutation and conversion units) lists for it. Value v + 64k
(k = 0, 1 and 2 for c0, c1 and c2) lies in table row t = (v + 64k) / W, which
is row t mod R of buffer t / R. Because the buffers are consecutive, the row
address is simply ``table_row + t``, with rotation ``skew(t mod R)``. For
example, in the full build at N = 2^12 (R = 16) a MODSWITCH with v = 4000 reads
c0 from row 15 lane 160 and c2 from row 16 lane 32, which is row 0 of the
second buffer and is read with rotation ``skew(0)``.

Pass streams
------------

A task is one pass over a limb. Each of its operands a, b and c (``src``,
``src1``, ``src2``) and its result (``dst``) has a selector of type
``agt_sel_t`` in the task, ``src_sel``, ``src1_sel``, ``src2_sel`` and
``dst_sel``. With ``on`` clear the operand is read from its rows, as above,
and with ``on`` set it comes from pass stream ``sid`` of the task's job slot
and its row field is ignored. A selector of an operand that the subop does not
read is ignored.

Read streams arrive on two pull ports, A and B. The first stream operand in
the order a, b, c is pulled on port A. A later operand that names the same
stream shares its vectors (so MUL of a stream with itself squares it), and
one that names a second stream is pulled on port B. A task may name at most
two different read streams. For example, MAC with a from the scratchpad and b
and c from streams 3 and 4 pulls stream 3 on port A and stream 4 on port B.

Vector k of a stream holds coefficients kL to kL + L - 1 of the limb, with L
lanes, which is chunk k mod 8 of row k / 8. A pass takes exactly N/L vectors
from each of its read streams, in order, and ignores ``last``. Stream operands
need no row reads, so a task whose operands all come from streams only books
its row slots, and those wait for the task's table values to land before the
feeder may use them.

Vectors are pulled only for the task at the head of the feeder. A port raises
``pull_valid_o`` with the (job, sid) of the head task's stream whenever its
hold register is empty, and keeps the request unchanged until the vector
arrives. A vector that arrives while the chunk cannot go yet (the other
stream is late, or the row slot or the store is not ready) waits in the hold
register, so nothing is lost and ``pull_valid_o`` falls until it is used. A
chunk is fed when all its row data and stream vectors are there, so a late
stream stalls only its own pass. The task table still takes new tasks while
the head task waits, up to its four entries.

Note that the feeder decides in the same cycle as the transfer, so
``vector_valid_i`` reaches the feed enables through a few gates and their
fan-out. agt_strm drives it from a multiplexer of registered stream heads,
so the path holds no arithmetic. It has been timed only in a run of
agt_alu_fetch alone, which the Synthesis and timing document gives.

The store sends the rows of a task with ``dst_sel.on`` to the write stream
instead of the scratchpad, one vector per cycle in the same order, with the
job and the ``dst_sel.sid`` of the task, and with ``last`` on the final vector
of the pass. The write port stalls like the scratchpad write port. Rows stay
booked until they are sent, and the feeder stops when none is free.

Passes follow each other in the lanes with no gap, whether they use streams,
rows or both and whichever job slot they belong to. The pull ports switch to
the next task's streams in the cycle after the last vector of the head task
was taken.

Stream errors
~~~~~~~~~~~~~

A vector with ``err`` set (agt_strm sends them as zeros at full rate once a
stream is closed) marks its chunk and every later chunk of the pass as
dropped. The pass keeps taking the remaining vectors of its streams, so every
stream is still consumed to its end exactly once. A closed stream delivers
them at full rate, and so does every stream of a killed or faulted job. From
the row that holds the first dropped chunk on:

* Rows are not written to the scratchpad (the rows before it were already
  written and keep their results).
* Vectors of a write stream are still sent, as zeros with ``err`` set, so the
  write stream always receives its N/L vectors and its ``last``.
* The completion carries ``err`` with cause READ (0x06) and ``err_addr``
  zero, because the unit never sees the block address of the failed read.

A closed write stream takes vectors at full rate, so a pass whose job was
killed or faulted runs to its end at one chunk per cycle.

How long a pass can hold the unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tasks leave the feeder in order, so the pass at the head holds every task
behind it, of any job slot. It holds them for its own N/L feed cycles plus
every cycle in which one of its streams is empty, its write port is stalled
and the store is full, or a row slot still waits for its scratchpad reads.
Of these, only an empty stream is not bounded by the unit's own ports and the
memory latency. A stream whose job is killed or faulted stops fetching, and
that is why agt_strm then delivers its remaining vectors as err vectors at
full rate.

After agt_strm closes the streams of a pass, that pass completes within
N/L + 40 cycles, which is 2088 cycles at N = 2^16 in the full build and at
N = 2^14 in the small build. The tasks behind it then run at full rate. A
sequencer must issue a task only after the streams it names have been
opened, since an unopened stream is empty for as long as it stays unopened.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Port
     - Direction
     - Use
   * - ``task_valid_i``, ``task_ready_o``, ``task_i``
     - in
     - One task port per sequencer (SEQS), taken round-robin
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out
     - One completion per task with its job and tag, ``err`` set with cause
       READ after a stream error
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out
     - Scratchpad read client, one row per request
   * - ``rd_rsp_valid_i``, ``rd_rsp_i``
     - in
     - Read data, SPAD_RD_LATENCY cycles after the request handshake
   * - ``wr_req_valid_o``, ``wr_req_ready_i``, ``wr_req_o``
     - out
     - Scratchpad write client, one row per request
   * - ``pull_valid_o[p]``, ``pull_o[p]``
     - out
     - Pull port p (A = 0, B = 1), the (job, sid) of the stream whose next
       vector is wanted
   * - ``vector_valid_i[p]``, ``vector_i[p]``
     - in
     - The vector, taken in a cycle with ``pull_valid_o[p]`` high
   * - ``stream_valid_o``, ``stream_ready_i``, ``stream_o``
     - out
     - Write stream port, one vector per transfer

The type parameters ``task_t``, ``done_t``, ``rd_req_t``, ``rd_rsp_t``,
``wr_req_t``, ``pull_t`` and ``stream_t`` default to the package structs. The
unit reads ``job``, ``tag``, ``subop``, ``log_n``, ``consts.q``,
``consts.mu``, the five row fields, ``table_idx`` and the four selectors of a
task. No port accepts a transfer in the first cycle after reset, and a
pull request once raised stays until its transfer.

A read response with ``err`` set is taken as zeros. The scratchpad faults the
job for it, so the task still completes and the sequencer ends the job.

Rules for the sequencer
-----------------------

* ``log_n`` is between the build's limits, q is odd with 2^17 < q < 2^36 and
  ``mu`` is its Barrett constant.
* Every operand and constant is below q, except the operand of RED. This
  holds for stream data too.
* A task names at most two different read streams, and every stream it names
  is open when the task is issued and holds at least the task's N/L vectors.
  A write stream gets exactly N/L vectors from each task that names it.
* dst may equal src, src1 or src2, because every row is read before its
  result is written. Other overlaps of dst with a source give undefined
  results.
* A task that reads rows another task writes must wait for that task's
  completion. A completion is sent only after the scratchpad accepted the
  last write, so a read issued after it sees the new rows.

Timing
------

An ADD task at N = 2^12 completes 8R + 31 cycles after its handshake, which is
159 cycles in the full build (R = 16) and 543 in the small build (R = 64). Of
that, about 11 cycles are the reads and the feed before the first chunk enters
the lanes, 19 are the lanes and the rest is the row write and the completion
FIFO. Every further read ahead of the first row adds a cycle, so MAC takes one
cycle more and MODSWITCH two.

Long runs of 48 tasks at N = 2^12 from all sequencers, with no backpressure,
reach 32.00 coefficients per cycle in the full build and 8.00 in the small
build, one coefficient per lane per cycle, both for ADD and for MODSWITCH with
its two table reads per task (testbench cases ``rate_add`` and
``rate_modswitch``). The operand reads take at most three of every eight read
cycles, and the writes one in eight.

The same runs with streams, MUL and MAC with a and b from two read streams
and the result to a write stream, reach 32.00 coefficients per cycle in the
full build and 8.00 in the small build (``rate_stream``). Alternating those
with MUL tasks on rows gives 32.04 and 8.00 (``rate_stream_mixed``, a little
above 32 because the count runs from the first completion to the last).

A pass stalled on an empty stream for 6144 cycles, with 1366 of its 2048
vectors left, completes 1397 cycles after its streams are closed, at
N = 2^16 in the full build and at N = 2^14 in the small build, against the
bound of 2088. The two tasks of other job slots queued behind it complete
1646 cycles (full) and 2414 cycles (small) after the close
(``stalled_pass_bound``).

These cases print ``ALU_STREAM_RATE`` and ``ALU_STALL_BOUND`` lines. The
figures of the small build come from ``make test`` and those of the full
build from ``make unit-long``, and ``python3 -m pytest -s dv/unit/alu`` runs
both benches.

Verification
------------

The unit testbench in ``dv/unit/alu`` connects ``agt_alu`` to the real
``agt_spad``, with a second scratchpad client for the testbench and stall
controls on the unit's read and write requests. Expected rows come from a
Python reference written from the subop table with exact integers. The cases
cover every subop with random and edge operands (0, 1 and q - 1, and q - 1
squared), every modulus width from 18 to 36 bits, in-place tasks, table values
in the last lane of a row and in the second table buffer, back-to-back tasks
of all sequencers with mixed moduli and ring degrees under random
backpressure on every handshake, a source outside the job's partition (the
task reads zeros and completes), and a reset in mid-traffic followed by a
task in the first cycle after it.

A stream model in the testbench answers the pull ports from per-stream queues
with random gaps and stalls the write port at random. The stream cases run
every subop with every set of up to two stream operands, with and without a
stream result (``stream_operands``), stream operands at every ring degree with
18, 27 and 36-bit moduli, q - 1 squared at the largest prime below 2^36 and a
stream squared (``stream_degrees_and_moduli``), random stream and row tasks of
all sequencers under stream gaps and scratchpad stalls
(``stream_mixed_traffic``), streams that turn to err vectors at the first, a
middle or the last vector (``stream_err_mid_pass``), the stalled pass above,
and a reset in mid-stream followed by a stream task in the first cycle after
it (``stream_reset_in_traffic``). Both builds are run with ``python3 -m pytest
dv/unit/alu``.
