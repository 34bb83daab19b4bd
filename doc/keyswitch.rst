Key switching
=============

KEYSWITCH runs in the sequencer of a job slot, like every other opcode. The
module agt_ksw plans its phases, and the sequencer runs each phase as threads
that walk limb programs of tasks on agt_strm, agt_ntt, agt_bconv and agt_alu.
Key limbs, accumulator limbs, the source limbs that ModDown reads and the
destination limbs never enter the scratchpad. They stream between memory and
the ALU, so the scratchpad holds only the constant table, the inputs of a
phase and one converted limb per output thread. The arithmetic, the
workspace, the operand overlap rules, the constant table and the job checks
are specified in the Interface specification, section KEYSWITCH, and the
reference model is ``dv/model/agt_model/ksw.py``.

The examples use the shape of the utilization target, N = 2^16, l = 48,
dnum = 3 (α = 16) and K = 16 special limbs. A limb is then 256 scratchpad rows
and 294,912 bytes, one limb transform takes 4096 butterfly cycles (about 4176
at the rate that ``make ntt-rate`` measures on consecutive limbs), and one ALU
pass over a limb takes 2048 cycles.

Arithmetic
----------

Digit j covers source limbs jα to min((j+1)α, l) - 1. ModUp converts the
digit's limbs to every ciphertext limb below l outside the digit and to the K
special limbs, the inner product multiplies each extended limb with both key
polynomials of the digit, and ModDown forms (acc - conv)·P^-1 with no rounding
term.

All of this is exact modular arithmetic, so the order of the sums does not
change a single bit. We use that freedom in two places. The product of a
digit's own limb with its key limb is added during ModDown instead of during
the digit, and ModDown converts with negated factors, so it produces -conv
and adds the accumulator to it.

Phases
------

The sequencer runs a KEYSWITCH as a list of phases, each a run of threads
that walk a limb program. agt_ksw holds the phase state, plans each phase
while the sequencer waits, and prepares the limb, the table indices and the
operand addresses of each thread. agt_ksw_setup derives the operand ranges
and checks their overlap before the first task, agt_ksw_size sizes the
partition, and agt_ksw_pass opens, tracks and closes the pass streams.

.. list-table:: Phases, in order
   :header-rows: 1
   :widths: 10 22 68

   * - Phase
     - Threads
     - Program of a thread
   * - TABLE
     - T table limbs
     - load the table limb
   * - DIN
     - the slice's limbs t of digit j
     - load source limb t, INTT under q_t, MULC by D̂_t^-1 from record b
   * - DOUT
     - every extended limb m outside digit j
     - BCONV of the slice into the thread's buffer, NTT, then for each
       component c a pass that multiplies the buffer with key limb (j, c, m)
       and adds accumulator limb m unless this is its first write, with the
       result written back to accumulator limb m
   * - MIN
     - the slice's special limbs k of component c
     - load accumulator limb l + k, INTT under p_k, MULC by (P/p_k)^-1
   * - MOUT
     - every ciphertext limb i
     - BCONV with the negated factors into the thread's buffer (-conv), NTT,
       then on an earlier slice a pass that adds -conv into accumulator limb
       i, and on the last slice a MAC of source limb i, key limb (t, c, i) of
       its own digit t and -conv into the buffer (w), and a pass that forms
       MODSWITCH of accumulator limb i and w with c0 = P^-1 and c2 = q_i - 1
       into destination limb i

Each digit runs DIN and DOUT once per input slice, and each component runs
MIN and MOUT once per slice of the special limbs. MODSWITCH computes
(a - b·c2)·c0, which with these constants is (a + b)·P^-1, so the finishing
step costs one pass.

The workspace needs no initial contents, because the first write of every
accumulator limb stores. agt_ksw gives each DOUT thread its own program for
that. A thread whose limb is written for the first time runs MUL, which is
every thread of digit 0's first slice and, in digit 1's first slice, the
threads of digit 0's own limbs. Every later write is a MAC. When the source is
a single digit (l ≤ α), no digit writes a ciphertext limb. The first ModDown
slice then stores -conv with ADDC of the zero record instead of adding it,
and a ModDown in one slice finishes with MULC by P^-1 (value 64(d + 1) + i of
the table) instead of MODSWITCH and reads no accumulator limb.

The MOUT threads walk the limbs in order, so agt_ksw steps the key polynomial
of the own digit on every α-th thread. A MOUT thread reads its source limb in
the MAC and writes its destination limb in the pass after it, which issues
only once the MAC has completed. Both ModDown phases read the source, so only
the second may write over it. agt_ksw runs the ModDown of component 1 first
when ADDR2 equals ADDR0, so a destination equal to the source is written only
in the last ModDown, limb by limb behind its reads. ADDR2 and ADDR3 must not
overlap each other.

.. list-table:: Operands of the pass of each program
   :header-rows: 1
   :widths: 22 26 26 26

   * - Pass
     - Scratchpad
     - Read streams
     - Write stream
   * - MUL, first write
     - converted limb
     - key limb
     - accumulator limb
   * - MAC
     - converted limb
     - key limb, accumulator limb
     - accumulator limb
   * - ADD, ModDown slice before the last
     - -conv
     - accumulator limb
     - accumulator limb
   * - store, first ModDown slice of a single digit
     - -conv
     -
     - accumulator limb
   * - own-limb MAC, last ModDown slice
     - -conv, overwritten by w
     - source limb, key limb of the own digit
     -
   * - MODSWITCH, last ModDown slice
     - w
     - accumulator limb
     - destination limb
   * - MULC, single digit in one ModDown slice
     - w
     -
     - destination limb

