Architecture
============

Angetenar-FHE runs the ring arithmetic of RNS CKKS and BGV as jobs that go
from memory to memory. Software writes 64-byte descriptors into a ring in host
memory, one ring per context, and rings the context's doorbell over APB. We
fetch the descriptor over AXI, bind the job to the parameter slot of its
context, give it a private range of the scratchpad and run it as a sequence of
limb tasks on the shared units. The result limbs go back to memory over AXI,
and a status word is written into the descriptor when the job ends. Up to four
jobs of different contexts run at the same time, and the jobs of one context
run in ring order.

.. code-block:: text

         APB                                       4 x AXI4, 512 bit
          |                                                |
    +-----------+  doorbell, kill  +------------------------------------------+
    |  agt_csr  |----------------->|  agt_strm  read slots, prefetch,         |
    +-----------+                  |  write engine, pack and unpack           |
          | slot window            +------------------------------------------+
    +-----------+                      ^                  ^                 |
    | agt_param |                      |                  |                 |
    +-----------+                      |                  | streams         |
          | slot info, constants       |                  |                 |
    +-----------+                      |                  |                 |
    |  agt_cmd  |                      |                  |                 |
    |  agt_ksw  |------+  tasks        |                  |                 |
    +-----------+      +---------------+-+-------------+--|----------+      |
                                         |             |  |          |      |
                                         v             v  v          v      |
                                   +-----------+  +---------+  +-----------+|
                                   |  agt_ntt  |  | agt_alu |  | agt_bconv ||
                                   |  agt_twid |  +---------+  +-----------+|
                                   |  agt_perm |       |             |      |
                                   +-----------+       |             |      |
                                         |             |             | rows |
                                   +------------------------------------------+
                                   |  agt_spad  banks with SECDED,            |
                                   |  vector ports, partition check           |
                                   +------------------------------------------+

Builds
------

One configuration struct in the package sets the widths and counts, and the
small build is chosen with the ``AGT_BUILD_SMALL`` define.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Parameter
     - Full build
     - Small build
   * - Butterflies B
     - 128
     - 32
   * - Row width W = 2B, in coefficients
     - 256
     - 64
   * - Scratchpad banks, B/2
     - 64
     - 16
   * - Bank depth, words of 144 data and 9 check bits
     - 7296
     - 7296
   * - Scratchpad data capacity
     - 8.02 MiB
     - 2.00 MiB
   * - Ring degree N
     - 2^12 to 2^16
     - 2^12 to 2^14
   * - Q limbs and P limbs per slot
     - 48 and 48
     - 24 and 24
   * - AXI ports
     - 4
     - 1
   * - Contexts
     - 64
     - 16
   * - Parameter slots
     - 16
     - 16
   * - Job slots
     - 4
     - 2
   * - ALU lanes
     - 32
     - 8
   * - Base-conversion MAC lanes
     - 256
     - 64
   * - Twiddle multiplier lanes
     - 36
     - 12
   * - Read landing slots and outstanding writes, per port
     - 32 and 32
     - 32 and 32
   * - Prefetch entries per context, largest degree
     - 8, 16
     - 8, 16

A third preset, ``AGT_CFG_REDUCED`` (``rtl/agt_reduced.f``, the
``AGT_BUILD_REDUCED`` define), is a verification configuration and not a
product build. We use it to simulate the synthesized netlist of the whole
top level (Synthesis and timing, section Netlist checks). It keeps the small
build's row of 32 butterflies, 16 banks, 8 ALU lanes and 12 twiddle lanes,
and runs N = 2^12 only with 2 Q and 2 P limbs, 1,024 rows a bank, 2
contexts, 2 parameter slots, 1 job slot, 4 conversion lanes, 4 read and 4
write slots and 2 prefetch entries. ``make lint`` checks it beside the two
builds.

The datapath, AXI and APB all run on one 400 MHz clock. There is a single
active-low asynchronous reset, and its release is synchronized inside the
block by a two-stage synchronizer. A context kill is the only partial reset.

Data formats
------------

A coefficient is a 36-bit residue below its modulus q. In host memory a limb is
N coefficients packed little-endian at 36 bits each, 4.5N bytes, which is a
whole number of 1 KiB blocks at each supported N (18 blocks at N = 2^12). A
polynomial is l limbs placed one after another. Operand addresses are 1 KiB
aligned.

