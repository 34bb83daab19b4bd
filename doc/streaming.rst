Memory streaming
================

agt_strm moves all data between the block and memory in 1 KiB blocks, one
16-beat burst each, through four AXI ports in the full build and one in the
small build. Each port has 32 read landing slots and 32 outstanding writes.
Each sequencer has a load stream that unpacks whole limbs into the
scratchpad, and agt_ksw opens pass read and write streams that carry key and
accumulator limbs straight between memory and agt_alu. Stores, descriptor
fetches and status writes share the same ports. The read slot protocol below
makes sure every read is consumed once or dropped, and the prefetcher of the
Architecture document, section Streaming and prefetch, runs ahead of the
demand reads.

Load streams
------------

Every sequencer has one load stream. It takes up to two LOAD tasks, so the
sequencer can hand over the next limb while the current one is still landing
and the stream never waits a memory latency between limbs. The stream requests
the blocks of both tasks in order, and the unpacker writes the rows of the
current task only. When the current task's last row pair is written, its
completion goes out with its own tag and the queued task becomes current.
Completions therefore come in task order.

A stream counts the blocks it holds on each port, from the request until the
unpacker has read the block, and stops requesting on a port at its limit
there. Every stream has a base limit of 4 blocks per port in the full build
and 8 in the small one. One stream at a time also holds a boost, which takes
it to 20 blocks per port in the full build (80 blocks over four ports, 320
cycles of data at the full rate) and to 16 in the small one. The boost leaves
room on each port for the base limits of the other streams and for the
owner's share of one prefetch run of degree 16, whichever needs more. In the
full build that is 12 slots for three base limits, in the small build 16
slots for a run that goes to its one port. The limits on one port add up to
32 in the full build (4 x 4 + 16) and 24 in the small one (2 x 8 + 8).

The boost goes round-robin to the streams that have a task. Its owner keeps it
across its tasks and gives it back when it has no task left, or when it
completes a task while another stream wants the boost. From then on the owner
requests within its base limit, and the boost is granted again only once the
owner holds no more than the base limit on every port. The limits on a port
therefore stay within its 32 slots in every cycle, as the read slot protocol
below requires.

An abort or a read error of the current task stops the stream. The pairs
already handed to the unpacker finish, the stream sweeps every slot it has
claimed for either task and waits for its bursts to drain. After an abort it
completes the current task and the queued one killed, in that order. After a
read error only the current task completes with the error, and the queued task
starts over from its first block, because a block faults only the task that
consumes it. For the same reason a read error in a block of the queued task
shows once that task is current, and its completion carries the address of
that block, as the Interface specification requires in section Faults and
kill. A sequencer may hand over a second LOAD of its job slot before the
first one completes, and never more than two.

agt_strm also tells each sequencer whether any port holds a landing slot for
its job (``read_busy``). A slot counts from its allocation, through the wait of
its AR in the port's queue, until it is freed. A read error completes the load
before the sequencer aborts the job, and until then the prefetcher may go on
reading the operand. So the sequencer of an aborted job waits for the bit to
fall before it requests the status write. The abort drops the job's unclaimed
slots and the streams sweep their claimed ones, so the bit falls once the
memory has answered the job's last burst. A job that ends normally does not
wait, because its unclaimed landed prefetches are only dropped by the job end.

Note that once the current task has handed its last pair to the unpacker,
the stream's window of landed blocks already lies on the first blocks of the
queued task. The stream therefore checks the window for read errors only
while the current task still has a pair to hand out, and a failed block
there is left to the queued task.

The unit testbench measures one stream of back-to-back whole limbs in
adaptive mode (``dv/unit/strm/test_strm_rate_full.py`` and
``test_strm_rate_small.py``, run by ``make strm-rate``). The figure is
bytes per cycle between the first and the last of four completions, as a share
of the read ports' bandwidth (256 B per cycle full, 64 B small). The memory
model either returns the oldest due burst first or picks a random due burst
for each beat, as AXI allows.

.. list-table:: One load stream, share of the read bandwidth
   :header-rows: 1

   * - Build, N
     - Latency
     - Oldest first
     - Random
   * - Full, 2^16
     - 0
     - 99.6%
     - 99.6%
   * - Full, 2^16
     - 200
     - 99.6%
     - 99.6%
   * - Full, 2^16
     - 400
     - 75.4%
     - 68.8%
   * - Small, 2^14
     - 0
     - 99.6%
     - 97.7%
   * - Small, 2^14
     - 200
     - 99.6%
     - 64.2%
   * - Small, 2^14
     - 400
     - 60.5%
     - 44.7%

At 400 cycles the stream is bound by its limit, because 80 blocks last 320
cycles at the full rate and 16 blocks on the small build's port last 256.
With random order every due burst of a port gets beats in turn, so blocks
land late and out of order, and landed blocks wait in their slots for the
ones the unpacker needs first. The small build's 16 blocks per stream then
fall short at 200 cycles. The full build's 80 blocks do not.

At the job level the load stream is not what limits an ADD or MUL job of
``make alu-rate``. That test prints two figures, the whole job from doorbell
to status against the read bound (``of_read_bound``), and the difference
between the 8-limb and the 6-limb job (``steady_of_read_bound``). ADD and MUL
give the same cycle counts, so the table gives one figure for both.

A thread of ADD, SUB or MUL loads its operands into buffers A and B and then
runs its ALU pass. The sequencer issues the thread's second LOAD while its
first is still in flight, so the loads run A0, B0, A1, B1 and so on, the ALU
pass of limb i can start as soon as B_i has landed, and the second load in
flight still hides the memory latency. MAC loads its three operands the same
way, one behind the other, and RESCALE and MODSWITCH their table and last
limbs.