Buffers
-------

Every output thread holds one buffer of a ring of nine, and each buffer
belongs to one of nine output thread slots, so nine output threads are in
flight. A conversion group closes on every fourth thread and on the last.
Two groups are then in flight, and agt_bconv converts the next group while
the one before transforms and multiplies. A ring buffer is
released when the last pass that reads it has completed, not when the pass
starts, so a pass that stalls on a late stream never has its rows
overwritten.

With C = floor(7296/R) limb buffers of R rows and a table of T limbs,
agt_ksw_size reserves T + F + 9 limb buffers, where F = min(K, C - T - 9) is
the number of input buffers. Every shape that passes the job checks leaves
at least one input buffer, which an assertion in agt_cmd_disp checks, so a
KEYSWITCH never fails CAPACITY.

.. list-table:: Scratchpad use at N = 2^16, α = K = 16
   :header-rows: 1
   :widths: 40 20 20

   * - Area
     - Limb buffers
     - Rows
   * - Phase inputs, max(α, K)
     - 16
     - 4096
   * - Conversion ring
     - 9
     - 2304
   * - Constant table
     - 1
     - 256
   * - Total, of 7296
     - 26
     - 6656

A KEYSWITCH at N = 2^16 holds its partition for its whole run, about 1.6 M
cycles at the target shape. No NTT of another context at N = 2^16 (1024 rows)
can dispatch meanwhile. After the first 1024 cycles of its wait, jobs of
other contexts pass the waiting NTT only where their partitions end below its
reserved start (Interface, section Concurrency), so most of them wait too.

Slices
~~~~~~

A phase keeps at most F inputs resident. When a digit's α limbs or the K
special limbs exceed F, agt_ksw splits them into ceil(inputs/F) slices of
nearly equal size and runs the output phase once per slice. A slice of inputs
s to s + n - 1 converts with TASK_BCONVs whose ``table_idx`` is 64r + s for
record r, and agt_bconv takes factor i of the task from value 64r + s + i,
which stays in the record because s + n ≤ 64. The partial conversion of a
slice is transformed and multiplied into the accumulators like a whole one,
by the store-then-add rule above. In ModDown, a slice before the last stores
or adds its -conv into the accumulator in the workspace, and the last slice
runs the finishing passes. Because the conversion is linear and exact modulo
every output modulus, the result is the same bit for bit.

Slicing costs one more forward transform and inner product per output and
per extra slice, and nothing of the inputs is written back to memory. At
N = 2^16 with l = 48 it applies to dnum 1 (three slices of 16) and dnum 2 (two
slices of 12), and in the small build at N = 2^14 to dnum 1.

Constant table
~~~~~~~~~~~~~~

agt_ksw takes every constant from the job's table at ADDR1, which the TABLE
phase loads into its own limb buffers before the first digit. The record
layout is specified in the Interface specification, section KEYSWITCH.

Passes and their streams
------------------------

agt_ksw_pass keeps two passes of the job slot. Pass p owns stream ids 3p
(first read stream, the key limb, the accumulator limb or the source limb),
3p + 1 (second read stream, the accumulator limb of a MAC or the key limb of
the own-limb MAC) and 3p + 2 (write stream). A pass opens only the streams
that its operands and result name, so the own-limb MAC has no write stream
and the store and MULC passes have no read stream.

A thread asks for the pass of its current step when that step is a pass, or
for the pass of its next step once the task before it has issued, because
that task produces the pass's scratchpad operand. A pass behind a load is
asked for only once the load has completed. With KEYSWITCH jobs on two job
slots, the caps of the open passes of both could otherwise take the landing
slots that their loads wait for, and no pass would issue. The oldest thread
that asks gets a free pass.

agt_ksw_pass opens the streams of a pass one after the other in agt_strm,
through one opening port that agt_cmd_open shares among the sequencers
round-robin. Each read stream gets its cap at the opening, the pass's cap
divided by its read stream count, with the pass's cap taken from the load
streams of the other job slots as rule 4 gives it. A read opening whose cap
does not fit in the port's landing slots waits at the opening port and holds
it. agt_ksw_pass therefore opens every stream of one pass before the first
stream of its other pass, and while a job slot has a pass partly open,
agt_cmd_open takes openings from that job slot only. The partly-open flag is
a register of agt_ksw_pass, loaded from the pass state of the next cycle, so
the port can arbitrate early in the cycle and an opening still passes
through in the cycle it is offered. Every other cap in the sum then belongs to a pass that can issue, complete and end without the port,
or to a load stream, and a waiting opening gets its slots once some of them
have ended.

.. list-table:: Caps per port of a pass, by other job slots with a load task
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Build
     - none
     - one
     - two
     - three
   * - Full, base limit 4
     - 14
     - 12
     - 10
     - 8
   * - Small, base limit 8
     - 14
     - 10
     -
     -