A limb in the coefficient domain is kept in natural order. A limb in the
evaluation domain is kept in bit-reversed order, which is what a merged
Cooley-Tukey negacyclic transform produces. Slot j holds a evaluated at
ψ^(2·brv(j)+1), where ψ is the limb's primitive 2N-th root of unity.

A descriptor carries the opcode, the limb count l, the digit size α used by
KEYSWITCH, a Galois element, flags, six operand addresses and the status
word. The opcodes are NTT, INTT, ADD, SUB, MUL, MAC, AUTOMORPHISM (in either
domain, conjugation included), RESCALE, MODSWITCH, BCONV and KEYSWITCH. The
status word holds the completion code, the fault cause and the epoch of the
slot the job ran under. BCONV, RESCALE, MODSWITCH and KEYSWITCH also read a
table of per-limb-pair constants that software derives from the parameter set.
The field layout, the formulas and the constant table are given in the
Interface specification, section Descriptor ring.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Role
   * - agt_csr
     - APB registers, doorbells, kill and clear controls, the slot write
       window, per-context fault records and the interrupt lines
   * - agt_cmd
     - Descriptor fetch from the rings, context-to-slot binding, dispatch,
       the scratchpad partition allocator and one sequencer per job slot for
       every opcode
   * - agt_param
     - 16 parameter slots, each with an active and a shadow copy, an epoch
       and a reference count, and the commit
   * - agt_ksw
     - Phase planner of KEYSWITCH inside each sequencer, dnum 1 to 4
   * - agt_twid
     - Twiddle factors for agt_ntt, made per limb from the slot's ψ
   * - agt_ntt
     - B butterflies with the eight-stage Barrett multiplier, forward and
       inverse, in constant-geometry passes
   * - agt_perm
     - The corner-turn buffer of the column passes and the lane permutation
       network for automorphisms
   * - agt_alu
     - Element-wise add, subtract, multiply, multiply-accumulate and scaling,
       and the corrections of rescale and modulus switching
   * - agt_bconv
     - Fast base conversion as modular matrix-vector products over limbs
   * - agt_spad
     - The scratchpad banks with SECDED, the bank map, one read and one write
       vector port shared by the units, and the partition check
   * - agt_strm
     - The AXI4 masters, read landing slots, demand and prefetch requests,
       the write engine, and the packing between beats and rows

Interfaces between units
------------------------

Each link between units is a valid/ready handshake whose payload is a
request or response struct, passed to the unit as a type parameter. There are
three kinds.

A task is sent by a sequencer to a unit. It names the job slot, the context,
the operation, the limb with its modulus constants, and the scratchpad rows it
reads and writes. The unit answers with a completion that carries the job slot
and the task's tag. A unit picks its next task with a round-robin arbiter over
the sequencers, so one job cannot starve another.

A vector access goes to agt_spad and touches one word in every bank, that is
W coefficients, with a separate address for each bank. This covers a whole
row as well as the column gather of an NTT pass or a corner turn. agt_spad
grants one read and one write vector per cycle among its clients and returns
read data a fixed number of cycles after the request was accepted (Scratchpad
document, section Timing and ordering).

A stream carries ALU-width vectors between agt_strm and agt_alu. Key and
accumulator limbs go from memory straight into the ALU, and results go
straight out, so key switching does not copy keys through the scratchpad.

A sequencer issues a task only after the tasks it depends on have completed,
and it tracks its own buffers. No unit waits on another unit, and the
scratchpad always drains, so units cannot deadlock through it.

Tasks of the element-wise, permutation and conversion units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All three units take agt_task_t and answer with agt_done_t, and each is a
read and a write client of agt_spad. A task works on whole limb buffers of
R = N/W rows. Row r of a buffer that starts at row B is read and written with
address B + r in every bank and rotation skew(r), exactly as agt_strm loads
and stores it.

A constant table is loaded like a polynomial of T limbs into T consecutive
limb buffers starting at ``table_row``. Value v lies in table row v / W, which
is row (v / W) mod R of buffer (v / W) / R, at lane v mod W. A task names a
value by ``table_idx``. The unit reads the rows it needs at the start of the
task.