.. list-table:: ADD and MUL of 8 limbs, ``make alu-rate``
   :header-rows: 1

   * - Build
     - Whole job, no latency
     - Steady, no latency
     - Whole job, 200 cycles
     - Steady, 200 cycles
   * - Full (N = 2^16)
     - 82.4%
     - 96.5%
     - 80.2%
     - 96.5%
   * - Small (N = 2^14)
     - 82.1%
     - 96.5%
     - 78.8%
     - 94.7%

The steady figure is a difference of two jobs, so it follows single slips
and moves by several points between runs.

The whole job cannot come near the read bound. After its last read it still
waits for its last ALU pass (8R + 31 = 2,079 cycles for an ADD at R = 256
rows, against 2,304 cycles of reads per limb pair) and its last STORE (1,152
cycles in either build), which no load can hide. In the small build with no
latency the last read request goes out 18,857 cycles after the doorbell and
the status 22,461 cycles after it, so an 8-limb job reaches at most about 84%
however the loads are ordered.

In steady state the port does not set the rate. A trace of the AXI
ports of the 8-limb ADD with no latency, outside the suite, shows the STOREs
of consecutive limbs starting exactly 2,387 cycles apart in both builds,
while an ADD pass alone takes 2,079. The first write of a limb's result
follows the last read request of its B limb by 2,368 to 2,563 cycles in the
small build and by 2,445 to 2,468 cycles in the full build. In the small
build the reads of a limb pair take between 2,278 and 2,582 cycles, and read
data is on the port in 97.4% of the cycles from the first request to the
last beat. In the full build the reads of a pair keep the ALU's pace of
about 2,390 cycles. The pass runs beside the unpacker's writes of the next
pair and the packer's reads of the previous result, which share the
scratchpad's one read and one write per cycle with it, and we suspect that
the ALU's row reads lose cycles to them. This has not been traced inside the
block.

Queued loads have directed tests of their own in
``dv/unit/strm/strm_queue_tests.py``, run on both builds. Each also checks in
every cycle that no stream claims more slots of a port than the base limit and
the boost, and that at most one stream is above the base limit on a port.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - queued_loads_in_order
     - Six loads of one sequencer at random N and at addresses that jump
       between ports. Every task after the first is accepted before the one
       ahead of it completes, completions come in task order, and all rows are
       exact.
   * - queued_loads_every_stream
     - Three loads on every sequencer at once with 100 to 200 cycles of
       latency. The boost moves between streams, and every stream completes in
       order with exact rows.
   * - kill_with_queued_load
     - An abort 400 cycles into two queued loads at the largest N. Both
       complete killed, in order, after the last beat of the job, no slot is
       left, and the next job loads both limbs exactly.
   * - read_error_busy
     - SLVERR on the third block of a load at the largest N with adaptive
       prefetch into a second limb of the operand, 100 to 200 cycles of
       latency and ARREADY high 30% of the time. The job's ``read_busy`` bit
       must be up in every cycle with a burst in flight, from the start
       through the failed completion and the abort 150 cycles later. Once it
       falls no burst is left, and no read follows in the next 300 cycles.
   * - read_error_with_queued_load
     - SLVERR in the current load, then in the queued load only. Only the load
       with the failing block completes with the error and its address, the
       other one is exact. No claimed slot is left, and later loads are exact.
   * - job_end_mid_stream
     - Another job ends every 97 cycles while one stream runs four queued
       loads of one polynomial with adaptive prefetch. All complete in order
       and exactly.
   * - second_load_fault_address
     - Two adjacent limbs at N = 2^12 loaded as two tasks, SLVERR on the
       first, fourth, middle or last block of the second, in both prefetch
       modes and at 1 to 40 and 150 to 250 cycles of latency. The first load
       is exact, the second completes with READ and the failing block's
       address, and no slot is left.
   * - kill_second_load
     - The same two loads, aborted from 60 cycles before to 30 cycles after
       the first completion. Both complete in order, the first exact or killed
       and the second killed, after the last beat of the job, no slot is
       left, and the next job loads both limbs exactly. Some abort times are
       taken from an earlier run, so the cycle they hit can drift when the
       RTL's timing changes.

Pass write streams
------------------

An ALU pass can send its results straight to memory through a pass write
stream instead of the scratchpad. The sequencer opens the stream with an
``agt_stream_open_t`` record whose ``write`` bit is set: its job slot, its
stream id, the first block and the number of blocks. Stream ids are per job
slot (six each), and a (job, sid) is opened again only after its end. The
length must be a multiple of nine blocks, which holds for every limb (nine
blocks carry 64 vectors of 32 coefficients in the full build and 256 of 8 in
the small one), because nine blocks are the smallest run that holds whole
rows and whole vectors.

agt_alu hands over the vectors of one pass in order, each tagged with its job
slot and stream id. agt_strm collects eight vectors into a row, which is the
row of a LOAD or STORE (vector k of a row holds the coefficients from 32k, or
8k in the small build). With the first vector of a stream the stream asks the
packer for a run, and the packer then writes the rows of that stream as whole
16-beat bursts in block order, exactly like a STORE, until the last block.
The length given at the opening decides which vector is the last one, and
the ``last`` bit of a write vector is not used.
Since the ALU runs passes back to back, the vectors of one stream never
interleave with those of another, and rows follow each other in the order the
packer needs them. The blocks go through the write ports like those of a
STORE, so the AW of a stream block drops the unclaimed landing slots of that
block and holds reads of it until its B response.

The packer serves one store or write stream at a time, and a store that
arrives during a write stream's run does not wait for the whole pass. The
packer parks the run at the end of its current group of nine blocks, writes
the store, and then resumes the run where it stopped. Nine blocks are the
first block end at which the gearbox holds no part of a row (a row pair is
nine chunks, a block four chunks in the full build and sixteen in the small
one), so a parked run leaves nothing in the row FIFO or the gearbox, and every
block it has started is committed. While a store waits, the packer takes no
row of the next group from the stream's assembler, and the ALU stalls on its
next vector until the run resumes.

