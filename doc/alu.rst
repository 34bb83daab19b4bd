Element-wise unit
=================

``agt_alu`` runs the element-wise subops of a TASK_ALU over a whole limb
buffer of the scratchpad. It reads the operand rows of the task, pushes their
coefficients through ``AGT_CFG.alu_lanes`` arithmetic lanes (32 in the full
build, 8 in the small build) and writes the result rows back. Each lane is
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
full build each of these RAMs, and each result RAM of the store, is split
into two halves of 16 lanes, so none passes 4096 bits and the flow builds
these shallow buffers from flops instead of tiling deep macros. A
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

A subop names its constants by ``table_idx`` = v, with c0, c1 and c2 the table
values v, v + 64 and v + 128. The unit reads only the ones it needs: c0 for
MULC, c1 for ADDC, c1 and c2 for MULADDC, c1 for RED, c0 for RESCALE and c0
and c2 for MODSWITCH. Value v + 64k lies in table row t = (v + 64k) / W, which
is row t mod R of buffer t / R. Because the buffers are consecutive, the row
address is simply ``table_row + t``, with rotation ``skew(t mod R)``. For
example, in the full build at N = 2^12 (R = 16) a MODSWITCH with v = 4000
reads c0 from row 15 lane 160 and c2 from row 16 lane 32, which is row 0 of
the second buffer and is read with rotation ``skew(0)``.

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
     - One completion per task with its job and tag, ``err`` always zero
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out
     - Scratchpad read client, one row per request
   * - ``rd_rsp_valid_i``, ``rd_rsp_i``
     - in
     - Read data, SPAD_RD_LATENCY cycles after the request handshake
   * - ``wr_req_valid_o``, ``wr_req_ready_i``, ``wr_req_o``
     - out
     - Scratchpad write client, one row per request

The type parameters ``task_t``, ``done_t``, ``rd_req_t``, ``rd_rsp_t`` and
``wr_req_t`` default to the package structs. The unit reads ``job``, ``tag``,
``subop``, ``log_n``, ``consts.q``, ``consts.mu``, the five row fields and
``table_idx`` of a task. No port accepts a transfer in the first cycle after
reset.

A read response with ``err`` set is taken as zeros. The scratchpad faults the
job for it, so the task still completes and the sequencer ends the job.

Rules for the sequencer
-----------------------

* ``log_n`` is between the build's limits, q is odd with 2^17 < q < 2^36 and
  ``mu`` is its Barrett constant.
* Every operand and constant is below q, except the operand of RED.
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
were measured at 32.00 coefficients per cycle in the full build and 8.00 in
the small build, one coefficient per lane per cycle, both for ADD and for
MODSWITCH with its two table reads per task (testbench cases ``rate_add`` and
``rate_modswitch``). The operand reads take at most three of every eight read
cycles, and the writes one in eight.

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
task in the first cycle after it. Both builds are run with
``python3 -m pytest dv/unit/alu``.