The sequencer issues a pass to agt_alu only once every stream of the pass has
been taken by agt_strm (rule 8), and the task names the streams in
``src_sel``, ``src1_sel``, ``src2_sel`` and ``dst_sel``. The pass is retired
when its ALU task has completed and every one of its streams has sent its end
record, the write stream after its last B response, and only then are its
stream ids used again. A thread ends when its last pass completes, which
releases its ring buffer, while the pass itself may still wait for its write
stream.

Streams
~~~~~~~

A stream opening names the job slot, the stream id, the first address, the
block count and, for a read stream, its cap of landing slots. agt_strm sends
each read stream's vectors in order with the job slot and stream id. agt_alu
takes a vector of a stream only for the pass at the head of its lanes and
stalls the pass, not the unit's intake, while a stream is empty. The result
vectors go to agt_strm with the pass's write stream id. agt_pkg has the
stream id and the ``err`` bit in ``agt_stream_t`` and the stream selectors in
``agt_task_t``.

A stream that closes or fails before its end still delivers its remaining
vectors, as zero vectors with ``err`` set. This happens on a kill or fault of
the context, on SLVERR or DECERR of a block and on a job end. agt_alu then
runs the pass to its end at full rate, drops its results, and reports the
pass with ``err`` in its completion, as it does for a scratchpad read error.
A closed write stream drops the vectors it is given and takes them at full
rate.

A pass's streams open while its producer still runs, so on a kill or fault
some open streams usually belong to passes that agt_ksw has not issued and
never will, and nothing would pull or feed them. agt_ksw_pass therefore asks
agt_strm to discard the streams of every open pass it has not issued. A
discarded stream ends at once with ``err`` and delivers no vector, and a
discarded write stream drops its partial block. Every stream of the job then
ends, the job end can follow its last B response, and the next job of the job
slot finds its stream ids free.

A fault or kill in the middle of a pass ends the pass within the bound of
the Element-wise unit document, section How long a pass can hold the unit. agt_alu finishes every task of the job that is already in its
task table, which holds four tasks. An ALU task of another job slot therefore
waits at most four tasks of the KEYSWITCH, each of 8N/W + 64 cycles as the
Interface specification's stop time gives it, which is 8448 cycles at the
largest N of either build.

Phase steps
-----------

agt_ksw decides when the sequencer moves on to the next phase. It does not
wait for the whole phase before to end. Instead it looks at what the next
phase reads and writes, and waits only for the threads and passes that touch
the same buffers or accumulator limbs. The sequencer gives it the state it
needs, as levels, every cycle.

.. list-table:: Dependency state the sequencer gives agt_ksw
   :header-rows: 1
   :widths: 26 74

   * - Port
     - Meaning
   * - ``started_all_i``
     - every thread of the current phase has started
   * - ``ended_all_i``
     - every thread of the current phase has ended
   * - ``older_idle_i``
     - no thread of an earlier phase is still running
   * - ``convs_done_i``
     - no thread of the current phase has a BCONV step that has not completed
   * - ``special_done_i``
     - no thread of the current phase on a special limb is running, and no
       open pass belongs to one
   * - ``passes_idle_i``
     - no pass of the job slot is open
   * - ``earlier_idle_i``
     - no open pass belongs to a thread of an earlier phase

A pass belongs to the phase of the thread that opened it. A thread that is
still running when the phase steps becomes an older thread, and a pass that
it opens afterwards counts as earlier from its opening, as does a pass
granted in the cycle of the step itself.

.. list-table:: Step rules, with barrier = started_all, ended_all, older_idle and passes_idle all true
   :header-rows: 1
   :widths: 30 16 54

   * - Current phase
     - Next phase
     - The step waits for
   * - TABLE
     - DIN
     - barrier
   * - DIN
     - DOUT
     - started_all and ended_all
   * - DOUT with a slice or digit after it
     - DIN
     - started_all, older_idle, convs_done and earlier_idle
   * - DOUT of the last digit's last slice
     - MIN
     - started_all, older_idle, convs_done, earlier_idle and special_done
   * - MIN
     - MOUT
     - started_all and ended_all
   * - MOUT before the last
     - MIN
     - started_all, older_idle, convs_done and earlier_idle

DOUT and MOUT convert the inputs that every DIN or MIN thread must have
scaled, so they start once those threads have ended. The last group of the
output phase before may still run then, and its passes write accumulator
limbs that the new phase reads back. The data is in memory only after the
write stream's last B response, so the sequencer opens no pass of a DOUT or
MOUT thread while any older thread runs or any earlier pass is open
(``acc_wait_o`` of agt_ksw). Meanwhile the new phase converts and transforms
its first groups. A held thread must still be held when the phase steps
again, and it would not be as an older thread, so DOUT and MOUT step on only
once every earlier pass has ended. That costs little, because the hold lifts
a few hundred cycles after the older threads end and DOUT steps only at its
last conversion.

DIN and MIN only load their inputs, transform and scale them, so they need
nothing from the phase before except its input buffers. agt_bconv reads those
only for conversions, and a conversion that has completed has read every
input row it needs. The next DIN or MIN therefore starts as soon as the last
conversion of DOUT or MOUT has completed, while that phase's last group still
transforms and its passes still stream.