A store of another job slot therefore waits for at most the rest of one group
of the running stream (64 vectors in the full build and 256 in the small one,
so 64 and 256 cycles at the ALU's full rate), the few rows already in the
packer, and the stores that the round robin grants before it. A store itself
runs to its end and is never parked. It moves one limb, which at the largest
N of either build is 1152 chunks, one per cycle while the write ports take
them. Once the packer is free, the parked run competes in the round robin
like a new one, so it resumes after at most one store of each sequencer. Only
one write stream runs at a time, so at most one run is parked. A kill, a job
end or an ``err`` vector that closes a parked stream takes effect when the
run resumes, where the packer stops it as above.

The unit testbench measures the wait as the cycles from the store's
acceptance to its first AW (``store_behind_write_stream``, which prints a
``STRM_STORE_WAIT`` line).

.. list-table:: Store behind a write stream at the full vector rate
   :header-rows: 1

   * - Build
     - Longest wait allowed by the test
     - Measured wait
   * - Full
     - 160 cycles
     - 55 cycles
   * - Small
     - 352 cycles
     - 195 cycles

At the top level, store_behind_pass_stream lands stores of other job slots
between the blocks of a KEYSWITCH's workspace write runs (Verification plan,
section Stop time and held writes). ``make uc1-rate`` counts the cycles that
stores wait there.

A write stream ends when the B response of its last block has returned. The
end record (``agt_stream_end_t``) carries the job slot, the stream id and
``err``, which is set if any block of the stream returned SLVERR or DECERR.
Blocks after a failed one are still written.

Three events close a write stream before its end: a kill or fault of its job
(``job_abort``), a job end of its job, and a vector with ``err`` set. A closed
stream drops every vector it is given, with ready high, so the ALU can finish
its pass at full rate. The packer stops the stream's run, drops its partly
filled block and skips its committed blocks that have no AW yet if the job is
aborted, as for a STORE. The stream ends once its blocks in flight have their
B responses, with ``err`` set. A vector that arrives for a stream that is not
open, or beyond the stream's length, is dropped, and the second case sets the
stream's ``err``.

The end record of a write stream also carries ``err_addr``, the address of
the first block whose B response was SLVERR or DECERR. It is zero when no
block failed, which includes a stream that was only closed.

``dv/unit/strm/strm_pass_tests.py`` runs on both builds with the memory model
of the unit testbench, which answers with random latency, random B order and
AXI backpressure unless a test says otherwise. Every test compares memory
with the bytes the specification's memory format gives for the stream's
coefficients.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - write_streams_exact
     - Six streams of 9 to 72 blocks on two job slots, one after another as
       passes run, with gaps between vectors. All blocks are exact, and every
       stream ends exactly once, after its last B response.
   * - write_stream_beside_stores
     - A 144-block stream fed at half rate while three STOREs of another job
       slot wait for the packer. The stores and the stream are exact.
   * - store_behind_write_stream
     - A STORE of another job slot accepted while a 216-block stream runs at
       the full vector rate. Its first AW follows its acceptance within one
       group of the stream (64 vectors full, 256 small) and 96 cycles, it
       completes while the stream still has blocks to write, and both are
       exact.
   * - kill_parked_write_stream
     - A kill of the stream's job while the packer has parked a 144-block
       stream for a slow STORE of another job slot. The store is exact, the
       stream ends once with ``err``, no AW of the stream follows its end,
       no write entry is left, and the same stream id then writes a new
       stream exactly.
   * - write_stream_slverr
     - SLVERR on one block of a stream. That stream ends with ``err`` and
       the block's address after all its B responses, its other blocks and a
       stream of the other job slot are exact.
   * - write_stream_kill
     - A kill a third into a 72-block stream. The stream takes every further
       vector in the cycle it is offered, no AW of the stream follows its end,
       which has ``err`` set, no write entry is left, and the same stream id
       then writes a new stream exactly.
   * - write_stream_job_end
     - The same with a job end instead of the kill.
   * - write_stream_err_vector
     - A vector with ``err`` in the middle of one of two streams of a job
       slot. That stream drops the rest and ends with ``err``, the other is
       exact.
   * - write_streams_random
     - Three fixed seeds of eight streams with random lengths, job slots,
       stream ids, vector rates, memory latency and write backpressure, and
       a STORE beside them. Everything is exact and every stream ends once
       without ``err``.

Pass read streams
-----------------

A pass read stream brings a key or accumulator limb from memory straight to
agt_alu's pull ports. agt_ksw opens it with an ``agt_stream_open_t`` record
whose ``write`` bit is clear. The record gives the job slot, the stream id,
the context and epoch the blocks are tagged with, the first block, the number
of blocks and ``cap``, the most landing slots the stream may hold on each
port, from 1 to 15. As for a write stream, the length is a multiple of nine
blocks, and a (job, sid) is opened again only after its end.

Each job slot has four read stream engines, enough for the two read streams of
each of two open passes, and an opening takes a free engine of its job slot.
An engine works like a load stream without the unpacker. It requests its
blocks in order through the read ports, keeps the landing slot of each block
by sequence number and stops requesting on a port once it holds ``cap`` blocks
there. Its misses go to the prefetcher like those of a load stream, with the
stream's last block as the operand end, so a key limb, which is a long
sequential stream, gets the adaptive prefetch of its context up to degree 16.
The engine offers its oldest block to a pull port once that block has landed.

A pull port of agt_alu that asks for a stream no port serves is bound to that
stream's engine, and stays bound until the stream's last vector has been
pulled. The port reads the engine's head block from the landing RAM of its
AXI port one chunk per cycle, frees the slot with the last chunk, and cuts the
chunks into vectors of L coefficients. Vector k therefore holds coefficients
kL to kL + L - 1, in the memory format of a LOAD. The next vector waits in a
head register, and ``vector_valid`` is that register's valid bit gated by the
pull and a compare of its job slot and stream id, so no arithmetic sits in
front of agt_alu's feed enables. The two pull ports read the landing RAMs
ahead of the unpacker. When both want the RAM of one AXI port, they take it
in turn.