.. list-table:: TASK_ALU, subop agt_alu_op_e, on rows src (a), src1 (b) and src2 (c), result to dst
   :header-rows: 1
   :widths: 18 42 40

   * - Subop
     - Result per coefficient, modulo q of ``consts``
     - Constants read from the table
   * - ADD, SUB, NEG
     - a + b, a - b, -a
     - none
   * - MUL, MAC
     - a·b, a·b + c
     - none
   * - MULC
     - a·c0
     - c0 = value v
   * - ADDC
     - a + c1
     - c1 = value v + 64
   * - MULADDC
     - a·c2 + c1
     - c1 = value v + 64, c2 = value v + 128
   * - RED
     - (a mod q) - c1 for any 36-bit a (a is a residue of another modulus)
     - c1 = value v + 64
   * - RESCALE
     - (a - b)·c0
     - c0 = value v
   * - MODSWITCH
     - (a - b·c2)·c0
     - c0 = value v, c2 = value v + 128

Here v is ``table_idx``. dst may equal src, src1 or src2.

A TASK_PERM applies the automorphism of ``galois`` to the limb in ``src_row``
and writes it to ``dst_row``, which does not overlap it. Bit SUBOP_EVAL of
``subop`` selects the evaluation-domain rule. ``consts.q`` gives the modulus
for the sign changes.

A TASK_BCONV produces one output limb j in ``dst_row`` from ``count`` input
limbs in consecutive buffers from ``src_row``, which the sequencer has already
scaled by q̂_i^-1 with MULC. ``consts`` holds p_j, and the factor of input i is
value ``table_idx`` + i of the table. ``table_idx`` is 64r + o for record r
with o + ``count`` ≤ 64, so the factors lie in one record. BCONV uses
record 1 + j, and a slice of a BCONV or of a key switch that starts at input
s uses o = s. agt_bconv gathers up to four consecutive tasks of one job into a
group, closed by bit SUBOP_GROUP_LAST of ``subop``, and reads each input row
once per group.

Scratchpad
----------

A bank word holds four coefficients, and a row is one word in every bank, so W
coefficients. A limb of N coefficients takes N/W rows in natural row order, 16
rows at N = 2^12 in the full build and 256 rows at N = 2^16. Rows are handed
out in pages of 16, and a limb buffer starts on a multiple of min(N/W, 64)
rows.

Word column k of row r of a limb buffer sits in bank (k + skew(r)) mod BANKS,
with r counted from the start of the buffer. The skew adds r, r / BANKS and
r / (4·BANKS), rounded down, so a row, the column gather of every NTT pass at
every N, and both sides of every corner turn each touch every bank exactly
once. The Scratchpad document, section Bank map, gives the formula, the
access patterns and the proof, and a test enumerates them for both builds.

Each bank is a one-read one-write SRAM with a one-cycle read, behind the RAM
wrapper. Writes are always whole words, so the 9 SECDED check bits of a
144-bit word do not need a read-modify-write. A single-bit error is corrected
and counted. A double-bit error faults the job that read the word.

agt_cmd gives each dispatched job one contiguous partition and frees it when
the job ends. The allocator keeps at most four live ranges in address order
and takes the first gap that fits, so it compares four entries instead of
searching a memory. A job that does not fit becomes the waiting job. Jobs
that fit pass it for a bounded time and then only below the range it needs,
so that range drains and the large job cannot be starved (Interface
specification, section Concurrency). agt_spad checks each access against the
partition of its job slot. An access outside it is not performed and faults
the job. Partitions of live jobs do not overlap.

NTT datapath
------------

The forward transform is the merged Cooley-Tukey negacyclic NTT of n = log2 N
radix-2 stages, and the inverse is the merged Gentleman-Sande transform. We
group the stages into ceil(n / log2 W) passes. A pass reads each coefficient
once, runs up to log2 W stages on it and writes it back once. The full build
always needs two passes, a column pass of n - 8 stages and a row pass of 8.
The small build needs two passes at N = 2^12 and three at 2^13 and 2^14. The
column pass reads blocks of W coefficients spread over many rows, and
agt_perm's corner-turn buffer puts them into lane order and back at the rate
of a row access.