The NTT has nothing to do while agt_bconv converts the first group of a DOUT
or MOUT, 16,384 cycles at the target shape. The last group of the phase
before fills that gap (rule 2). The threads of the last conversion group of a
DOUT or MOUT that a DIN or MIN follows hold their forward transforms from
their start until that input phase has started every thread and issued its
last inverse transform. agt_ntt takes up to four transforms into its limb
contexts, so a transform issued as soon as its conversion completed would
queue the new inputs behind it and leave the NTT idle during the next
phase's first conversion. Special limbs that MIN loads next are never held,
because MIN waits for their passes. Input threads have slots of their own, so
the hold never delays an input thread. Other older threads still hold a
forward transform while a started input thread has not issued its inverse
transform (``yield_o`` of agt_ksw).

The first MIN loads the special limbs of the accumulator, which the last
digit's DOUT writes. That DOUT therefore converts the special limbs first and
then the ciphertext limbs of the other digits (rule 7), and MIN starts once
its conversions have completed and every special-limb thread and pass has
ended.

Table and input threads start in four thread slots of their own. Output
threads of every phase in flight share the nine output slots, one per ring
buffer, and a slot with its buffer is free again only once its thread has
ended. Held or older output threads therefore never keep an input thread
from starting.

Concurrent assertions in agt_cmd_seq and agt_ksw_pass check these hazards:

* No input buffer is loaded while any thread has a BCONV step outstanding.
* No accumulator limb is read by a pass while another pass's write stream to
  that limb is open, and no workspace limb is read before the end record of a
  write to it.
* No destination pass issues for limb i before as many passes have read
  source limb i as destination limb i has had writes, so each ModDown reads
  before it writes.
* No source limb is loaded after the first destination pass has issued, and
  no destination pass issues while a DIN thread runs.
* MIN loads no special limb while a special-limb thread or pass of DOUT is
  still open.
* No pass is opened into a pass entry that is in use, and no pass is issued
  without all its streams open.
* No stream id opens again before its end record, no stream opens to read a
  workspace limb while a write stream to it has not ended, and at most six
  streams and two write streams of a job slot are open at once.
* No older thread issues a forward transform while the hold of rule 2
  applies, and no thread of a held last group issues its forward transform
  before the next input phase's last inverse transform.

Kill and fault
--------------

A kill or fault stops the sequencer from issuing and from opening streams.
agt_ksw_pass then discards every stream that it opened for a pass not yet
issued, and waits for the end record of every stream it opened. The job ends
only after that, and after every issued task has completed.

The first pass whose ALU task completes with ``err`` holds the job's cause
until its end records are in. If one of its read streams failed the cause is
READ, else if its write stream failed it is WRITE, in both cases with the
stream's first failed block in FAULT_ADDR, and otherwise it is the cause of
the ALU completion, which comes from the scratchpad. A write stream that fails
under a pass whose ALU task completed cleanly gives WRITE with its block
address. Errors of discarded streams are not causes.

With two phases in flight, the older threads stop issuing like the new ones,
and their issued tasks count as outstanding until they complete. The passes
of both phases are in the same two pass entries, so the discard and the wait
for end records cover them alike. The stop time of the Interface
specification still holds, because it counts the tasks each unit holds and
not the phases they belong to. A thread held by rule 2 or by the accumulator
wait has issued nothing for the held step, so it adds nothing to the stop
time.

agt_bconv takes the BCONV tasks of a conversion group one by one and holds
the group open, with its arbiter on the job slot, until the group's last
task. A kill or fault between two tasks of one group would leave the group
open, its issued tasks without completion and the job without an end. The
sequencer therefore issues a group's first BCONV only once every member has
started and holds its constants, and after an abort it still issues the
BCONV tasks of a group that has begun, so every group closes and completes.

Streaming schedule
------------------

The schedule below is what ``dv/model/ksw_budget.py`` models and what reaches
the utilization target in the budget. The RTL follows it with the
differences listed in the section Differences from the streaming schedule.

Overlap rules
~~~~~~~~~~~~~

The NTT has the most work of any unit, 1,336,276 cycles at its measured rate,
so the schedule is built to keep it busy. The other units then have some
slack in every phase.

1. Inputs are released when the last conversion group of a phase ends. The
   next phase's limbs load into them at once, and up to four spare input
   buffers let some of them load earlier. TASK_BCONV takes input i from
   ``src_row + i·R``, so a phase's inputs must lie in consecutive buffers in
   digit order, and the window of a phase alternates between the two ends of
   the input area. Slices count as windows of their own.
2. The transforms of a phase's last conversion group wait for the next
   phase's inverse transforms. They run while agt_bconv converts the next
   phase's first group, which would otherwise leave the NTT idle for 16,384
   cycles. A group that holds a limb the next phase loads does not wait,
   because that load waits for the group's passes. This happens when the last
   digit has so few outputs that its last group holds special limbs, for
   example at l = 4 with α = 4 or 2 and at l = 3 with α = 4. In the RTL it
   does not arise, because MIN starts only once every special-limb thread has
   ended.
