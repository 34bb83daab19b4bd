Transform datapath
==================

The transform datapath runs limb tasks through three units. It takes up to
four limbs at a time, and the passes of two of them share the ring while the
twiddle tables of the next ones are built. The corner turn (``agt_perm``)
reads a limb from the scratchpad in blocks of ``W = 2B`` coefficients, the
butterfly ring (``agt_ntt``) applies up to ``log2 W`` stages to each block,
and the corner turn writes the block back.
The twiddle unit (``agt_twid``) derives every twiddle from the task's root.
What is seen at the task ports is in the Interface specification.

Transform
---------

A limb of ``N = 2^n`` coefficients is transformed by the merged negacyclic
Cooley-Tukey NTT. Stage ``s`` (0 to ``n-1``) pairs indices that differ in bit
``n-1-s`` and multiplies the upper element of the pair by
``psi^brv_n(2^s + i)``, where ``i`` is the index's top ``s`` bits. Slot ``j``
of the result holds ``a(psi^(2 brv_n(j) + 1))``. The inverse runs the stages
in reverse order as Gentleman-Sande butterflies ``((a + b)/2, (a - b) w')``
with ``w' = w^-1 / 2``, so every stage halves and the factor ``N^-1`` needs no
pass of its own. The halving of the sum is an add and a shift, with ``q``
added to an odd sum below ``q`` and taken off above it.

Passes
------

The stages are grouped into passes. A pass reads and writes every coefficient
once and applies its stages to blocks of ``W`` coefficients that contain whole
butterfly groups of those stages. Row ``r`` of a limb buffer holds
coefficients ``rW`` to ``rW + W - 1``, so the last ``log2 W`` stages (the low
index bits) work on rows and the others on columns.

=====  ======  ========================================  =====================
Build  n       Forward passes (stages each)              Row bits per pass
=====  ======  ========================================  =====================
full   12-16   column (n-8), row (8)                     all, none
small  12      column B (6), row (6)                     all, none
small  13, 14  column A (n-12), column B (6), row (6)    top n-12, low 6, none
=====  ======  ========================================  =====================

The inverse runs the same passes backwards. A pass of a limb starts only when
every write of the previous pass of that limb has been accepted.

Pass order
----------

``agt_ntt`` keeps four limb contexts and takes a task whenever the next
context in turn is free, so up to four limbs are in flight. We alternate the
passes of two limbs so that the wait between two passes of one limb is filled
by a pass of the other. For back-to-back limbs ``X``, ``Y``, ``Z`` and ``W``
of two passes each the order is ``X0``, ``Y0``, ``X1``, ``Y1``, ``Z0``,
``W0``, ``Z1``, ``W1``. By the time ``X1`` is read, ``X0`` has been written
for a whole pass of ``Y``. The tables of ``Z`` and ``W`` are built while ``X``
and ``Y`` run, and the context of ``X`` takes the fifth limb as soon as ``X``
completes, which is a whole pair of limbs before that limb is needed. Four
contexts are needed at ``N = 2^12``, where a limb takes 192 ring cycles and
its tables up to about 130. With two, the next limb could only be taken when a
limb completed, too late to hide its tables.

``agt_twid`` picks the order, because it has to make the sets in the order
the blocks enter the ring. When it starts a pass it takes, in this order:

1. The oldest other limb with a pass left whose root squares are done.
2. The current limb, if it has a pass left.
3. The oldest limb with a pass left, waiting for its tables.

Tables are built in task order, so the limb of the first rule has its table
or gets it within a few dozen cycles, and the generator waits for it. This
matters at the start of a run. The current limb's next pass could not start
before its last pass has been written, so a short wait for the other limb
costs nothing. A younger limb's last pass waits until every
older limb has made its own last pass, so limbs complete in task order.
``agt_ntt`` reads the passes in the order it gets them and holds each until
the writes of the previous pass of its limb have been accepted. The unit
bench's pass_order test checks this order for eight back-to-back limbs, for
two limbs taken while a lone limb's last pass is made, before their root
squares are done, and for three small limbs behind a large one, whose first
passes must follow in task order.

Block shapes
------------

Every vector access touches each bank once under the scratchpad's skew
``skew(r) = (r + r/BANKS + r/(4 BANKS)) mod BANKS``. A group is the set of
vectors whose coefficients form whole blocks. It has ``G`` vectors and gives
``G`` blocks.

===================  =====  ==============================================  ====================
Pass                 G      Vector                                          Rotation
===================  =====  ==============================================  ====================
row                  1      row ``r``                                       ``skew(r)``
full column, R<=64   1      all R rows of word columns ``j + R t``          ``j``
full column, R>=128  R/64   rows ``64v .. 64v+63`` of word column ``k``     ``k + v``
small column B       4      rows ``64g + 16v .. +15`` of word column ``k``  ``k + v + 5g``
small column A       1      rows ``r + 64t`` of word columns ``j + Ts``     ``j + skew(r)``
===================  =====  ==============================================  ====================

Here ``R = N/W`` is the number of rows and ``T = 2^(n-12)``. In column A lane
``d`` holds ``t = d mod T``, because the skew adds ``5t`` and ``5t = t mod T``.
Row passes visit rows in bit-reversed order and column B groups visit ``g`` in
bit-reversed order, so that the twiddle factors of consecutive blocks step by
a constant (see below).

Corner turn
-----------

``agt_perm`` lands every vector of a group in four quarter RAMs and reads
blocks out of them. Unit ``c`` of vector ``v`` (coefficient ``c`` of every
word) becomes quarter ``{c_low, v}`` of block ``c_high``, where ``c_high`` is
the top ``log2 G`` bits of ``c``. The unit is stored in RAM
``c xor (v << (2 - log2 G))`` at slot ``base + v``, so a vector writes every
RAM once at one slot and a block reads every RAM once at its own slot. The
scatter side is the same buffer used the other way round. Row passes go
through it with ``G = 1``. Each side hands its blocks on through a FIFO in
RAM (``agt_ram_fifo``), whose entry shows two cycles after its push. Three
entries, one more than a register FIFO would need, keep a block a cycle
moving.

A block therefore arrives in the gathered order ``{c_low, v, d}``. A fixed
lane map per pass turns it into ring order:

* ``gamma`` maps the pass's natural order (its batch bits above its stage
  bits, lowest stage bit at lane 0, called C order) to the gathered lane. It
  is the identity except for row passes, where C order is ``{d, c}``, and
  small column A, where it undoes the ``5t`` skew.