agt_ntt recirculates blocks. A block of W coefficients goes through the
butterfly pipeline, then through the fixed constant-geometry shuffle and back
into the pipeline for the next stage, until its pass is complete. The pipeline
is ten cycles deep, so ten blocks are in flight and all B butterflies work in
each cycle. Each block carries its lap count, limb,
modulus and job, so blocks of consecutive limbs and of different ring degrees
share the pipeline, and it does not drain between passes or limbs. At
N = 2^16 a limb takes 4096 butterfly cycles and 512 read and 512 write
vectors, an eighth of the scratchpad's port bandwidth.

The inverse halves both outputs of each butterfly, which costs one add and a
shift ((a + b)/2, adding q first when a + b is odd), and the remaining factor
of 2^-1 per stage is folded into its twiddles. N^-1 therefore needs no extra
pass.

The Barrett multiplier takes two residues below q < 2^36 and returns their
product reduced into [0, q) after eight register stages, one multiply or one
wide add per stage. agt_ntt, agt_alu and agt_twid share the same module.

agt_twid derives, for each limb, the per-stage seeds and a table of W/2 lane
roots of unity from ψ (or ψ^-1 for the inverse). The twiddle vector of a lap is
a per-block factor times the lane table. A row pass needs W - 1 distinct
twiddles per row plus log2 W block factors, spread over log2 W laps, which is
33 products per cycle in the full build and 11.5 in the small build. We give
them 36 and 12 multiplier lanes, and a twiddle FIFO smooths the difference
between laps. Column-pass twiddles are the same for every block of a limb and
are made once per limb. All of this is per limb and built ahead of the limb
in one of four limb contexts, while two limbs share the ring, so a change of
slot or ring degree between limbs costs no stall. agt_ntt holds the same
four limbs, which the stop bound of the Interface specification counts.

Automorphism
------------

The map X to X^g for odd g sends coefficient i to g·i mod 2N and negates it
when the result falls at or past N. For example, with N = 4096 and g = 5,
coefficient 1000 goes to 5000, which wraps to index 904 with its sign
flipped. In the evaluation domain, with slots in bit-reversed order, the same
automorphism is a pure permutation u to g·u + (g - 1)/2 mod N on u = brv(j),
with no sign change. Conjugation is g = 2N - 1.

Either map splits into four steps: a lane permutation that is the same for
every row (multiply by g modulo W), a corner turn, a lane permutation with a
per-row offset, and the corner turn back. An affine lane permutation
x to a·x + b modulo W with odd a passes an Omega network without conflict
under destination-tag routing, so agt_perm uses a self-routing Omega network
of log2 W stages and needs no permutation tables. An automorphism costs at
most three passes over the limb.
The Automorphism document gives the passes as built. The coefficient domain
runs its column pass first, and the small build splits the column pass in two
above N = 2^12, because a column of R rows is wider than its 64 lanes.

Jobs and key switching
----------------------

agt_cmd fetches descriptors from the contexts with pending doorbells in
round-robin order and holds at most two per context. It dispatches the
oldest job of a context when a job slot is free, the context has no job in
flight, its parameter slot has no commit pending and its partition fits.
Dispatch takes a reference on the slot and records the slot's epoch, and
this is the moment the job counts as issued. The sequencer of the job slot
then runs the opcode as tasks.

Hybrid key switching works on digits of α limbs, where α is the digit size the
key was generated with, and the key's limbs are addressed by the slot's Q. The
sequencer runs a KEYSWITCH as a list of phases that agt_ksw plans: each
digit's ModUp (in input slices when the digit does not fit) and inner product,
and then one ModDown per accumulator. Source limbs are loaded into the
scratchpad, while key and accumulator limbs stream from memory straight into
the ALU and its results stream out to the accumulators, which live in the
job's workspace in memory, or to the destinations. Nothing but the
accumulators goes back to memory before the destinations. The exact contract
is in the Interface specification, section KEYSWITCH. The phases as built, the
streaming schedule that the utilization budget models, and the points where
the two differ are in the Key switching document.

Limb programs
~~~~~~~~~~~~~