A stream ends once its last vector has been pulled, with ``err`` clear. Four
events close it before that:

* a kill or fault of its job (``job_abort``)
* a job end of its job
* SLVERR or DECERR in the block at its head, which is the next block the
  stream needs
* a discard that names it

A closed stream stops requesting, drops the chunks and partial vectors its
pull port holds and sweeps its claimed slots, exactly as a load stream does
after an abort. Its remaining vectors then go out as zero vectors with ``err``
set, one per cycle, so agt_alu can finish the pass at full rate. The stream
ends with ``err`` set once its bursts in flight have drained and its last
vector has been pulled. A discarded stream delivers no vector and ends as
soon as its bursts have drained. After a read error ``err_addr`` holds the
address of the failed block, which is the first failed block of the stream
because blocks are consumed in order. Every other end record has
``err_addr`` zero.

Note that a job end may meet an open stream of its own job, which never
happens to a load stream. A block request that is still waiting for its read
port in the cycle of the job end is withdrawn, and a miss in lookup in that
cycle is not reported. Otherwise the miss would reach the prefetcher after its
flush, and a prefetched slot of the ended job would stay behind and could
hand stale data to the context's next job. Unclaimed prefetched slots of a
discarded stream stay until the job end, which drops them like those of any
other stream of the job.

Sharing the landing slots
~~~~~~~~~~~~~~~~~~~~~~~~~

Load streams and pass read streams share the 32 landing slots of each port.
Every limit is the same on all ports, so we keep one sum. A load stream counts
its limit from the cycle it is admitted until it is idle again, and an engine
counts its ``cap`` from its opening until its end. Three events raise the sum,
and each happens only while the sum stays at or below 32:

* a load stream that gets a task is admitted, at most one per cycle
* a narrowed load stream gets its base limit back
* a read stream opens

At most one load stream is admitted or widened per cycle, the lowest-numbered
one whose new limit keeps the sum within 32. An opening in the same cycle is
checked against the sum after that change plus its own ``cap``, so when both
fit they take effect together.

The engines' caps enter the sum from a register. The sum holds the caps of the
cycle before, plus the ``cap`` of an opening taken in that cycle, so it never
counts fewer slots than the engines hold. An ended engine's cap leaves the sum
one cycle late, which delays a waiting opening or admission by that cycle.

The rules of the Key switching document follow from this. A KEYSWITCH may take
every slot of a port only while no other job slot's load stream is waiting,
since agt_ksw sets a pass's caps from ``load_busy`` (the job slots whose load
stream has a task, admitted or not). Other job slots that were admitted keep
their base limit. A load stream of another job slot that gets its first task
while the open passes hold larger caps waits for admission until enough
passes have ended. While a job slot has a read stream open, or one waiting to
open, its own load stream is narrowed to 4 blocks per port in both builds,
which in the small build is below the base limit of 8. It counts as 4 once it
holds no more than 4 blocks on any port.

No boost is granted while a read stream is open or waiting to open, or a load
stream is narrowed. An opening waits while a load stream holds the boost, and
the owner gives the boost back at once. The boost therefore never meets a
pass's caps in the sum.

On each read port, demand requests are served in classes. In the full build
(``loads_before_passes`` set) the narrowed load streams of KEYSWITCH job slots
go first, pass read streams next and other load streams last. In the small
build pass read streams go first and every load stream after them.
Prefetches take part in the round robin of whichever class is served.

Tests
~~~~~

``dv/unit/strm/strm_read_tests.py`` runs on both builds as part of
``test_strm.py``. A pull driver in the testbench behaves like agt_alu. It
raises a pull while its hold register is empty, keeps it until the vector
arrives, and takes a chunk once every stream of the pass has a vector in hold.
Expected vectors come from the coefficients the test placed in memory, cut as
the specification's memory format gives them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - read_streams_exact
     - Six passes of one or two streams on two job slots at random latency
       with AXI backpressure and a consumer that pauses at random. Every
       vector equals memory, every stream ends once after its last vector,
       and no slot is left.
   * - read_streams_in_step
     - A key and an accumulator limb at the largest N, twice the length of a
       limb, pulled in step with adaptive prefetch and caps of 7. Both are
       exact, and neither holds more than 7 blocks on a port in any cycle.
   * - read_stream_slverr
     - SLVERR on the eighth block of one of two streams of a pass. That stream
       is exact up to the failed block, then sends zero vectors with ``err``
       to its full count, and ends with ``err`` and the block's address. The
       other stream is exact.
   * - read_stream_kill
     - A kill a third into a pass of two streams. The rest of both streams
       arrives as err vectors at one per cycle, starting within 200 cycles,
       both end with ``err``, no slot is left, and the same stream id then
       reads a new stream exactly.
   * - read_stream_job_end
     - The same with a job end instead of the kill.
   * - read_stream_discard
     - Four streams open and never pulled. A discard of three ends them with
       ``err`` and no vector, the fourth reads exactly, and after the job end
       no slot is left.
   * - read_caps_beside_load
     - A limb load and two passes with caps of 7 on one job slot, then a load
       of another job slot. The other load is reported in ``load_busy``, reads
       nothing until a pass has ended or the first load is done, and both
       loads and both passes are exact.
   * - read_write_one_pass
     - Two read streams and a write stream of one pass, the write stream fed
       with the first operand. Both read streams are exact, memory holds what
       the pass sent, and all three streams end once.