* The forward ring takes C order rotated right by the pass length ``P``, and
  returns C order. The inverse ring takes C order and returns it rotated right
  by ``P``.

There are six maps per build and each side selects one with a multiplexer.

Ring
----

The ring has ``B`` butterfly lanes and a depth of ten cycles: an add stage
used by the inverse, the eight Barrett stages, and an add stage used by the
forward. Every cycle one block occupies the lanes, so the ring holds ten
blocks, one per phase slot. A forward lap pairs lanes ``p`` and ``p + B`` and
writes lanes ``2p`` and ``2p + 1`` (lane index rotated left by one), an
inverse lap pairs lanes ``2p`` and ``2p + 1`` and writes lanes ``p`` and
``p + B``. After ``P`` laps the block leaves and the slot takes the next block
in the same cycle.

Each slot keeps its block's lap count, pass length, limb context, direction
and write map. The limb context (one of four) holds the task's modulus,
Barrett constant, direction and job, so blocks of several limbs, both
directions and two ring degrees share the ring. The constants of the
entering block and of the recirculating one are both looked up before the
entry decision, which then only picks one of the two, so the number of
contexts adds nothing to the path from the entry decision to the lanes. Two
rules keep the scatter simple:

* A block enters only with a scatter slot reserved for it (16 slots).
* A block enters only if it leaves after every block already in the ring.
  Blocks therefore leave in entry order, and a short pass that follows a long
  one waits ``(P_long - P_short) x 10`` cycles.

Twiddle sets
------------

For stage ``k`` of a pass, write the pair's index above the pass as ``hi``
(``h`` bits) and the already transformed bits of the pass as ``lo``. The
twiddle factors as

``psi^(2^(n-1-h-k) (2 brv_h(hi) + 1))  x  Psi^brv_(L-1)(lo)``

with ``L = log2 W`` and ``Psi = psi^(2N/W)``, a root of order ``W``. The first
factor is ``f(k) = a_k^(2x+1)`` with ``a_k = psi^(2^(n-1-h-k))`` and
``x = brv_h(hi)``, which is why blocks are visited in bit-reversed ``hi``
order. The second factor is the lane table ``T[m] = Psi^brv(m)``, the same
for every block. In the constant geometry, pair ``p`` of lap ``k`` has
``lo = p mod 2^k``.