The sequencer of a job slot runs every opcode except KEYSWITCH as one to
three phases, and KEYSWITCH as the longer list of phases described in the Key
switching document. A phase is a run of threads, one per limb, and each thread
walks a short program of tasks. A thread issues its next task only when the
one before has completed, and up to thirteen threads are in flight in a job
slot, each with its own limb buffers: a ring of nine output threads and a
ring of four table and input threads. One limb therefore loads while
older limbs are computed and stored, and the unit of a step never waits for a
limb that another unit is still working on. A phase starts when every thread
of the phase before has ended, except in a KEYSWITCH, whose phases agt_ksw
steps by what they read and write. Each cycle the oldest thread whose step is
ready issues one task. A job slot keeps two loads and one store in flight in
agt_strm, which queues the second load behind the first, so the latency of
the second hides behind the data of the first. The one exception to the rule
above is a LOAD that follows a LOAD in the program. The thread issues it while
its first LOAD is still in flight, so an ADD loads a_0, b_0, a_1, b_1 and so
on, and each ALU task can start as soon as its own pair has landed. Each
thread asks agt_param for the constants of one slot limb when it starts.

.. list-table:: Limb programs, with A, B and C the thread's buffers
   :header-rows: 1
   :widths: 20 12 44 24

   * - Opcode
     - Threads
     - Program of thread i
     - Buffers
   * - NTT, INTT
     - l, 4 in flight
     - load a_i to A, transform A in place, store A
     - 4
   * - ADD, SUB, MUL
     - l, 3 in flight
     - load a_i to A, load b_i to B, ALU (A, B) to A, store A
     - 6
   * - MAC
     - l, 3 in flight
     - load a_i, b_i and c_i to A, B and C, ALU MAC to A, store A over c_i
     - 9
   * - AUTOMORPHISM
     - l, 3 in flight
     - load a_i to A, PERM A to B, store B
     - 6
   * - RESCALE, MODSWITCH, first phase
     - 1
     - load the table to T, load a_(l-1) to L, INTT L under r if EVAL, ADDC
       (RESCALE) or MULADDC (MODSWITCH) on L with value l - 1
     - T and L
   * - RESCALE, MODSWITCH, second phase
     - l - 1, 3 in flight
     - load a_i to A, RED L to B with value i under q_i, NTT B if EVAL,
       RESCALE or MODSWITCH (A, B) to A with value i, store A
     - 2 + 6
   * - BCONV, first phase
     - T
     - load table limb i into buffer i
     - T
   * - BCONV, second phase, per slice
     - n, 4 in flight
     - load a_(b+i) into buffer T + i, MULC it in place with value b + i
       under q_(s+b+i)
     - n
   * - BCONV, third phase, first slice
     - m, 8 in flight
     - TASK_BCONV of output i from the n scaled limbs into its slot's
       buffer A, store A to limb i of the destination
     - 8
   * - BCONV, third phase, later slices
     - m, 8 in flight
     - TASK_BCONV of output i into A, load limb i of the destination into
       shared buffer B of the slot's parity, ALU ADD (A, B) to A, store A
     - 8 + 2

The buffers of a job are consecutive limb buffers of N/W rows from the start
of its partition, and the partition holds exactly the buffers in the last
column. The BCONV outputs use eight buffers, so one group of four is stored
while the next is converted. A BCONV of l > 16 source limbs repeats its second
and third phases for slices of n = 16 source limbs starting at limb b = 0, 16,
32, the last slice shorter, and holds 16 + 10 + T buffers. The two shared
buffers of the later slices are enough because the ALU adds one output at a
time. A thread loads into its shared buffer only after the thread before it
has finished adding from it, which agt_cmd_issue tracks. The tasks of a group
reach agt_bconv in output order, and SUBOP_GROUP_LAST marks outputs 3, 7 and
so on and the last output. For example, an ADD of 48 limbs at N = 2^16 takes a
partition of 6·256 rows, and while limb i is added, limb i + 1 loads and limb
i - 1 is stored.

A task's tag holds the thread's slot in bits 6:3 and its step in bits 2:0,
and bit 7 marks a store, so every completion finds its thread and step. A
fault or a kill stops thread starts and issue, and the job ends once every
issued task and constant request has come back.

Streaming and prefetch
----------------------