``dv/unit/strm/test_strm_share.py`` checks agt_strm_share alone on both
builds against a Python model of the sharing rules above
(``strm_share_tests.py``). The testbench drives the load stream and engine
inputs as agt_strm does and compares ``admit``, ``narrow``, ``boost`` and the
room for an opening in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - share_random
     - Three fixed seeds of 4,000 cycles with random tasks, completions,
       blocks held above the limits, pass ends and openings with caps from 1
       to 15. Every output matches the model in every cycle. The run must
       contain openings that fill a port's slots exactly and openings in the
       cycle of an admission or a widening.
   * - share_raise_and_open
     - Job slot 0's load stream is narrowed by its own pass, and job slot 1
       holds a pass with a cap of 15. In the cycle in which job slot 0's
       engine goes idle, job slot 1 opens with the cap that fills the 32 slots
       together with the widening (13 in the full build, 9 in the small
       one). The stream is widened and the opening accepted in that cycle.
   * - share_raise_and_open_short
     - The same with a cap one larger. The stream is widened, and the
       opening waits.

Rate
~~~~

``make strm-rate`` also runs ``read_rate`` of
``dv/unit/strm/strm_rate_tests.py`` on both builds and prints a
``STRM_READ_RATE`` line per case. It reads two limbs at the build's largest N
(4096 vectors) at 200 cycles of latency, oldest burst first, with adaptive
prefetch and a consumer that takes a vector whenever one is there. One stream
alone has the cap of a whole pass (14). Two streams pulled in step, as a key
and an accumulator limb of a MAC, have 7 each. Coefficients per cycle are per
stream, from the first to the last vector, and the share of the read ports
counts both streams' bytes against 256 bytes per cycle (full) or 64 (small).

.. list-table:: Pass read streams at 200 cycles of latency, ``make strm-rate``
   :header-rows: 1

   * - Build, N
     - Streams, cap
     - Coefficients per cycle per stream
     - Of the pull rate
     - Of the read ports
     - Prefetches claimed of issued
   * - Full, 2^16
     - one, 14
     - 32.00
     - 100%
     - 56.2%
     - 481 of 481
   * - Full, 2^16
     - two, 7
     - 27.70
     - 86.6%
     - 97.4%
     - 997 of 997
   * - Small, 2^14
     - one, 14
     - 8.00
     - 100%
     - 56.2%
     - 117 of 117
   * - Small, 2^14
     - two, 7
     - 5.56
     - 69.4%
     - 78.1%
     - 236 of 236

One stream keeps up with agt_alu in both builds. Two streams in step need
288 bytes per cycle against the full build's 256, so 88.9% of the pull rate
is the most they can get, and they reach 86.6%. In the small build both
streams share one port, and their 14 blocks hold 224 cycles of that port's
data against 200 cycles of latency plus the time a block waits in its slot
until it is read, so the caps and not the port set the rate. The load stream
measured 99.6% of the port at 200 cycles with its boost of 16 blocks on that
port.

Read slot protocol
------------------

Each port has 32 read landing slots. A slot holds one 1 KiB block and is
tagged with the context, the epoch, the block address, whether it was
prefetched, and, once a stream claims it, its owner. The ARID of a burst is
the slot number, so the R channel needs no other lookup. The protocol below
was model-checked in Murphi (``dv/murphi/``), and the RTL keeps every rule of
the models except the four points given under Lookup pipeline.

Slot states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - State
     - Meaning
     - Leaves on
   * - Free
     - No tags, no burst on its ARID
     - A demand miss or a prefetch allocates it and issues the burst (Fetching)
   * - Fetching
     - Tags valid, burst in flight, claimed or not
     - Last beat (Valid). Retire (Dropping)
   * - Valid
     - Tags valid, data landed
     - Consumption by the owner (Free). Retire (Free)
   * - Dropping
     - Tags cleared, burst still in flight
     - Last beat (Free)

A slot is retired when its block is written, when its job ends unclaimed, when
it is evicted, when its context is killed or faults, or when its epoch is
retired by a commit. Retiring a Valid slot frees it at once. Retiring a
Fetching slot clears its tags and leaves it Dropping until its last beat
arrives, so an ARID is never reused while a burst on it is in flight, and a
Dropping slot is never claimed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Effect on the slots of the port
   * - Demand request of block X
     - Held while a write of X is outstanding. Otherwise it claims an
       unclaimed prefetched slot of the same context, epoch and block,
       Fetching or Valid, or it misses.
   * - Demand miss
     - Takes a free slot and issues its own burst, already claimed. A match
       on a slot another stream claimed is a miss and leaves the prefetch
       table alone. With no free slot it evicts the oldest landed unclaimed
       slot and takes it at once. With neither, it waits.
   * - Prefetch of block X
     - Skipped while a write of X is outstanding, when the context already
       has a Fetching or Valid slot of X, or when no slot is free. A
       prefetch never evicts.
   * - Write of block X
     - Retires every unclaimed slot of X on the port, whatever its context,
       and holds reads of X until its B response.
   * - Job end
     - Allowed after the job's streams are consumed and its last B response
       has returned. Retires the job's unclaimed slots and cancels the
       prefetches the job still has queued.
   * - Kill or fault
     - Closes the context's streams, retires all its slots, claimed ones
       included, and cancels its queued prefetches. Done when its bursts
       have drained and its writes have their B responses.
   * - Commit
     - Retires the unclaimed slots of the old epoch.
   * - Read error
     - Kept with the slot. It faults the job only when the claiming stream
       consumes the block. An unclaimed slot with an error is retired
       silently.

Two more rules keep the port free of deadlock and of lost updates. The slot
limits of all streams that can hold slots of one port at the same time add up
to at most 32, so every stream below its limit finds a free or evictable slot
once other streams consume. With the boost a limit changes at run time, and a
stream whose limit falls counts at what it still holds until it is back below
the new limit. A write does not wait for an earlier write of its block, so
two writes of one block can be outstanding, as when a STORE fills the line of
a descriptor and the job's status write follows into it. They carry different
AWIDs and the memory may apply them in either order. The read port waits for
both B responses before it reads the block.

Lookup pipeline
~~~~~~~~~~~~~~~