A block's twiddle set holds ``f(k) T[m]`` for ``k < P`` and ``m < 2^k`` at
entry ``2^k - 1 + m``, ``2^P - 1`` products in all. The ring keeps each
block's set in a RAM by phase and gives pair ``p`` of lap ``k`` the entry
``2^k - 1 + (p mod 2^k)``. The inverse uses the same sets built from
``psi^-1`` and a lane table scaled by ``1/2``, and runs ``k`` from ``P - 1``
down to 0.

``agt_twid`` has three kinds of lane work, each in a module of its own under
``agt_twid``, which holds the lanes, the pass order, the set generator and
the set queue.

============  ===========  ====================  ================================
Work          Lanes        Module                What
============  ===========  ====================  ================================
Set products  32 / 11      ``agt_twid``          ``ceil((W - 1) / L)`` lanes, one
                                                 chunk per cycle
Seed          1            ``agt_twid_seed``     ``f(k)`` of four consecutive
                                                 ``x``, stepped by ``a_k^8``
Derivation    3 / shared   ``agt_twid_derive``   squares ``psi^(2^j)`` and the
                                                 lane table ``T``
============  ===========  ====================  ================================

Each Barrett lane of ``agt_twid`` takes its operands, valid bit, side-band
and limb slot from a register. The lane multiplies straight from its ports,
so we choose the lane's work one cycle and hand it over the next, and a
product is back nine cycles after it was chosen.

A full row set takes 8 chunks of 32 products and a small one 6 chunks of 11,
so a set is ready every ``L`` cycles, the rate of a ring running only row
blocks. Every block of one ``x`` has the same set, so we make it once and
give it a use count, the number of blocks of that ``x``. A column pass of the
full build has only ``x = 0`` and makes one set for the whole pass (16 uses
at ``N = 2^12``, 256 at ``N = 2^16``). A set leaves its queue with the last
block that takes it. The queue keeps its entries in ``agt_ram_1r1w``
(``agt_ram_fifo``) and reads the head ahead into the RAM's output register,
so a set reaches the ring two cycles after it is complete instead of one.

Because a row set takes as long to make as a full ring takes to accept a row
block, the generator cannot catch up once a row pass has started. It has to
be ahead when the pass begins, since the column blocks of the pass before
leave the ring twice as fast as row sets come. A column pass costs the product
lanes almost nothing, so the generator gets ahead during it, as far as the
queue lets it. The queue therefore holds 12 sets in both builds. With 4, a
row pass at ``N = 2^12`` would start with at most two sets in hand and lose
12 to 15 cycles to gaps in the ring. A full-build set is 9,180 bits wide, so
the RAM takes the same 200 register files at a depth of 12 as at 4.

The seed lane loads the factors of ``x = 0`` for every lap in the cycle a
pass starts, and then forms ``a_k^3``, ``a_k^5`` and ``a_k^7``. Each of these
parities can be used as soon as its own products are back, so the second
block of a row pass waits for one round of products and not for all three. The
``a_k^7`` products take ``a_k^3`` without waiting for it. Only a pass with
``h`` above 0 forms them, and such a pass has ``P = L`` laps, so the
``a_k^7`` of a lap is chosen ``2L`` cycles (12 or 16) after its ``a_k^3``,
which is back and written ten cycles after it was chosen. An assertion in
``agt_twid_seed`` checks it.

The derivation works per limb, with one table slot per limb context. The
squares form a chain of ``n`` products on the first derivation lane, each
waiting for the one before. The chains of every limb taken run side by side
on that lane, one square in flight per limb, so the chain of the next limb
is done by the time its table is started. A square that comes back issues
the next square of its limb in the same cycle, so a step takes a lane's
nine cycles. This matters only for the first limb of a run,
whose chain nothing else hides. The powers ``P[j] = Psi^j`` behind
the lane table (``T[m] = P[brv(m)]``) are made one limb at a time, in index
order, as ``P[2^r + e] = P[e] x Psi^(2^r)``, starting from ``P[0]`` equal to
1, or ``1/2`` for the inverse, which scales the whole table. ``Psi^(2^r)`` is
one of the squares, so entry ``2^r + e`` issues as soon as ``P[e]`` is back
and that square is made. The table therefore runs alongside the chain and
uses every derivation lane the chain leaves free. The full build has three
derivation lanes of its own. The small build has no spare lane, so the
derivation borrows the top product lane whenever a chunk leaves it idle.