3. Conversion outputs live in a ring of limb buffers, each released when the
   last ALU pass that reads it has completed. With n inputs and m outputs in a
   group the conversion writes a row every 4·max(n, m) cycles and the ALU
   reads one every 8.
4. A KEYSWITCH takes the landing slots that the load streams of the other job
   slots leave on each port, so that the limits on a port add up to at most
   32 (Memory streaming document, section Sharing the landing slots). While
   its passes are open, no load stream holds the boost, and every other job
   slot with a load task keeps its base limit (4 per port in the full build,
   8 in the small build). The job's limb load stream has a cap of 4 per port
   in both builds, and each of its two open ALU passes gets an equal share of
   the rest, at most 14. A load stream of another job slot that gets its
   first task while the open passes hold larger caps starts requesting once
   those passes have ended, which takes two passes of the KEYSWITCH at most.
   Each read stream of a pass has its own cap, the pass's cap divided by the
   number of its read streams (7 and 7, or 14). agt_alu takes the two streams
   of a pass in step, so a stream that held the whole cap would leave the
   other no slot and the pass would hang. A pass's streams open when the task
   that produces the pass's scratchpad operand starts and at most one other
   pass of the job is open. A pass is open from its streams' opening until it
   has completed and its write stream has ended with its last B response. At
   most two passes hold slots, and the six stream ids of a job slot are
   enough.
5. In the full build, limb loads go ahead of the stream reads of ALU passes on
   the read ports. The load stream's cap of four slots per port holds it to
   about 76 bytes per cycle of the ports' 256 at 200 cycles of latency, so
   the passes keep the rest. In the small build the stream reads go first, so
   the ALU's passes do not lose nearly a third of the one port to the loads.
   The order is set per build in the configuration struct.
6. In every digit but the last, outputs whose accumulator limb must be read
   are spread evenly among those without one. A pass with two streams needs
   288 bytes per cycle against the ports' 256, so these passes are kept apart.
7. The last digit converts the special limbs first, so ModDown can load them
   as soon as that digit's inputs are released.
8. agt_ksw issues a pass with streams to agt_alu only once its streams are
   open. agt_alu runs its tasks in order and stalls the pass at its head while
   a stream is empty, so a pass issued early would hold the ALU for a memory
   latency in front of a pass whose data has landed. In ModDown this would
   happen to nearly every limb, because the NTT runs ahead of the ALU there.

Memory traffic
~~~~~~~~~~~~~~

.. list-table:: Limb transfers at N = 2^16, l = 48, dnum 3, K = 16
   :header-rows: 1
   :widths: 30 35 35

   * - Phase
     - Reads
     - Writes
   * - Digit 0
     - 1 table, 16 source, 96 key
     - 96 accumulator
   * - Digit 1
     - 16 source, 96 key, 64 accumulator
     - 96 accumulator
   * - Digit 2
     - 16 source, 96 key, 96 accumulator
     - 96 accumulator
   * - Each ModDown
     - 16 special, 48 source, 48 key, 48 accumulator
     - 48 destination
   * - Total
     - 817
     - 384

A limb takes 1152 cycles at 256 bytes per cycle, so the reads need 941,184
cycles and the writes 442,368. The RTL moves the same limbs.

Budget
~~~~~~

``dv/model/ksw_budget.py`` builds the task graph of the schedule for a shape
and a build, and list-schedules it over the NTT, agt_bconv, the ALU and the
read and write ports. Each unit starts its ready task of highest priority
whenever it is free. Tasks carry their latencies (200 cycles for memory), and
buffers and landing slots are taken from shared pools with the caps of rule
4. Every stream moves in chunks of one 1 KiB block on every port, the grain
at which landing slots are taken and freed, so a limb at N = 2^16 is 72
chunks. A pass with streams holds the ALU from its issue to its last chunk,
as the ALU's in-order task table does, and stays open until its write
stream's last B response. Times are kept as fractions of a cycle, so a rate
below peak is not rounded up chunk by chunk. The script stops with an error
if the slot pool is ever over-committed or if the schedule deadlocks.

.. code-block:: text

   python3 dv/model/ksw_budget.py --build full --dnum 3
   python3 dv/model/ksw_budget.py --all
   python3 dv/model/ksw_budget.py --build full --dnum 3 --form rtl
   python3 dv/model/ksw_budget.py --build full --dnum 3 --other-streams 1
   python3 dv/model/ksw_budget.py --build full --dnum 3 --latency 400 --stream-rate 97.4

Each unit runs at the rate its own testbench measured on the RTL. The rates
are the script's defaults and can be set on the command line
(``--ntt-rate``, ``--ntt-forward-rate``, ``--ntt-inverse-rate``,
``--bconv-rate``, ``--alu-rate``, ``--load-rate``, ``--stream-rate``, in
percent of peak).