agt_strm moves data in 1 KiB blocks, each one INCR burst of 16 beats of 64
bytes. In the full build, block address bits [11:10] pick the port, so each
operand is spread over the four ports. Each port has 32 read landing slots of
1 KiB, each tagged with context, epoch, block address and owning stream, and
allows 32 outstanding writes. The ARID names the slot, so read responses may
return in any order and interleave. The unpacker delivers read data to the
scratchpad, to an ALU stream, to a unit's constant memory or to agt_cmd's
descriptor buffer. The packer turns rows, ALU results and status words into
write beats. A stream is opened by the unit that consumes it and has its own
limit on slots holding unconsumed data, so data waiting for a stalled
consumer cannot take the slots a running consumer needs.

A read stream knows the last block of its operand and issues demand requests
as its limit allows. A request that finds an unclaimed prefetched slot of the
same context, epoch and block, landed or still in flight, claims it. A slot
that another stream has claimed is not shared or handed over. Any other
request is a miss. It takes a free slot, or evicts the oldest landed
unclaimed prefetched slot if none is free, and issues its own burst. A miss
that found no slot of its block at all also consults the context's prefetch
table.
Descriptor fetches and status write-backs neither claim a prefetched slot nor
consult the table.

The table follows the scheme of "An Adaptive Sequential Prefetching Scheme in
Shared-Memory Multiprocessors" (Tcheun, Yoon and Maeng), with one table per
context:

1. Each context has 8 entries, each with the next expected miss block, a
   degree K, the context's epoch and LRU state.
2. A miss on block A that matches an entry prefetches A+1 to A+K and moves the
   entry to (A+K+1, K+1), with K capped at 16. Another entry that already
   holds A+K+1 is invalidated.
3. A miss on A that matches no entry prefetches A+1 and inserts (A+2, 2). An
   entry that already holds A+2 is replaced, otherwise the LRU entry is.
4. A demand request that claims a prefetched slot leaves the table alone.
5. No prefetch goes past the last block of the operand whose miss triggered
   it, but the entry advances as if it had, so the contiguous limbs of one
   polynomial still form one stream.
6. Prefetch efficiency is the number of prefetched blocks later claimed by a
   demand request divided by the number of prefetched blocks issued.

For example, a stream reading blocks 0, 1, 2 and onwards misses on 0, which
prefetches 1 and inserts (2, 2). The demand for 1 claims the prefetched slot.
The miss on 2 matches the entry, prefetches 3 and 4 and moves it to (5, 3),
and the degree keeps growing up to 16 while the stream stays sequential.

A register selects off, degree one or adaptive, so the same hardware measures
the baseline. The read slot protocol and its model-checked rules are
described in the Memory streaming document, section Read slot protocol.

A read does not see data older than a write of the same block that the block
itself issued. A write burst to block X drops all unclaimed slots of X on that
port, whatever their context. While a write to X waits for its B response, a
demand read of X is held and a prefetch of X is skipped, because AXI does not
order a read behind a write that is still open. A write stream completes only
after its last B response, and a job ends only after the B response of its
last write. The end of a job drops the unclaimed slots its streams prefetched,
and a kill or a commit also retires the context's table entries. A slot whose
burst is still in flight is marked as dropping and freed when its last beat
arrives. A read error on a prefetched block stays with the slot and faults a
job only if a demand request claims it.

Parameter slots
---------------

A slot holds N, the Q limb count, the P limb count K, the BGV plaintext
modulus t and, for each limb, q, its Barrett constant, ψ, ψ^-1 and N^-1 mod
q. Software writes the shadow copy through an indirect window and then writes
COMMIT. While the commit is pending, no job of that slot is dispatched, jobs
already dispatched finish on the active copy, and the reference count falls
as they end. When it reaches zero, one pointer bit flips to swap the copies
and the epoch increments. This takes a few cycles, well inside the commit
bound of the Interface specification (section Parameter slots), because
agt_twid holds no per-slot state. A commit raises the global interrupt, and
contexts bound to other slots do not notice it.

Drained slots take turns in a round-robin arbiter, one commit per cycle. The
arbiter sees only registered state, because agt_cmd's acquire arrives late in
the cycle. If a grant goes to the slot that is acquired in the same cycle, the
grant is dropped and the slot keeps its turn. agt_cmd never acquires a pending
slot, so in normal operation no grant is dropped and no commit is delayed.

