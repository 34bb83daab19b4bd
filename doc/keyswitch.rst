Key switching
=============

agt_ksw runs KEYSWITCH jobs, one at a time. It is a sequencer like the ones in
agt_cmd. It issues limb tasks to agt_ntt, agt_bconv and agt_alu, opens read and
write streams in agt_strm, and keeps a scoreboard of its scratchpad buffers.
The arithmetic of the job is given in the Interface specification, section
KEYSWITCH, and the reference model is ``dv/model/agt_model/ksw.py``. This page
describes the order in which we run the work so that the butterflies, the
conversion lanes and the ALU lanes stay busy, and the budget that follows from
it.

The examples use the shape of the utilization target, N = 2^16, l = 48,
dnum = 3 (α = 16) and K = 16 special limbs. A limb is then 256 scratchpad rows
and 294,912 bytes, one limb transform takes 4096 butterfly cycles, and one ALU
pass over a limb takes 2048 cycles.

Arithmetic
----------

Digit j covers source limbs jα to min((j+1)α, l) - 1. ModUp takes the digit's
limbs to the coefficient domain, scales each by q̂_i^-1 and converts them to
every ciphertext limb below l outside the digit and to the K special limbs,
with Q' the product of the digit's own moduli. The digit's own limbs enter the
inner product unchanged. Each of the l + K extended limbs is multiplied with
both key polynomials of the digit and added into the two accumulators, whose
key limbs are addressed by the slot's Q. ModDown takes the K special limbs of
an accumulator to the coefficient domain, scales them by (P/p_k)^-1, converts
them to the l ciphertext limbs and forms (acc - conv)·P^-1. No rounding term is
added, and the u·Q' multiple that fast conversion may leave is not corrected.

All of this is exact modular arithmetic, so the order of the sums does not
change a single bit. The schedule below uses that freedom in two places. The
product of a digit's own limb with its key limb is added into the accumulator
during ModDown instead of during the digit, and ModDown converts with negated
factors, so it produces -conv and adds the accumulator to it.

Phases
------

A job runs dnum digit phases and then two ModDown phases, first for
accumulator 0 (ADDR2) and then for accumulator 1 (ADDR3). Each phase has an
input stage and a conversion stage.

In the input stage of digit j, the digit's own limbs are loaded, inverse
transformed in place and scaled by q̂_i^-1 with MULC. In the input stage of a
ModDown phase, the accumulator's K special limbs are loaded from the
workspace, inverse transformed and scaled by (P/p_k)^-1.

In the conversion stage, agt_bconv produces the outputs in groups of four.
Every output limb is transformed forward and then passes through the ALU.

.. list-table:: ALU passes per output limb
   :header-rows: 1
   :widths: 18 22 30 30

   * - Phase
     - Pass
     - Operands
     - Result
   * - Digit
     - MUL or MAC, once per key component
     - converted limb (scratchpad), key limb (stream), accumulator limb
       (stream, MAC only)
     - accumulator limb (stream)
   * - ModDown
     - MAC
     - source limb (stream), key limb of its own digit (stream), -conv
       (scratchpad)
     - w, written over -conv
   * - ModDown
     - MODSWITCH with c0 = P^-1, c2 = q - 1
     - accumulator limb (stream), w (scratchpad)
     - (acc + w)·P^-1, destination limb (stream)

The first pass of an output in a digit is MUL when no earlier digit has touched
that accumulator limb, so nothing is read. MODSWITCH computes
(a - b·c2)·c0, which with these constants is (a + b)·P^-1, so the
finishing step costs one pass.

Both ModDown phases read the source, because each adds its own-limb products.
A ModDown writes destination limb i only after it has read source limb i, so
its own destination may overlap the source. The other one may not, because the
second phase still reads the source. agt_ksw therefore runs the ModDown whose
destination overlaps the source last, and ADDR2 and ADDR3 must not overlap
each other.

Overlap rules
-------------

The NTT has the most work of any unit, 1,310,720 cycles, so the schedule is
built to keep it busy. The other units then have some slack in every phase.

1. Inputs are released when the last conversion group of a phase ends. The
   next phase's limbs load into them at once, and up to four spare buffers let
   the first of them load earlier.