.. list-table:: Unit rates of the budget
   :header-rows: 1
   :widths: 34 22 22 22

   * - Rate
     - Full build
     - Small build
     - Make target
   * - Transform, consecutive limbs at the largest N, forward and inverse
     - 98.09%, 98.08%
     - 98.05%, 98.00%
     - ``make ntt-rate`` (agt_ntt unit)
   * - Conversion, back-to-back groups of four outputs (N = 2^13 full, 2^12
       small)
     - 253.5 of 256 MACs per cycle
     - 63.8 of 64
     - ``make unit-long`` (full) and ``make test`` (small), agt_bconv
       unit, rate
   * - ALU pass, back-to-back tasks (N = 2^12)
     - 32.00 coefficients per cycle
     - 8.00
     - ``make unit-long`` (full) and ``make test`` (small), agt_alu unit,
       rate_add and rate_modswitch
   * - Read ports, one load stream, 200-cycle latency (400 cycles)
     - 99.6% (75.4%)
     - 99.6% (60.5%)
     - ``make strm-rate``
   * - Read ports, two pass read streams in step, 200-cycle latency
     - 97.4%
     - 78.1%
     - ``make strm-rate`` (``STRM_READ_RATE``)

A pass with one read stream takes the rate of two streams in step. Writes run
at the full port rate, which no testbench has measured. The pipeline
latencies of agt_bconv (70 cycles after its MACs) and of an ALU pass (33
cycles beyond its rows) are those their unit testbenches measured, and the
NTT's 128 cycles are a design value. No testbench has measured pass streams at
400 cycles of latency, so the script stops at such a latency unless
``--stream-rate`` gives a rate, and the 400-cycle rows below are estimates.

.. list-table:: Budget at N = 2^16, l = 48, dnum 3, K = 16, 200-cycle latency, measured rates (busy cycles per unit), ``make ksw-budget``
   :header-rows: 1
   :widths: 16 14 12 14 12 14 12

   * - Phase
     - Cycles added
     - NTT
     - Conversion
     - ALU
     - Read ports
     - Write ports
   * - Digit 0
     - 359,717
     - 267,255
     - 198,547
     - 229,376
     - 133,207
     - 110,592
   * - Digit 1
     - 293,324
     - 267,255
     - 198,547
     - 229,376
     - 207,746
     - 110,592
   * - Digit 2
     - 306,990
     - 267,255
     - 198,547
     - 229,376
     - 245,594
     - 110,592
   * - ModDown 0
     - 284,016
     - 267,255
     - 198,547
     - 229,376
     - 188,822
     - 55,296
   * - ModDown 1
     - 222,361
     - 267,255
     - 198,547
     - 229,376
     - 188,822
     - 55,296
   * - Total
     - 1,466,407
     - 1,336,276
     - 992,735
     - 1,146,880
     - 964,192
     - 442,368

The job performs 456.1 M useful products (167.8 M butterfly multiplications,
251.7 M conversion MACs and 36.7 M ALU products) on 416 lanes, so the budget
gives a utilization of 456.1 M / (416 × 1,466,407) = 74.8%, against a target
of 70%. The NTT alone needs 1,336,276 cycles (91.1% of the job). Of the
130,131 cycles beyond it, about 19,000 are the start of the job (the first
load and the first conversion group), about 23,000 are phase changes where
the NTT waits for the next phase's first loads, and about 13,000 are the last
group's tail. The other 75,000 are gaps of up to 4,900 cycles before a
conversion group, nearly all of them where agt_bconv waits for a ring buffer
because an ALU pass still waits on its streams. The scratchpad ports are
37.7% busy for reads and 19.8% for writes.

.. list-table:: Target shape under other rates, read orders and slot caps
   :header-rows: 1
   :widths: 30 10 26 16 18

   * - Read order and caps per port (passes, passes, loads)
     - Latency
     - Rates
     - Cycles
     - Utilization
   * - Loads first, 14, 14, 4 (the schedule)
     - 200
     - measured
     - 1,466,407
     - 74.8%
   * - Streams first, 14, 14, 4
     - 200
     - measured
     - 1,492,103
     - 73.5%
   * - Loads first, 12, 12, 8
     - 200
     - measured
     - 1,524,669
     - 71.9%
   * - Loads first, 14, 14, 4
     - 200
     - transform at 98%
     - 1,466,690
     - 74.8%
   * - Loads first, 14, 14, 4
     - 200
     - pass streams at the load stream's 99.6%
     - 1,459,679
     - 75.1%
   * - Loads first, 14, 14, 4
     - 200
     - every unit and port at peak
     - 1,448,927
     - 75.7%
   * - Loads first, 14, 14, 4
     - 400
     - pass streams at 97.4%
     - 1,980,975
     - 55.3%
   * - Loads first, 12, 12, 8
     - 400
     - pass streams at 97.4%
     - 2,167,771
     - 50.6%

A pass with two streams needs 288 bytes per cycle, and 14 slots per port hold
just enough data for that at 200 cycles of latency. At 400 cycles every cap
falls far short, so the budget is sensitive to memory latency and to the
landing slots far more than to the unit rates.

.. list-table:: Target shape beside load streams of other job slots (rule 4), 200-cycle latency, measured rates
   :header-rows: 1
   :widths: 30 22 24 24

   * - Other job slots streaming
     - Caps per port (passes, passes, loads)
     - Cycles
     - Utilization
   * - none
     - 14, 14, 4
     - 1,466,407
     - 74.8%
   * - one
     - 12, 12, 4
     - 1,533,547
     - 71.5%
   * - two
     - 10, 10, 4
     - 1,659,003
     - 66.1%
   * - three
     - 8, 8, 4
     - 1,845,255
     - 59.4%