A request is arbitrated in one cycle, looked up in the next and allocated in
the one after. Arbitration picks one demand or prefetch and registers it for
lookup, and a demand is accepted there, so a stream can issue a block every
cycle while its earlier block is still in lookup. Lookup returns the slot to
the stream with the entry of the stream's slot table that the request
carries, because the ports answer a stream's requests out of order. A slot
that a demand miss evicts still holds the evicted block while the miss is in
allocate, so the port does not report the slot in allocate as landed. The
stream would otherwise hand the old block to the unpacker. A stream
that stops on an abort or a read error waits until every accepted request has
its slot before it sweeps its slots.

Lookup reads the tags, the free vector, the newest-allocated pointer and the
outstanding writes, and decides to claim, miss into the lowest free slot,
evict, hold, wait or skip. A demand miss is reported to the prefetcher from
lookup. Allocate writes the decision one cycle later without looking again. R
responses, consumption and B responses change the tags in any cycle, field by
field, so an allocate in the same cycle never overwrites a landing. A held or
waiting request stays in lookup and blocks the requests behind it. Every
request, prefetches too, also stays in lookup for the cycle in which the port's
write side issues an AW. The slots that the AW drops are then marked dropping
when lookup looks again, and the slow compare of the AW's block against every
tag stays off the path to the streams' ready.

Three bypasses are needed. Lookup compares against the tags as allocate leaves
them in the same cycle, so the slot that allocate claims, fills or evicts is
neither claimable, free nor evictable to the request behind it. Lookup also
sees a write that allocate issues in that cycle, so a read of the same block
is held. No prefetch of a job enters lookup behind that job's end.

Allocate puts each new burst into the port's AR queue, which holds four
bursts in front of the AR register. While the memory holds ARREADY low a burst
can wait there for a long time, so the queue head is checked again before it
goes to the AR register. The head is withdrawn without an AR once its slot has
been dropped (by a write of its block, a job end or a sweep) or its job is
aborted. A dropped slot is then freed at once, because no beat will arrive for
it. A slot that a stream of the aborted job still claims stays allocated until
that stream's sweep, which then frees it at once. Each entry also counts the
writes of its block issued after its lookup that have no B yet, and the head
waits until its count is zero. Lookup held the read while any earlier write of
the block was outstanding, so every later B of the block answers a counted
write. A waiting head holds the entries behind it, which happens only when a
write meets a queued read of its block. An address already in the AR register
is never taken back, as AXI requires, so after an abort or a write only that
one address per port can still go out.

The RTL departs from the models in four points, which were not
model-checked again:

* Eviction takes only a landed slot, so no evicted slot has a burst in
  flight and the miss reuses it at once. The models also evict a Fetching
  slot through Dropping and let the miss wait for the drain.
* A prefetch that meets an outstanding write of its block is skipped. The
  models hold it until the B response.
* Writes, job ends, aborts and sweeps drop slots in the cycle they arrive,
  where the pipeline model passes writes and job ends through both stages
  and lets them act in allocate. Lookup therefore also forwards those drops.
  A slot dropped in the same cycle is neither claimable nor evictable to the
  request in lookup, and a prefetch that reaches allocate in the cycle its
  job ends, its job is aborted or a write of its block arrives is discarded
  there.
* A Dropping slot whose burst is still in the AR queue is freed when the
  queue withdraws the burst, not at a last beat. The models issue the burst in
  the step that allocates the slot, so they have no queued burst.

Models
~~~~~~

``agt_slots.m`` models the messages at the smallest size where requests
collide: two contexts, two streams, two blocks, two slots and one port. Each
stream reads a range of blocks. Two streams of one job can be consumed in
lockstep, as the ALU takes both operands of a MUL, including the squaring case
where both read the same blocks. Bursts have two beats, the memory serves each
beat at a time of its choosing and returns beats in order per burst and in any
order across bursts, with the data current when the beat is served.
``agt_slot_pipe.m`` models the lookup pipeline cycle by cycle with one
context, two streams, two blocks, two slots and one-beat bursts. Both flag an
error on any message a state does not expect, such as a beat for a Free or
Valid slot or a burst on an ARID that is in flight.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - Property
     - ``agt_slots.m``
     - ``agt_slot_pipe.m``
   * - A block's data reaches only the stream that claimed it, never another
       context
     - assertion at consumption
     - assertion at consumption
   * - A claimed slot has exactly one owner and is never taken over
     - invariant
     - invariant
   * - No claim sees data older than a write whose B response returned before
       the request
     - assertion at claim
     - assertion at claim
   * - No demand read passes an outstanding write of its block
     - assertion at consumption
     - assertion at claim
   * - No unclaimed slot outlives its job or epoch, and every slot is free
       when all contexts are idle
     - invariants
     - invariant
   * - The all-idle state stays reachable from every state
     - liveness, also after the one kill the model allows is spent
     - liveness

The models leave out the prefetch table itself (a miss that finds no slot of
its block may or may not queue one prefetch of the next block), descriptor
fetches and status write-backs, write errors, more than one outstanding write
per port, beats torn by a write landing between two beats of one burst in the
pipeline model, and starvation, because the liveness check only asks that idle
stays reachable. The pipeline model has no kill, no epochs and no read
errors. Read errors are injected on prefetched bursts only, since a demand
burst's error takes the same path once its slot is claimed.

Decisions
~~~~~~~~~

The models settle these points as stated above. A read error faults the job
when the claimer consumes the block, not at the claim. A prefetch never
evicts or duplicates a live slot. The slot limits on one port add up to at
most 32. One write per block is outstanding. A job end cancels its queued
prefetches. Kill done waits for the context's bursts to drain, although the
Dropping state alone already keeps them from being claimed. The epoch tag is
kept, but with the job-end drop in place no slot of an old epoch is ever left
to retire, so removing the commit retire is not caught by the model.

The models have one task per stream and no pass read streams. Queued loads,
the boost and the read stream engines keep the rules above for these
reasons, which were checked by hand:

* The limits on a port add up to at most 32 in every cycle, because the
  boost moves only once its old owner is back at its base limit and an
  engine's cap joins the sum only while it fits. agt_strm asserts both.
* A read error faults only the task or stream that consumes the failing
  block. A queued task behind a read error starts over after the sweep, so
  none of its blocks is consumed from a swept slot.
* An engine claims, consumes and sweeps its slots like a load stream, and a
  sweep drops every slot the stream has claimed, so kill done still waits
  for the bursts of both tasks.
* A job end follows every load of its job, and a job end of another job
  drops only that job's unclaimed slots. A job end that meets an open read
  stream of its own job withdraws the stream's waiting request and
  suppresses its miss, which keeps C6 and C11 closed.

Counterexamples
~~~~~~~~~~~~~~~

Each was found by the model with the rule removed, and the rule is in both the
models and the list above.

.. list-table::
   :header-rows: 1
   :widths: 6 60 34

   * - Case
     - Trace
     - Rule that fixes it
   * - C1
     - A MUL of a block range with itself, with a slot limit of two per stream
       on two slots. Stream 0 misses on both blocks and holds both slots.
       Stream 1 finds no slot, the ALU waits for both operands, and the port
       hangs.
     - Slot limits on one port add up to at most the slot count
   * - C2
     - Stream 0 claims a prefetched slot of X, and stream 1 then claims the
       same slot. Stream 0 loses its block.
     - Only unclaimed prefetched slots are claimed
   * - C3
     - A write of X is outstanding, and a prefetch of X is issued. Memory
       serves the prefetch before the write lands, the B response returns, and
       a demand of X claims the old data.
     - Prefetches of X are held while a write of X is outstanding
   * - C4
     - A prefetched slot of X stays after a write of X, and a demand after the
       B response claims the old data.
     - A write retires unclaimed slots of its block
   * - C5
     - A demand of X is issued while a write of X is outstanding, is served
       before the write lands, and returns old data.
     - Demands of X are held as well
   * - C6
     - A job ends with a prefetch still queued. The prefetch is issued after
       the job-end drop, and its slot stays unclaimed with no job.
     - A job end cancels its queued prefetches
   * - C7
     - A miss evicts a prefetched slot that is still Fetching and reuses it at
       once. The old burst's beats arrive for the new owner's ARID.
     - Eviction of a Fetching slot goes through Dropping (models). The RTL
       evicts only landed slots
   * - C8
     - Pipeline. A prefetch of X lands in slot 0. Stream 0's demand of X
       claims slot 0 in lookup, and stream 1's demand of X, one cycle behind,
       reads slot 0 as unclaimed and claims it in the next allocate.
     - Tag forwarding from allocate to lookup
   * - C9
     - Pipeline. Streams 1 and 0 demand block X in adjacent cycles, as a
       squaring MUL does. Both miss, both pick slot 0, and the second burst
       is issued on an ARID that is in flight.
     - Tag forwarding from allocate to lookup
   * - C10
     - Pipeline. A write of X is in allocate while a demand of X is in
       lookup. The demand is not held and passes the write.
     - Write forwarding from allocate to lookup
   * - C11
     - Pipeline. A prefetch enters lookup one cycle after the job end and
       fills a slot after the job-end drop.
     - No prefetch enters lookup behind its job's end

Tests
~~~~~

Each counterexample has a directed test in the unit testbench
(``dv/unit/strm/strm_slot_tests.py``), run on both builds. The tests drive
only the task, abort and job-end inputs and the AXI slave model, so cases that
need two events in one cycle are started as close together as those ports
allow, which is noted in each test.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Test
     - Cases
     - Stimulus and expected outcome
   * - T1
     - C1
     - Two streams of one job read one 36-block operand, and the second read
       of each block is delayed 150 cycles. Both complete with exact data, and
       no stream holds more claimed slots than its base limit and the boost.
   * - T2
     - C2, C8
     - A prefetch of X lands or is held in flight, and two streams demand X in
       one cycle or one cycle apart. X is claimed once, one more read of X is
       issued, no miss on X reaches the prefetcher, and both streams get exact
       data.
   * - T3
     - C9
     - Two streams miss one cycle apart, on one block and on two blocks. The
       bursts have distinct ARIDs, and the AXI monitor never sees an ARID
       reused while outstanding.
   * - T4
     - C3, C5, C10
     - A write of X waits 200 cycles for its B. Loads at X and at X-1 start in
       the first cycle after its AW, and the miss on X-1 queues a prefetch of
       X. No read of X is issued before the B, and both loads see the new data.
   * - T5
     - C4
     - A landed prefetch of X, a write of X, then a load of X after the B. A
       new read of X follows the B, and the load sees the new data.
   * - T6
     - C6, C11
     - Adaptive mode. Another job's load held behind its own write stalls the
       lookup while the job's prefetches are queued, and the job ends. No read
       of the job's operand follows the job end, all slots are free, and the
       context's next job reads the data the host wrote after the job end.
   * - T7
     - C7
     - Every slot of a port holds an unclaimed prefetch whose data is held
       back, and a demand misses. No read is issued on that port until a held
       burst has returned its last beat, and all data is exact. This test is
       an expected failure, because its fill does not reach a full port
       through the unit's ports. A prefetch takes only a free slot and never
       evicts, and the stream that starts a prefetch run still holds slots
       for its own demands, so 16 to 19 of 32 slots fill.
   * - T8
     - Kill
     - An abort with claimed and prefetched bursts in flight. The kill
       completion follows the last beat of every burst of the job, and no
       scratchpad write of the job follows it.
   * - T9
     - Kill
     - An abort of a load after ARREADY has been low for 50 cycles with
       bursts queued, and ARREADY back 250 cycles later. Only the addresses
       that were valid on AR at the abort are accepted after it, the load
       completes killed, no slot is left, and the next job loads the limb
       exactly.
   * - T10
     - C3
     - A prefetch of X waits behind a descriptor read held on AR, and
       another job slot then writes X with 300 cycles to its B. ARREADY
       returns 20 cycles after the AW. No read of X is accepted before the
       B, no slot is left, and a later load of X sees the new data.
   * - T11
     - C5
     - Descriptor reads hold every AR register while a load queues demands
       of a limb, and another job slot then writes the whole limb with 300
       cycles to each B. No read of a block is accepted before its B, and the
       load sees the new data.