2. The transforms of a phase's last conversion group wait for the next phase's
   inverse transforms. They run while agt_bconv converts the next phase's first
   group, which would otherwise leave the NTT idle for 16,384 cycles.
3. Conversion outputs live in a ring of ten limb buffers. A buffer is reused
   as soon as the ALU starts its last pass over it. With n inputs the
   conversion writes a row every 4n cycles and the ALU reads one every 8, so
   the new group never overtakes the ALU. A conversion of a single input is
   faster than the ALU, and its buffer waits for the end of the pass.
4. Read streams open when the task that produces the ALU's scratchpad operand
   starts, so the first blocks have landed when the ALU pass begins. The
   streams of one pass hold at most half of the landing slots, because the two
   passes of an output are open at the same time.
5. Stream reads of ALU passes go ahead of limb loads on the read ports.
6. In every digit but the last, outputs whose accumulator limb must be read
   are spread evenly among those without one. A pass with two streams needs
   288 bytes per cycle against the ports' 256, so these passes are kept apart.
7. The last digit converts the special limbs first, so ModDown can load them
   as soon as that digit's inputs are released.

Buffers
-------

The job's scratchpad partition holds the inputs of one phase, up to four spare
input buffers, the conversion ring and the constant table. With C =
floor(7296/R) limb buffers of R rows and a table of T limbs, agt_cmd reserves
min(C, max(α, K) + 14 + T) limb buffers for a KEYSWITCH, so the job never
fails the capacity check. The target shape takes all 28 buffers and has room
for one spare.

.. list-table:: Scratchpad use at N = 2^16, α = K = 16
   :header-rows: 1
   :widths: 40 20 20

   * - Area
     - Limb buffers
     - Rows
   * - Phase inputs, max(α, K)
     - 16
     - 4096
   * - Spare input
     - 1
     - 256
   * - Conversion ring
     - 10
     - 2560
   * - Constant table
     - 1
     - 256
   * - Total, of 7296
     - 28
     - 7168

The key limbs, the accumulators, the source limbs of ModDown and the
destination limbs never enter the scratchpad. They stream between memory and
the ALU.

Spill
-----

A phase keeps at most F = C - 10 - T inputs resident. When a
digit's α limbs or the K special limbs exceed F, we split them into
ceil(inputs/F) slices of nearly equal size and run the conversion stage once
per slice. The partial conversion of a slice is transformed and multiplied into
the accumulators like a whole one. In ModDown, a slice before the last adds its
-conv into the accumulator in the workspace, and the last slice runs the
finishing passes. Because the conversion is linear and exact modulo every
output modulus, the result is the same bit for bit.

Slicing costs one more forward transform and inner product per output and per
extra slice, and nothing of the inputs is written back to memory. At N = 2^16
with l = 48 it applies to dnum 1 (three slices of 16) and dnum 2 (two slices of
12), and in the small build at N = 2^14 to dnum 1.

Constant table
--------------

agt_ksw takes every constant from the job's table at ADDR1, which it loads
into one limb buffer before the first phase. Each digit has a record of
q̂_t^-1 for its scaling and one record of conversion factors per output, and
ModDown has a record of (P/p_k)^-1, the MODSWITCH records of P^-1 and q - 1
and one record of negated factors -(P/p_k) mod q_i per output. The
record layout is the one built by ``constant_table`` in the reference model.

Memory traffic
--------------

.. list-table:: Limb transfers at N = 2^16, l = 48, dnum 3, K = 16
   :header-rows: 1
   :widths: 30 35 35

   * - Phase
     - Reads
     - Writes
   * - Digit 0
     - 16 source, 96 key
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
     - 816
     - 384

A limb takes 1152 cycles at 256 bytes per cycle, so the reads need 940,032
cycles and the writes 442,368.

Budget
------

``dv/model/ksw_budget.py`` builds the task graph of this schedule for a shape
and a build, and list-schedules it over the NTT, agt_bconv, the ALU and the
read and write ports. Each unit starts its ready task of highest priority
whenever it is free. Tasks carry their latencies (200 cycles for memory), ALU
passes wait for their streams in 64 chunks per limb, and buffers are taken from
the pools above. It is executable arithmetic for the schedule, not a
simulation of the RTL, and ``test_budget_of_target_shape`` checks its unit
totals and the 70% target. Run it with