In the schedule the target is therefore met while at most one other job slot
has a load stream on the ports. In the small build the dnum 3 shape falls
from 49.3% to 47.0% beside one other job slot (10, 10, 4).

.. list-table:: Largest shapes of each build, 200-cycle latency, K = α, measured rates, ``make ksw-budget``
   :header-rows: 1
   :widths: 10 9 7 8 16 16 14 16

   * - Build
     - N
     - l
     - dnum
     - Inputs
     - Cycles
     - Utilization
     - Pass streams at 99.6%
   * - full
     - 2^16
     - 48
     - 1
     - 3 slices
     - 2,592,925
     - 58.6%
     - 58.8%
   * - full
     - 2^16
     - 48
     - 2
     - 2 slices
     - 2,196,771
     - 53.0%
     - 53.3%
   * - full
     - 2^16
     - 48
     - 3
     - resident
     - 1,466,407
     - 74.8%
     - 75.1%
   * - full
     - 2^16
     - 48
     - 4
     - resident
     - 1,633,911
     - 67.3%
     - 67.8%
   * - small
     - 2^14
     - 24
     - 1
     - 2 slices
     - 979,534
     - 47.5%
     - 51.4%
   * - small
     - 2^14
     - 24
     - 2
     - resident
     - 630,344
     - 60.0%
     - 64.9%
   * - small
     - 2^14
     - 24
     - 3
     - resident
     - 754,546
     - 49.3%
     - 55.8%
   * - small
     - 2^14
     - 24
     - 4
     - resident
     - 876,269
     - 44.0%
     - 49.6%

Only the target shape is held to 70%. The small build's ALU has a quarter of
the full build's lanes while its transforms at N = 2^14 are shorter, so the
ALU is nearly as busy as the NTT in every phase (114,688 against 116,984
cycles at dnum 3). Its one read port, at the 78.1% that two pass streams in
step reach, is the busiest unit of digits 1 and 2 and costs 4 to 6.5 points
against pass streams at 99.6% (last column). Sliced shapes count only the
products of the unsliced algorithm as useful.

``--form rtl`` builds the schedule that the RTL runs. It has nine ring
buffers and no spare input buffers, takes the outputs in the RTL's thread
order without spreading, gives output threads nine slots (one per ring
buffer) and table and input threads four slots of their own, each held from
a thread's first task to its last, and steps phases as the section Phase
steps gives. At the target shape it gives 1,499,590 cycles (73.1%) and in
the small build at N = 2^14, l = 24 and dnum 3 802,505 cycles (46.3%), with
the same limbs moved and every unit as busy as in the schedule. The late
transforms of rule 2 are worth 1.8 points. With eight output slots
(``--threads 8``) the form gives 69.8%, with or without the four input slots
(``--input-threads 0`` shares one pool), because the ninth output slot is
what lets the next conversion group start one thread earlier.

.. list-table:: RTL form at the target shape, busy cycles per unit
   :header-rows: 1
   :widths: 16 14 12 14 12 14 12

   * - Phase
     - Cycles added
     - NTT
     - Conversion
     - ALU
     - Read ports
     - Write ports
   * - Digit 0
     - 369,478
     - 267,255
     - 198,547
     - 229,376
     - 133,207
     - 110,592
   * - Digit 1
     - 300,840
     - 267,255
     - 198,547
     - 229,376
     - 207,746
     - 110,592
   * - Digit 2
     - 315,499
     - 267,255
     - 198,547
     - 229,376
     - 245,594
     - 110,592
   * - ModDown 0
     - 291,252
     - 267,255
     - 198,547
     - 229,376
     - 188,822
     - 55,296
   * - ModDown 1
     - 222,521
     - 267,255
     - 198,547
     - 229,376
     - 188,822
     - 55,296
   * - Total
     - 1,499,590
     - 1,336,276
     - 992,735
     - 1,146,880
     - 964,192
     - 442,368

The budget's own tests are in ``dv/model/test_ksw.py``.
``test_budget_slot_pool_never_deadlocks`` runs the largest shapes of both
builds for dnum 1 to 4, ``test_budget_small_shapes_never_deadlock`` the
shapes of the top-level KEYSWITCH tests on both builds, and
``test_budget_rtl_forms_never_deadlock`` the RTL's form at both sets of
shapes. Each checks that every task starts and that every buffer and slot is
returned. ``test_budget_at_measured_rates`` requires 73% at the target shape
at the measured rates and with the transform at 98%, which leaves three
points of the 70% target for the RTL's own losses.
``test_budget_caps_beside_other_job_slots`` checks the caps of rule 4 against
the 32 slots.

What the units must provide
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The budget holds only if the units behave as the script assumes.

* agt_alu takes any of its operands from a read stream instead of a
  scratchpad row, up to two streams per pass, and can send its result to a
  write stream. It runs passes back to back without a bubble, stalls, not
  drops, when a stream is late, and ends a pass whose stream closed or failed
  as the section Streams says.