The last two rounds hold three quarters of the table, ``P[W/8]`` to
``P[W/2 - 1]``, and take 32 cycles on the three derivation lanes of the full
build. When
the set generator is out of its run as the first of these rounds begins, which
is the case while the first limb's table is built or while the generator waits
for this very table, the two rounds go to the product lanes instead. They
issue in wide steps of 32 entries (10 in the small build, where the top lane
stays with the derivation), one step for the first round and two for the last,
each step as soon as its operands are back and its square is made. A step
starts at a fixed index, so lane ``l`` takes its operand from ``P[l]`` or
``P[l + 32]`` (``P[l + 10]`` in the small build) and needs no wide select.
Once the index-order issue has passed the start of these rounds, because the
generator was busy then, it finishes the table itself.

The powers are built in a working array of ``W/2`` entries in flip-flops,
which the derivation lanes read and write in any order. When the table is done
we copy it, one row per cycle, into the limb's slot of the table RAM. The RAM
has one row per chunk of set entries, each entry holding ``P[brv(m)]`` for the
entry's ``m``, so the product lanes read one row per cycle and need no select.
The set generator reads the row of its next chunk a cycle ahead. It may start
on a table as soon as the copy has written the first row, because it reads at
most one row a cycle, from row 0 up, and always a cycle behind the copy. The
RAM has 8 rows per slot and 4 slots, 32 x 1152 bits in the full build and 32 x
396 bits in the small one, behind ``agt_ram_1r1w``. The working array stays in
flip-flops although it is 4,608 bits in the full build, because three lanes
read and write it at any index in the same cycle, which a one-read one-write
RAM cannot serve.

Ports between the units
-----------------------

All of these are internal to the transform datapath and valid/ready unless
noted.

=======================================  ===========  ==========================================
Signals                                  From, to     Meaning
=======================================  ===========  ==========================================
``twid_valid_o``, ``twid_o``             ntt, twid    Limb job: context, direction, n, q, mu,
                                                      bit length of q, root
``order_valid``, ``order``               twid, ntt    One pass to read: context and pass index,
                                                      in the order of the sets
``set_valid``, ``set``                   twid, ntt    One twiddle set per x, in block order,
                                                      taken by each block of that x
``cmd_valid_o``, ``cmd_o``               ntt, perm    One vector read: request, group size,
                                                      read map, block side-band
``blk_valid``, ``blk``, ``blk_info``     perm, ntt    Block in ring order
``exit_valid_o``, ``exit_o``             ntt, perm    Block leaving the ring, no backpressure
``slot_free``                            perm, ntt    Pulse per scatter slot freed
``whdr_valid_o``, ``whdr_o``             ntt, perm    Write header of the next vector
=======================================  ===========  ==========================================

Barrett multiplier
------------------

``agt_mulred`` returns ``a b mod q`` eight register stages after its inputs,
for ``q < 2^36`` odd, ``s`` the bit length of ``q`` and
``mu = floor(2^(2s) / q)``. The host writes ``mu`` with the slot's other
constants, and ``s`` is derived from ``q`` when a task is taken. The stages
are the four 18-bit partial products, their sum ``x``, the shift
``x >> (s-1)``, its four partial products with ``mu``, their sum, the shift
by ``s + 1`` that gives the quotient estimate ``u``, the low 38 bits of
``u q``, and ``x - u q`` (below ``3q``) reduced by at most two subtractions.
The lanes of one instance share ``q``, ``mu`` and ``s``.

Measured results
----------------

Utilization counts ``N/2 x log2 N`` butterflies per limb against ``B``
butterflies per cycle (``make ntt-rate``, unit part). Each run issues
back-to-back limbs of one direction, each under its own random NTT-friendly
modulus, as a key switch issues them, and checks every limb against galois.
The whole figure counts every limb from the first task taken to the last
completion, so it includes the first limb's tables and the drain of the last
limb. The steady figure counts the limbs that complete after the second
completion, from it to the last, which is the cadence of a long run. The
tables column is the longest time one limb's lane table was being built and
copied, in cycles. The root squares run before and beside it and are not
counted.

=====  =========  =====  =====  ======  =======  ======
Build  Direction  N      Limbs  Whole   Steady   Tables
=====  =========  =====  =====  ======  =======  ======
full   forward    65536  6      99.07%  99.91%   162
full   inverse    65536  6      98.85%  100.01%  162
full   forward    4096   8      85.24%  95.05%   130
full   inverse    4096   8      83.34%  94.89%   131
small  forward    16384  6      98.98%  99.75%   334
small  inverse    16384  6      98.76%  99.72%   334
small  forward    4096   8      97.22%  99.78%   310
small  inverse    4096   8      96.54%  99.98%   278
=====  =========  =====  =====  ======  =======  ======