.. code-block:: text

   python3 dv/model/ksw_budget.py --build full --dnum 3
   python3 dv/model/ksw_budget.py --all

.. list-table:: Budget at N = 2^16, l = 48, dnum 3, K = 16, 200-cycle latency (busy cycles per unit)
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
     - 349,402
     - 262,144
     - 196,608
     - 229,376
     - 129,024
     - 110,592
   * - Digit 1
     - 271,132
     - 262,144
     - 196,608
     - 229,376
     - 202,752
     - 110,592
   * - Digit 2
     - 288,796
     - 262,144
     - 196,608
     - 229,376
     - 239,616
     - 110,592
   * - ModDown 0
     - 271,018
     - 262,144
     - 196,608
     - 229,376
     - 184,320
     - 55,296
   * - ModDown 1
     - 214,440
     - 262,144
     - 196,608
     - 229,376
     - 184,320
     - 55,296
   * - Total
     - 1,394,788
     - 1,310,720
     - 983,040
     - 1,146,880
     - 940,032
     - 442,368

The job performs 456.1 M useful products (167.8 M butterfly multiplications,
251.7 M conversion MACs and 36.7 M ALU products) on 416 lanes, so the
utilization is 456.1 M / (416 × 1,394,788) = 78.6%, against a target of 70%.
The NTT alone needs 1,310,720 cycles (83.7%). Of the 84,068 cycles beyond it,
about 15,000 are the first conversion group of the job, about 12,000 are read
stalls in digit 2, where every output streams four limbs, and the rest are
phase changes and the last group's tail. The first phase's "cycles added"
includes that start-up. The scratchpad ports are 39.6% busy for reads and
20.9% for writes.

.. list-table:: Largest shapes of each build, 200-cycle latency, K = α
   :header-rows: 1
   :widths: 12 12 10 10 20 18 18

   * - Build
     - N
     - l
     - dnum
     - Inputs
     - Cycles
     - Utilization
   * - full
     - 2^16
     - 48
     - 1
     - 3 slices
     - 2,485,644
     - 61.1%
   * - full
     - 2^16
     - 48
     - 2
     - 2 slices
     - 2,044,186
     - 57.0%
   * - full
     - 2^16
     - 48
     - 3
     - resident
     - 1,394,788
     - 78.6%
   * - full
     - 2^16
     - 48
     - 4
     - resident
     - 1,535,868
     - 71.6%
   * - small
     - 2^14
     - 24
     - 1
     - 2 slices
     - 838,628
     - 55.5%
   * - small
     - 2^14
     - 24
     - 2
     - resident
     - 570,506
     - 66.3%
   * - small
     - 2^14
     - 24
     - 3
     - resident
     - 650,980
     - 57.1%
   * - small
     - 2^14
     - 24
     - 4
     - resident
     - 750,756
     - 51.4%

The small build's ALU has a quarter of the full build's lanes while its
transforms at N = 2^14 are shorter, so the ALU bounds its digits. Sliced shapes
count only the products of the unsliced algorithm as useful. The budget is
sensitive to memory latency through the landing slots. At 400 cycles the same
script gives 61.3% for the target shape, because a pass with two streams then
needs more data in flight than its share of the slots.

What the RTL must provide
-------------------------

The budget holds only if the units behave as the script assumes.

* agt_alu takes any of its operands from a read stream instead of a
  scratchpad row, up to two streams per pass, and can send its result to a
  write stream. It runs passes back to back without a bubble and stalls, not
  drops, when a stream is late.
* agt_strm opens a stream ahead of its ALU pass, serves the streams of ALU
  passes ahead of limb loads, and gives each stream a cap of landing slots of
  at least a quarter of the port's slots.
* agt_bconv converts a group of four outputs from n inputs in n·N/64 cycles in
  the full build, runs groups back to back, and honours negated factors from
  the table like any others.
* agt_ntt overlaps consecutive limbs and takes the limbs of the next phase
  ahead of the last group's outputs, in the order agt_ksw issues them.
* agt_ksw issues a task as soon as its inputs are complete, in the priority
  order of the overlap rules, and never holds a unit for a task that is not
  ready.