* agt_strm opens a stream when agt_ksw asks and gives each read stream the
  cap agt_ksw names. It tells agt_ksw which other job slots' load streams
  have a task, holds back one that gets its first task until the open passes'
  caps leave room for its base limit, grants no boost while a KEYSWITCH has a
  pass open, puts the address of the first failed block in a stream's end
  record, and discards a stream on agt_ksw's request. It orders limb loads
  and pass streams on a read port as rule 5 gives, reads two pass streams in
  step at the measured rate, limb loads at the load stream's rate, and
  writes at the full port rate.
* agt_bconv converts a group of four outputs from n inputs in max(n, 4)·N/64
  cycles at peak in the full build, takes factor i from value
  ``table_idx + i``, and honours negated factors like any others.
* agt_ntt overlaps consecutive limbs at 98% of peak or better and takes the
  limbs of the next phase ahead of the last group's outputs, in the order
  agt_ksw issues them.

Differences from the streaming schedule
---------------------------------------

The RTL adds the own-limb products in ModDown as the schedule does and moves
the schedule's 1201 limbs (817 reads, the table included, and 384 writes). It
differs from the schedule in these points, which ``--form rtl`` of the budget
models.

* There are no spare input buffers (rule 1). The next DIN or MIN starts once
  the last conversion of the phase before has completed, so no input of the
  next window loads earlier. Spares would need a larger partition and a
  per-thread load gate on the conversions of the phase before. We estimate
  their gain at about 0.9 points in the full build and 2 points in the small
  build, from a hand calculation rather than a budget option.
* DOUT and MOUT start once their inputs are loaded, but their passes wait for
  every older thread and every earlier pass, not only for the writes of their
  own accumulator limbs. In the budget the finer wait gains under 0.1 points.
* Two-stream passes are not spread among single-stream ones (rule 6). Only the
  DOUT of digit 1 has both kinds, and spreading them gains 0.1 points. The
  unit bench's ksw_spread checks the even spread and is an expected failure.
* The ring has nine buffers, one per output thread slot, instead of ten, so F
  is C - T - 9.
* Threads take nine output slots and four table and input slots, which the
  schedule does not limit.
* A pass whose scratchpad operand comes from a load opens after the load
  completes rather than when it starts. Rule 4 does not cover two KEYSWITCH
  jobs at once, and their caps can add up to more than a port's slots.
  agt_strm then holds the later opening back until the slots are free, and
  passes open one at a time across the job slots as the section Passes and
  their streams gives.

Measured rate
-------------

``make ksw-rate`` runs one KEYSWITCH per build at 200-cycle latency, alone and
then beside one context that keeps its ring filled with NTT jobs. It reports
the job's cycles, the multiplier utilization as the budget counts it, the
cycles per phase from a testbench probe of agt_ksw's phase register, and
prefetch efficiency from counters of prefetched and claimed blocks.
``test_ksw_utilization_target`` of the full build fails below 70%.

The figures below were measured on commit 2c704c2.

.. list-table:: ``make ksw-rate``
   :header-rows: 1
   :widths: 26 16 14 22 22

   * - Run
     - Cycles
     - Utilization
     - Budget, RTL form
     - Prefetch claimed of issued
   * - Full, N = 2^16, l = 48, α = K = 16, alone
     - 1,559,357
     - 70.3%
     - 1,499,590, 73.1%
     - 145,372 of 145,388 (100.0%)
   * - Full, beside NTT jobs
     - 1,595,389
     - 68.7%
     - 1,570,035, 69.8%
     - 153,933 of 153,993 (100.0%)
   * - Small, N = 2^14, l = 24, α = K = 8, alone
     - 772,678
     - 48.1%
     - 802,505, 46.3%
     - 15,131 of 15,184 (99.7%)
   * - Small, beside NTT jobs
     - 838,238
     - 44.4%
     - 835,107, 44.5%
     - 16,332 of 16,433 (99.4%)

The largest degree of a table hit reached its cap of 16 in both builds.
Beside the KEYSWITCH the NTT context lost 80.9% of its transform rate in the
full build and 68.8% in the small build.

.. list-table:: Cycles per phase, job alone, ``make ksw-rate``
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Digit or ModDown
     - Full, DIN or MIN
     - Full, DOUT or MOUT
     - Full, budget of RTL form
     - Small, DIN or MIN
     - Small, DOUT or MOUT
   * - Digit 0
     - 69,301
     - 210,006
     - 369,478
     - 33,987
     - 85,319
   * - Digit 1
     - 74,896
     - 235,251
     - 300,840
     - 40,596
     - 102,955
   * - Digit 2
     - 77,149
     - 254,231
     - 315,499
     - 46,683
     - 121,830
   * - ModDown 0
     - 74,920
     - 230,173
     - 291,252
     - 48,072
     - 107,083
   * - ModDown 1
     - 75,491
     - 256,303
     - 222,521
     - 43,828
     - 140,690

A phase's cycles run from its start to the start of the next one, so the last
group's transforms and passes show under the next DIN or MIN. The table load
(1,400 cycles) and the 236 cycles before the first phase are not in the
table. The full build runs 4.0% (59,767 cycles) above the budget of its own
form, most of it in ModDown 1, which takes 1.5 times its budget figure. Each
MOUT thread runs two passes, the own-limb MAC and the finishing pass, and
keeps its ring buffer and thread slot until the second has completed, which
the budget does not model. The budget and the phase probe also place the
phase boundaries differently, so the per-phase comparison is approximate.