Prefetch miss queues
--------------------

Every read port reports its demand misses to the prefetcher, one per port per
cycle, and each port has a two-entry queue in front of the prefetcher's
pipeline. The pipeline takes one miss per cycle from the queues in
round-robin order. In adaptive mode it holds a miss back while another miss of
the same context is in one of its two later stages, because the table word of
that context is being rewritten. A miss is only a hint, so two cases drop one
without any other effect:

* A miss that finds its port's queue full is dropped. It issues no prefetch,
  does not touch the table, and raises ``pf_drop_evt`` for its port.
* A job end or the first cycle of a job abort empties every queue and the
  pipeline, whichever job the queued misses belong to.

The demand read itself is never dropped. A dropped miss can cost one later
miss that a prefetch would have turned into a claim, and the table entry of a
dropped miss starts one miss later. In the full build the four ports can each
report a miss of one sequential stream in the same cycle, which is where the
queues fill.

``dv/unit/strm/test_strm_drops.py`` (part of ``make test``) counts, on the
prefetch workloads of the unit tests, the misses offered to the queues and
the ``pf_drop_evt`` events. Misses emptied by a job end are not counted. The
short workload is the interleaved three-limb streams at N = 2^12 of the
traffic test, the long one a single eight-limb polynomial. To see what the
drops cost, we also ran the same test on a copy of the prefetcher with
16-entry queues, which is not part of the suite.

.. list-table:: Short workload, misses dropped and read bursts
   :header-rows: 1

   * - Build, mode
     - Misses
     - Dropped
     - Bursts
     - Prefetches claimed of issued
     - Bursts with 16-entry queues
     - Claimed of issued there
   * - Full, degree one
     - 351
     - 38
     - 445
     - 81 of 94
     - 445
     - 87 of 100
   * - Full, adaptive
     - 275
     - 74
     - 459
     - 157 of 184
     - 462
     - 156 of 186
   * - Small, degree one
     - 142
     - 2
     - 219
     - 74 of 77
     - 219
     - 77 of 80
   * - Small, adaptive
     - 99
     - 16
     - 222
     - 117 of 123
     - 223
     - 110 of 117

On the long workload no miss is dropped in degree-one mode, and in adaptive
mode 39 of 139 (full) and 7 of 40 (small) are, with the same 144 bursts and
every prefetch claimed in both queue depths. With the boost the full build's
stream demands most of the eight limbs before a prefetch can run ahead of it,
so only 5 blocks are prefetched there. The drops cost no read traffic on
either workload. Adaptive mode reads 3.1% (full) and 1.4% (small) more than
degree one on the short workload as built, and the deeper queues would make
that 3.8% and 1.8%.

The key switch of ``make ksw-rate`` drops far more misses, because its key and
workspace streams miss on every port in turn. On the small build's key switch
(N = 2^14, 24 limbs, dnum 3, 200 cycles of latency) the two-entry queues drop
1,580 misses (``make ksw-rate``). A copy with 16-entry queues, run outside the
suite on earlier RTL whose queues dropped 2,780, dropped none and issued 53%
more prefetches, but the job ended only 0.1% sooner, with the same 99.9% of
prefetches claimed and the degree at its cap of 16. On neither workload do the
drops cost anything we could measure, so the queues keep two entries.

Prefetch counters
-----------------

A few signals inside agt_strm let a testbench count prefetch events without
decoding the AXI traffic. The event vectors have one bit per port, each high
for one cycle per event.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Meaning
   * - ``pf_issue_evt[p]``
     - A prefetch takes a landing slot of port p and its burst is queued
       for AR
   * - ``pf_claim_evt[p]``
     - A demand request claims an unclaimed prefetched slot of port p,
       landed or in flight
   * - ``pf_drop_evt[p]``
     - A miss of port p finds its miss queue full and is dropped
   * - ``pf_hit_degree``
     - The degree of the table entry that a miss hits, in the cycle the
       entry is written back, and zero in every other cycle

Prefetch efficiency is the sum of ``pf_claim_evt`` over the sum of
``pf_issue_evt``. The top-level testbench sums the three event vectors in its
probes ``pf_issued``, ``pf_claimed`` and ``pf_dropped`` and keeps the largest
``pf_hit_degree`` since reset in ``pf_degree_max``.

The load rate test of ``make strm-rate`` counts the events on its stream of
four whole limbs of one polynomial (1152 blocks full, 288 small), together
with the largest degree of a table hit. At 200 cycles of latency, oldest burst
first, it found the following.

.. list-table:: Adaptive prefetch on one long sequential stream
   :header-rows: 1

   * - Build
     - Prefetches issued
     - Claimed
     - Efficiency
     - Largest degree
     - Misses offered
     - Misses dropped
   * - Full
     - 934
     - 934
     - 100%
     - 16
     - 218
     - 44
   * - Small
     - 249
     - 249
     - 100%
     - 16
     - 39
     - 7

The test fails if the stream is below 90% of the read bandwidth, if the degree
never reaches its cap of 16, or if the efficiency is below 90%.

The key-switch test of ``make ksw-rate`` reads the top-level probes over its
one job and prints them in its ``prefetch`` line (``issued``, ``claimed``,
``efficiency``, ``dropped_misses`` and ``degree_max``). At the target shape
145,372 of the 145,388 prefetched blocks were claimed (100.0%), and on the
small build 15,131 of 15,184 (99.7%), with the degree at its cap of 16 in
both.

