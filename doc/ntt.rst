Transform datapath
==================

The transform datapath runs limb tasks through three units, two limbs at a
time. The corner turn (``agt_perm``) reads a limb from the scratchpad in blocks of
``W = 2B`` coefficients, the butterfly ring (``agt_ntt``) applies up to
``log2 W`` stages to each block, and the corner turn writes the block back.
The twiddle unit (``agt_twid``) derives every twiddle from the task's root.
This page describes the scheme. What is seen at the task ports is in the
interface specification.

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

The ring holds two limbs at a time, and we alternate their passes so that the
wait between two passes of one limb is filled by a pass of the other. For two
back-to-back limbs ``X`` and ``Y`` of two passes each the order is ``X0``,
``Y0``, ``X1``, ``Y1``. By the time ``X1`` is read, ``X0`` has been written
for a whole pass of ``Y``, and ``X`` completes during ``Y1``, so the next
limb takes its place before ``Y1`` ends.

``agt_twid`` picks the order, because it has to make the sets in the order
the blocks enter the ring. When it starts a pass it switches to the other limb
if that limb has a pass left, and stays with the current limb otherwise. The
other limb is taken only once its tables are built, unless the current limb
has nothing left. The younger limb's last pass waits until the older limb has
started its own last pass, so limbs complete in task order. ``agt_ntt`` reads
the passes in the order it gets them and holds each until the writes of the
previous pass of its limb have been accepted.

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

Each slot keeps its block's lap count, pass length, limb context and write
map. The limb context (one of two) holds the task's modulus, Barrett
constant, direction and job, so blocks of two limbs, two directions and two
ring degrees share the ring. Two rules keep the scatter simple:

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

A full row set takes 8 chunks of 32 products and a small one 6 chunks of 11,
so a set is ready every ``L`` cycles, the rate of a ring running only row
blocks. Sets wait in a queue of 4 (full) or 12 (small) entries. The queue
(``agt_ram_fifo``) keeps its entries in ``agt_ram_1r1w`` and reads the head
ahead into the RAM's output register, so a set reaches the ring two cycles
after it is complete instead of one.

The derivation works per limb into one of two table slots, one for the limb
being generated and one for the next. The squares form a chain of ``n``
products on the first derivation lane, each waiting for the one before. The
powers ``P[j] = Psi^j`` behind the lane table (``T[m] = P[brv(m)]``) are made
in index order as ``P[2^r + e] = P[e] x Psi^(2^r)``, starting from ``P[0]``
equal to 1, or ``1/2`` for the inverse, which scales the whole table.
``Psi^(2^r)`` is one of the squares, so entry ``2^r + e`` issues as soon as
``P[e]`` is back and that square is made. The table therefore runs alongside
the chain and uses every derivation lane the chain leaves free. The full build
has three derivation lanes of its own. The small build has no spare lane, so
the derivation borrows the top product lane whenever a chunk leaves it idle.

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
``set_valid``, ``set``                   twid, ntt    One twiddle set per block, in block order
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
tables column is the longest derivation of one limb's tables, in cycles.

=====  =========  =====  =====  ======  ======  ======
Build  Direction  N      Limbs  Whole   Steady  Tables
=====  =========  =====  =====  ======  ======  ======
full   forward    65536  6      98.09%  99.13%  168
full   inverse    65536  6      98.08%  99.13%  168
full   forward    4096   8      68.15%  74.42%  132
full   inverse    4096   8      62.87%  64.54%  132
small  forward    16384  6      98.05%  98.83%  332
small  inverse    16384  6      98.00%  98.86%  328
=====  =========  =====  =====  ======  ======  ======

At the largest ``N`` what is left of the loss is the first limb's tables, the
fill and drain of the ring at the start and end of the run, and about 36
cycles per limb in the steady run, which has not been broken down further.
In the small build column A also waits 40 cycles behind the row pass of the
other limb once per pair of limbs, because blocks leave the ring in the order
they entered. The small build's tables take longer than the full build's
because their only lane is borrowed and a row pass leaves it free one cycle
in six. They still finish well inside a pass of the other limb.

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

Limits
------

At ``N = 2^12`` in the full build a limb takes 192 ring cycles and its
tables 132. The next limb can only be taken, and its tables started, once a
limb has completed, because the ring holds two limbs, so the tables, the
drain of the completing limb and the first blocks of the next one are no
longer hidden. The short column pass also waits 40 cycles behind a row pass
of the other limb. This holds the rate at ``N = 2^12`` to the figures above.
There is no target below the largest ``N``.