A steady figure can pass 100% slightly, because part of the work of the
limbs it counts is done before its window opens.

At the largest ``N`` what is left of the loss is the first limb's tables and
the fill and drain of the ring at the start and end of the run. The small
build's tables take longer than the full build's because their only lane is
borrowed and a row pass leaves it free one cycle in six. They still finish
well inside a pass of another limb.

Both lanes were synthesized, placed and clock-tree synthesized on ASAP7 at
the slow corner with a 2.5 ns clock, 500 ps maximum and 50 ps minimum input
and output delays (``syn/unit/run.sh <unit> cts``). They were not routed.

=================================  ==========  ====================
Unit                               Synth area  Worst setup slack
=================================  ==========  ====================
Butterfly lane (``agt_ntt_bfly``)  3543 um2    +316 ps
Twiddle lane (``agt_mulred``)      3039 um2    +612 ps
=================================  ==========  ====================

The butterfly lane's worst path runs from an input through the inverse sum
stage, which holds three 37-bit sums and a selection.

``agt_twid`` of the full build, synthesized with its Barrett lanes, seed and
derivation boxed
(``SYN_BLACK_BOXES="agt_twid_seed* agt_twid_derive*" syn/run.sh agt_twid full``),
has +420.2 ps of slack at the slow corner, on the pass order output. The
lanes take their operands from registers, so a lane's first product stage
has a cycle of its own and is timed in the lane's run. The seed and the
derivation are timed in runs of their own (Synthesis and timing).

Limits
------

At ``N = 2^12`` in the full build a limb takes 192 ring cycles, and eight
limbs take 1,536. Use case 1 asks for 90% at this degree over the whole run,
and the figures above miss it. We counted, cycle by cycle on the unit bench,
every cycle in which the butterfly lanes were idle, and split them by what
the waiting block lacked.

==========================================  ===========  ===========
Cause of an idle ring cycle                 Forward      Inverse
==========================================  ===========  ===========
First limb's tables, to its first block     121          128
Set missing, generator waiting for a table  8            0
Set missing, generator running              27           78
Column block held behind row blocks         51           64
Drain after the last block entered          59           31
Other                                       0            6
Run length in cycles                        1,802        1,843
==========================================  ===========  ===========

The counts in this table and below were taken before the lanes took their
operands from registers. That stage adds a cycle to every square, so about
11 cycles to the first limb's tables at ``N = 2^12``, and the rates of
``make ntt-rate`` at this degree moved by less than half a point.

The first limb cannot start sooner than its root squares allow. The last
round of its table needs ``psi^(2^(n-1))``, the end of a chain of ``n - 1``
squares of nine cycles each, and the results of the round before it, so at
``N = 2^12`` the table is done 107 cycles after the task is taken, and the
first set reaches the ring 14 cycles later. At the other end, a forward run
ends with a row pass. The ring is then full of row blocks that entered
eight cycles apart, and it empties over the 80 cycles that the last one
needs, which together with the last write costs about 59 cycles. An
inverse run ends with a column pass and loses about 31 there, but it starts
with a row pass, which fills the ring only as fast as row sets are made
(65 of its 78 set cycles). With every other loss gone, a forward run would
take about 1,716 cycles (89.5%) and an inverse run about 1,760 (87.3%), so
this datapath cannot reach 90% at ``N = 2^12`` over an 8-limb run.

Two changes outside the transform datapath would move the bound. The parameter
slot could hold the root squares of each limb, which the requirements' twiddle
seeds allow, so that the first table starts with its squares done, and its
first block would enter about 40 cycles sooner. And the ring could let a
column block of the next limb leave before the row blocks ahead of it, which
needs the scatter side of ``agt_perm`` to take two passes at once. Neither is
built.

What remains of the steady loss is the rule that blocks leave the ring in the
order they entered. A column block entering after row blocks waits until it
would leave after them, about 16 cycles at each change from a row pass to
a column pass. Taking the limbs in turn, so that the first passes of all four
run back to back, halves those changes but makes the second limb wait for its
table at the start and the fifth for its context, and measured lower.

The four limb contexts had a review of their own (Design review document,
rows N1 and N2). The twelve-set queue, the table rounds on the product lanes
and the forwarded squares came after it and have not been reviewed.