A write to the shadow copy of a pending slot is refused with PSLVERR and has
no effect, and the slot's COMMIT register shows the pending bit. Otherwise a
job dispatched after the swap could see a set mixed from two writes. After
the swap the shadow copy holds the previous set, so software writes a
complete set before every commit.

Rewriting a slot reconfigures every context bound to it, and all of them wait
for the drain. To change the parameters of one context alone, software writes
and commits a free slot, which commits at once because no job holds it, and
then rebinds the context. A new binding applies from the context's next
dispatch, and a job in flight keeps the slot it was issued under.

Errors, kill and reset
----------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Effect
   * - Bad opcode, field or alignment, slot not valid, job too large
     - The job faults before any task runs
   * - SLVERR or DECERR on a demand read or a data write
     - The job faults, and the fault record holds the cause and address
   * - SLVERR or DECERR on a status write-back
     - The context faults and its ring stops, with no retry
   * - Double-bit ECC error or access outside the partition
     - The job faults
   * - Error on a descriptor fetch
     - The context faults and its ring stops
   * - Kill of a context
     - Its job, if any, aborts and its fetched descriptors are discarded

A fault or a kill first stops the sequencer. The units finish or flush the
tasks of that job slot, agt_strm drops the job's streams, drains and discards
its reads in flight, completes write bursts already started and drops those
not started, and retires the context's prefetch entries and slots. Then the
partition is freed, the slot reference released and the status word written.
Kill or fault handling ends with the B response of that write, whatever its
code, so nothing of the context is left behind and the sequence cannot loop.
A faulted context stops fetching until software clears the fault, and the
faulted descriptor counts as consumed. A killed context returns to idle with
its ring pointers at zero.

While reset is asserted and until its synchronized release, PREADY stays low
and no AXI request is issued. The AXI interconnect and memory are reset with
the block, as AXI requires, so no response to a burst from before the reset
arrives after it. All control registers are reset. The scratchpad is not
reset, and no word of it is read before it is written, because an ECC error on
a stale word would fault the job.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Target
     - Required
     - Design figure
   * - NTT butterfly rate, back-to-back N = 2^16 limbs
     - at least 90% of peak
     - 4096 butterfly cycles per limb. 36 twiddle lanes for 33 products per
       cycle. Loads and stores overlap, 1152 cycles per limb each way at
       256 bytes per cycle.
   * - Multiplier utilization in KEYSWITCH, N = 2^16, 48 limbs, dnum 3,
       200-cycle latency
     - at least 70%
     - 456 M useful products on 416 lanes (128 butterflies, 256 MAC lanes,
       32 ALU lanes) in 1.47 M cycles, 74.8%, from a list schedule of the
       tasks with their dependencies, the landing-slot caps and the unit
       rates that the testbenches measured. This is a schedule budget
       (``make ksw-budget``), not a measurement of the RTL. The Key
       switching document, section Budget, gives the caps, the rates, the
       form that the RTL runs and the per-phase figures.
   * - Key-switch memory traffic
     - fits the ports
     - 817 limb reads (0.94 M cycles) and 384 limb writes (0.44 M cycles)
       within the 1.47 M cycles of the job. The RTL's form moves the same
       limbs.
   * - Prefetch efficiency on key-switching streams
     - at least 90%
     - Key and accumulator streams are each one contiguous run per
       polynomial, and prefetches stop at the operand's end.
   * - Added read traffic over degree one, interleaved short streams
     - at most 10%
     - No prefetch passes the operand's last block in either mode.
   * - Throughput loss of other contexts during a reconfiguration
     - at most 5%
     - A commit uses no shared unit, and contexts on other slots do not wait
       for the drain.
   * - Commit after the drain
     - N/32 + 200 cycles
     - A few cycles
   * - AXI latency cover at 200 cycles
     - no stall
     - 128 bursts in flight, 128 KiB, against 51 KiB needed at 256 bytes per
       cycle
   * - Scratchpad read port in KEYSWITCH
     - under 100%
     - 37.7% of read and 19.8% of write vectors over the job in the schedule
       budget (``make ksw-budget``)

Multiplier utilization counts the lanes that carry operand data, which are
the butterflies, the base-conversion MAC lanes and the ALU lanes, and not the
twiddle lanes. Useful products are the butterfly multiplications, the
base-conversion MACs and the ALU products of the key switch.
