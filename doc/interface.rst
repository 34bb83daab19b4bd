Interface specification
=======================

Angetenar-FHE is a memory-to-memory job engine. Software places 64-byte
descriptors in a ring in host memory, one ring per context, and writes the
ring's tail index through the APB port. The block fetches each descriptor over
AXI, runs the job against the parameter slot the context is bound to, writes
the result limbs to memory, and writes a status word back into the descriptor.
This document gives everything that can be seen at the ports and registers, so
that the block can be verified from it alone.

Ports
-----

There is one clock and one reset. Every port is synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 18 10 22 50

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock, 400 MHz target. Datapath, AXI and APB share it.
   * - ``rst_ni``
     - in
     - logic
     - Active-low reset. Assertion is asynchronous, release is synchronized
       inside the block over two clock edges.
   * - ``apb_req_i``
     - in
     - ``agt_apb_req_t``
     - APB4 requester signals: ``paddr`` (16 bits), ``pprot``, ``psel``,
       ``penable``, ``pwrite``, ``pwdata`` (32 bits), ``pstrb``.
   * - ``apb_rsp_o``
     - out
     - ``agt_apb_rsp_t``
     - APB4 completer signals: ``prdata``, ``pready``, ``pslverr``.
   * - ``axi_req_o[P]``
     - out
     - ``agt_axi_req_t``
     - AXI4 manager request channels AW, W, AR and the B and R ready signals,
       one per port.
   * - ``axi_rsp_i[P]``
     - in
     - ``agt_axi_rsp_t``
     - AXI4 manager response channels B and R and the AW, W and AR ready
       signals, one per port.
   * - ``ctx_irq_o[C]``
     - out
     - logic
     - Level interrupt of each context.
   * - ``global_irq_o``
     - out
     - logic
     - Level interrupt for block-wide events.

The two builds differ in the following figures. Everything else in this
document holds for both.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full build
     - Small build
   * - AXI ports P
     - 4
     - 1
   * - Contexts C
     - 64
     - 16
   * - Job slots (jobs in flight)
     - 4
     - 2
   * - Butterflies B, row width W = 2B
     - 128, 256
     - 32, 64
   * - Ring degree N
     - 2^12 to 2^16
     - 2^12 to 2^14
   * - Ciphertext limbs, special limbs per slot
     - 48, 48
     - 24, 24
   * - Parameter slots
     - 16
     - 16

The reduced configuration of the netlist checks (Architecture document,
section Builds) has 2 contexts, 1 job slot, 1 AXI port, 32 butterflies, N = 2^12
only and 2 and 2 limbs per slot, and its BUILD0 and BUILD1 registers say so.
It is used for verification only.

The structs are defined in ``agt_pkg``. Fields are listed there from most to
least significant bit. The AXI ports have 48-bit addresses, 512-bit data and
6-bit IDs, and carry no region or user signals.

AXI behaviour
-------------

Every data transfer is one 1 KiB block, an INCR burst of 16 beats of 64 bytes
(``len`` 15, ``size`` 6), at a 1 KiB aligned address. In the full build,
address bits [11:10] select the port, so consecutive blocks of one operand go
to ports 0, 1, 2, 3, 0 and so on. The small build uses its one port for
everything. Descriptor fetches are single-beat reads (``len`` 0, ``size`` 6) of
the 64-byte descriptor, and status write-backs are single-beat writes of the
descriptor's 64-byte line with only bytes 56 to 63 enabled in ``wstrb``. Both
use the port selected by their address bits [11:10]. ``lock``, ``cache``,
``prot`` and ``qos`` are driven to zero.

The block never has two reads with the same ID outstanding on one port. Read
responses may therefore come back in any order and beats of different bursts
may interleave. Write data is sent in AW order. At most 32 read bursts and 32
write bursts are outstanding per port.

Ordering rules the block keeps:

* A job ends only after the B response of its last write has arrived. Any
  job dispatched later, of any context, observes its results.
* A read of a block is never issued while a write of the block by the block
  itself is still waiting for its B response. The read waits for the B.
* Data prefetched before a write of the same block is never delivered after
  that write was issued.
* Descriptor fetches and status write-backs never use prefetched data.

Prefetch reads are hints, and their number is not specified. The block may
skip a prefetch, or drop the demand miss that would have started one when the
prefetcher's queue for that port is full. This changes only how far the block
reads ahead, never the data a job reads or its outcome.

A prefetch stays inside the operand whose demand miss started it. For the
opcodes other than KEYSWITCH an operand is the LIMBS limbs of a source (ADDR0,
and ADDR1 of ADD, SUB, MUL and MAC), the T limbs of a constant table, and a
destination only where the job reads it (the MAC accumulator, and the m limbs
of a sliced BCONV). For KEYSWITCH the operand is the whole range of the
KEYSWITCH operand ranges table. For a key this includes limbs l to Q - 1 of
every key polynomial and the polynomials of digits at and above ceil(l/α),
which the job itself never reads. The block may therefore issue reads of those
blocks. An error response to a prefetch read faults no job unless a demand
read of the same job later claims that block, which for those key limbs never
happens.

The memory system must respond to every request with the OKAY, SLVERR or
DECERR code. EXOKAY is not expected. The block does not interpret read data of
an erroneous beat.

Memory formats
--------------

A coefficient is a residue in [0, q), 36 bits wide. A limb of N coefficients
is stored packed and little-endian, so coefficient k occupies bits 36k to
36k + 35 of the limb's byte string, counting bit 0 as the least significant
bit of the byte at the limb's address. A limb therefore takes 4.5N bytes, a
whole number of 1 KiB blocks for every supported N (18 blocks at N = 2^12).

A polynomial of l limbs is l consecutive limbs. Limb i starts at the
polynomial's address plus 4.5N·i bytes and uses modulus q_i of the slot.

Limbs in the coefficient domain are in natural order. Limbs in the evaluation
domain are in bit-reversed order, so slot j holds the value of the polynomial
at ψ^(2·brv(j)+1), where brv is the bit reversal of log2 N bits and ψ is the
slot's primitive 2N-th root of unity modulo q_i. For example, at N = 2^12 slot
1 holds a(ψ^(2·2048+1)) = a(ψ^4097).

Every operand address in a descriptor is 1 KiB aligned and below 2^48.

Descriptor ring
---------------

Each context has a ring of 2^k descriptors (k = 1 to 12) at a 64-byte aligned
base address. Entry e of the ring is at ``base + 64·e``. Software produces
descriptors and writes the TAIL register, and the block consumes them and
advances HEAD. Both are free-running 16-bit indices, and the entry of index i
is ``i mod 2^k``. The descriptors from HEAD up to but not including TAIL are
pending. Software must not change a pending descriptor.

The block fetches pending descriptors of each context in order, at most two
ahead of the one it runs and one fetch at a time per context, and runs one
job of a context at a time. Jobs of different contexts run concurrently, up to
the number of job slots. While ENABLE is clear, the context fetches and
dispatches nothing, except that a descriptor fetch picked before ENABLE
cleared may still be issued.

A TAIL write that makes (TAIL - HEAD) mod 2^16 larger than 2^k faults the
context with cause DOORBELL, and the block keeps the previous TAIL. The write
completes without PSLVERR.

Descriptor layout
~~~~~~~~~~~~~~~~~

The descriptor is eight little-endian 64-bit words.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - OPCODE
   * - 0
     - 15:8
     - LIMBS, the limb count l of the operands
   * - 0
     - 23:16
     - ALPHA, the digit size of the key (KEYSWITCH), or the output limb
       count m (BCONV)
   * - 0
     - 31:24
     - FLAGS. Bit 0 (EVAL) selects the evaluation domain for
       AUTOMORPHISM, RESCALE and MODSWITCH. Other bits are reserved and must
       be zero.
   * - 0
     - 63:32
     - GALOIS, the Galois element g (AUTOMORPHISM). For BCONV, bits 7:0
       give the first source limb s and bits 15:8 the first destination
       limb d, and bits 31:16 are zero.
   * - 1
     - 63:0
     - ADDR0
   * - 2
     - 63:0
     - ADDR1
   * - 3
     - 63:0
     - ADDR2
   * - 4
     - 63:0
     - ADDR3
   * - 5
     - 63:0
     - ADDR4
   * - 6
     - 63:0
     - ADDR5
   * - 7
     - 63:0
     - STATUS, written by the block when the job ends

Software writes STATUS as zero. The block writes it once per consumed
descriptor.

.. list-table:: Status word
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - 7:0
     - CODE: 1 done, 2 fault, 3 killed
   * - 15:8
     - CAUSE, the fault cause, zero when done
   * - 31:16
     - EPOCH of the parameter slot the job ran under
   * - 63:32
     - Zero

.. list-table:: Fault causes
   :header-rows: 1
   :widths: 10 20 70

   * - Cause
     - Name
     - Meaning
   * - 0x01
     - OPCODE
     - Opcode unknown or not supported by this build
   * - 0x02
     - FIELD
     - LIMBS, ALPHA, FLAGS or GALOIS out of range for the opcode and slot,
       or a conversion factor of the constant table at or above its modulus
   * - 0x03
     - ALIGN
     - An address the opcode uses is not 1 KiB aligned or not below 2^48
   * - 0x04
     - SLOT
     - The bound parameter slot has never been committed
   * - 0x05
     - CAPACITY
     - The job's scratchpad working set exceeds the scratchpad
   * - 0x06
     - READ
     - SLVERR or DECERR on a data read
   * - 0x07
     - WRITE
     - SLVERR or DECERR on a data write
   * - 0x08
     - ECC
     - Uncorrectable scratchpad word read by the job
   * - 0x09
     - BOUNDS
     - Scratchpad access outside the job's partition
   * - 0x0A
     - FETCH
     - SLVERR or DECERR on a descriptor fetch (context fault)
   * - 0x0B
     - STATUS
     - SLVERR or DECERR on a status write-back (context fault)
   * - 0x0C
     - KILL
     - The context was killed while the job ran
   * - 0x0D
     - DOORBELL
     - TAIL write past the ring size (context fault)

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Operands
   * - 0x01
     - NTT
     - ADDR0 source, ADDR2 destination
   * - 0x02
     - INTT
     - ADDR0 source, ADDR2 destination
   * - 0x03
     - ADD
     - ADDR0, ADDR1 sources, ADDR2 destination
   * - 0x04
     - SUB
     - ADDR0, ADDR1 sources, ADDR2 destination
   * - 0x05
     - MUL
     - ADDR0, ADDR1 sources, ADDR2 destination
   * - 0x06
     - MAC
     - ADDR0, ADDR1 sources, ADDR2 accumulator and destination
   * - 0x07
     - AUTOMORPHISM
     - ADDR0 source, ADDR2 destination, GALOIS, FLAGS bit 0
   * - 0x08
     - RESCALE
     - ADDR0 source, ADDR1 constant table, ADDR2 destination
   * - 0x09
     - MODSWITCH
     - ADDR0 source, ADDR1 constant table, ADDR2 destination
   * - 0x0A
     - BCONV
     - ADDR0 source, ADDR1 constant table, ADDR2 destination
   * - 0x0B
     - KEYSWITCH
     - ADDR0 source, ADDR1 constant table, ADDR2 and ADDR3 destinations,
       ADDR4 key, ADDR5 workspace

Addresses an opcode does not use are ignored and may hold any value.

Job checks
~~~~~~~~~~

A job is checked when it is dispatched. A job that fails a check ends with a
fault before any of its data is read. The checks take precedence in the
order OPCODE, SLOT, FIELD, ALIGN, CAPACITY and, for KEYSWITCH and BCONV, the
overlap of their operands (cause FIELD, sections KEYSWITCH and BCONV). Q and
P below are the slot's Q and P limb counts.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Opcode
     - FIELD passes when
     - Addresses checked for ALIGN
   * - NTT, INTT
     - 1 ≤ LIMBS ≤ Q + P, FLAGS, ALPHA and GALOIS zero
     - ADDR0, ADDR2
   * - ADD, SUB, MUL, MAC
     - 1 ≤ LIMBS ≤ Q + P, FLAGS, ALPHA and GALOIS zero
     - ADDR0, ADDR1, ADDR2
   * - AUTOMORPHISM
     - 1 ≤ LIMBS ≤ Q + P, g odd and g < 2N, FLAGS at most 1, ALPHA zero
     - ADDR0, ADDR2
   * - RESCALE, MODSWITCH
     - 2 ≤ LIMBS ≤ Q, FLAGS at most 1, ALPHA and GALOIS zero
     - ADDR0, ADDR1, ADDR2
   * - BCONV
     - 1 ≤ LIMBS ≤ 48, ALPHA ≥ 1, s + LIMBS ≤ Q + P, d + ALPHA ≤ Q + P,
       the ranges [s, s + LIMBS) and [d, d + ALPHA) disjoint, FLAGS and
       GALOIS bits 31:16 zero
     - ADDR0, ADDR1, ADDR2
   * - KEYSWITCH
     - 1 ≤ LIMBS ≤ Q, 1 ≤ ALPHA ≤ P, ceil(Q/ALPHA) ≤ 4, FLAGS and GALOIS
       zero
     - ADDR0 to ADDR5

Only BCONV has a working set that grows with its limb count. With at most 16
source limbs it holds the source, two groups of four output limbs and its
constant table, (LIMBS + 8 + T)·N/W scratchpad rows, where T =
ceil(64(ALPHA + 1)/N) is the table's length in limbs and W is the row width
(256 coefficients in the full build, 64 in the small one). A larger BCONV
runs in slices of 16 source limbs (see BCONV) and holds one slice, the output
limbs and two partial sums, (26 + T)·N/W rows. A job whose working set exceeds
the 7296 rows of the scratchpad faults with cause CAPACITY. No shape reaches
that. At the largest ring degree of each build a sliced BCONV takes 6912 rows,
and every other opcode fits at every ring degree and limb count.

Job semantics
-------------

A job runs with the active copy of the parameter slot that its context was
bound to when the job was dispatched, and reports that slot's epoch in its
status word. Limb i of every operand uses q_i and the other constants of limb
i of that slot. The limbs of a slot are numbered with the Q limbs first
(0 to Q-1) and the P limbs after them.

NTT
~~~

For each limb i < LIMBS, the source limb a in natural order is transformed
into the destination limb A in bit-reversed order, with

   A[j] = Σ_{k=0}^{N-1} a[k] · ψ_i^(k·(2·brv(j)+1)) mod q_i,

where ψ_i is the slot's PSI of limb i. The destination may equal the source,
in which case the job transforms in place. Partly overlapping source and
destination give undefined destination contents.

INTT
~~~~

INTT is the exact inverse of NTT and does not depend on the slot's N_INV.
For each limb i < LIMBS, the source limb A in bit-reversed order is turned
into the limb a in natural order such that NTT of a gives A. The slot's
PSI_INV of limb i must be ψ_i^-1 mod q_i. The same rule on overlap applies.

Element-wise operations
~~~~~~~~~~~~~~~~~~~~~~~

ADD, SUB, MUL and MAC work limb by limb and coefficient by coefficient on l =
LIMBS limbs. With a, b and c the limbs i of ADDR0, ADDR1 and ADDR2 and q = q_i,
each coefficient k of the destination limb i at ADDR2 is:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Opcode
     - Result
   * - ADD
     - (a[k] + b[k]) mod q
   * - SUB
     - (a[k] - b[k]) mod q
   * - MUL
     - a[k]·b[k] mod q
   * - MAC
     - (a[k]·b[k] + c[k]) mod q, written over c

The operation is the same in both domains, so MUL is the ring product when
both operands are in the evaluation domain. Every input coefficient must be
below q. A source may equal the destination, and the two sources may be the
same polynomial. Partly overlapping operands give undefined destination
contents.

AUTOMORPHISM
~~~~~~~~~~~~

AUTOMORPHISM applies the ring automorphism a(X) to a(X^g) to every limb i <
LIMBS of ADDR0 and writes the result to ADDR2. The Galois element g is odd and
below 2N. Rotations use g = 5^k mod 2N, conjugation uses g = 2N - 1, and g = 1
copies the polynomial.

In the coefficient domain (EVAL clear), coefficient k of the source moves to
position e = g·k mod 2N of the destination when e < N, and to position e - N
with its sign changed, (q_i - a[k]) mod q_i, when e ≥ N.

In the evaluation domain (EVAL set), the automorphism is a permutation of the
slots. Destination slot j takes source slot brv(u), where u = g·brv(j) + (g -
1)/2 mod N and brv reverses log2 N bits. For example, at N = 2^12 with g = 5,
destination slot 0 takes source slot brv(2) = 1024.

The destination must not overlap the source.

Constant tables
~~~~~~~~~~~~~~~

RESCALE, MODSWITCH and BCONV read per-limb constants that software computes
from the parameter set and places at ADDR1. A constant table is a list of
36-bit values stored like a polynomial, so value v occupies bits 36v to
36v + 35 of the table's byte string, each value below the modulus it is used with.
The table is padded with zero values to a whole number T of limbs of N values,
so it takes 4.5N·T bytes. Values are grouped in records of 64, and value i of
record r is value 64r + i of the table.

RESCALE and MODSWITCH
~~~~~~~~~~~~~~~~~~~~~

Both drop the last limb of an l-limb polynomial (l = LIMBS) and write l - 1
limbs to ADDR2. Let q_0 to q_(l-1) be the slot's moduli, r = q_(l-1) the
dropped modulus, h = (r - 1)/2 and t the plaintext modulus of the BGV scheme
that software uses with the slot. The table at ADDR1 has T = 1 limb:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Value
     - RESCALE
     - MODSWITCH
   * - record 0, value i < l - 1
     - r^-1 mod q_i
     - r^-1 mod q_i
   * - record 1, value i < l - 1
     - h mod q_i
     - h mod q_i
   * - record 1, value l - 1
     - h
     - h
   * - record 2, value i < l - 1
     - zero
     - t mod q_i
   * - record 2, value l - 1
     - zero
     - t^-1 mod r

Other values of the table are ignored. In the coefficient domain, with x the
last limb's coefficient k and a_i coefficient k of limb i, the block forms a
centred remainder w of the last limb and subtracts it:

* RESCALE: w = ((x + h) mod r) - h, so that x - w is a multiple of r and w is
  in [-h, h].
* MODSWITCH: w = t·(((x·t^-1 + h) mod r) - h), so that w ≡ x mod r and w ≡ 0
  mod t.

Limb i of the destination is ((a_i - w) mod q_i)·r^-1 mod q_i. For RESCALE the
result is round(a/r) of the CRT value a of the source, and for MODSWITCH it is
(a - w)/r, which stays congruent to a·r^-1 mod t. In the evaluation domain
(EVAL set), the source and destination are in the evaluation domain. The block
takes the last limb back to the coefficient domain with INTT under r, forms
(x + h) mod r or (x·t^-1 + h) mod r there, reduces it modulo each q_i and
subtracts h mod q_i coefficient by coefficient, which gives w mod q_i for
RESCALE and w/t mod q_i for MODSWITCH. It transforms that limb with NTT under
q_i and then subtracts it (times t mod q_i for MODSWITCH) from the source limb
slot by slot. The correction h must be removed before the NTT, because
subtracting h from every coefficient is not the same as subtracting h from
every slot. The result is exactly the evaluation-domain form of the
coefficient-domain result.

A destination may equal the source. Partly overlapping operands give
undefined destination contents.

BCONV
~~~~~

BCONV is the fast base conversion of a polynomial in the coefficient domain.
The source at ADDR0 holds l = LIMBS limbs under the slot's moduli q_s to
q_(s+l-1), and the destination at ADDR2 receives m = ALPHA limbs under the
slot's moduli p_0 = q_d to p_(m-1) = q_(d+m-1), where s and d are given in
GALOIS. With Q' the product of the source moduli and q̂_i = Q'/q_(s+i), limb j
of the destination is

   y_i[k] = x_i[k]·(q̂_i^-1 mod q_(s+i)) mod q_(s+i),

   z_j[k] = (Σ_{i<l} y_i[k]·(q̂_i mod p_j)) mod p_j,

so that z_j[k] = x[k] + u·Q' mod p_j for the CRT value x[k] of the source and
some integer u in [0, l). The table at ADDR1 has T = ceil(64(m + 1)/N) limbs.
Record 0 holds q̂_i^-1 mod q_(s+i) at value i, and record 1 + j holds q̂_i mod
p_j at value i, for i < l and j < m. Other values of the table are ignored.

A BCONV of more than 16 source limbs runs in slices of 16 source limbs, the
last one shorter. For example, l = 40 runs as limbs 0-15, 16-31 and 32-39.
The first slice writes its partial sums Σ y_i·(q̂_i mod p_j) mod p_j over its
own limbs to the destination, and each later slice reads the destination limb
back, adds its own partial sum modulo p_j and writes it again. The
destination therefore needs no initial contents, and a read error on it
faults a sliced job with cause READ like one on the source. Every y_i uses
q̂_i of the whole source, and the sum has no rounding or correction term, so
the result is exactly the one-pass result above, with the same u.

The destination must not overlap the source or the table, because a later
slice reads source limbs after the first partial sums are written. A job
whose destination range (m limbs at ADDR2) meets the source range (l limbs at
ADDR0) or the table range (T limbs at ADDR1) fails with cause FIELD after the
CAPACITY check.

A conversion factor q̂_i mod p_j at or above p_j ends the job with cause
FIELD and FAULT_ADDR zero. The factors of a group of up to four output limbs
are checked as they are read, before any product of the group is formed, so
output limbs of earlier groups may already be stored, and the destination
contents are undefined. Record 0 is not checked, and a value there at or above
its modulus gives undefined destination contents with no fault.

KEYSWITCH
~~~~~~~~~

The source at ADDR0 is one polynomial of LIMBS = l limbs in the evaluation
domain. The key was generated for the slot's full Q limb count with digits of
ALPHA = α limbs, so it has dnum = ceil(Q/α) digits, which must be between 1 and
4, and α must not exceed the slot's P limb count K. The job cuts the source
into ceil(l/α) digits of α limbs, the last one possibly shorter. Digit j always
covers source limbs jα to min((j+1)α, l) - 1, whatever l is, so the digits of a
rescaled ciphertext still line up with the key's digits. For example, with
Q = 48, α = 16 and l = 40, the digits are limbs 0-15, 16-31 and 32-39.

The key at ADDR4 holds, for each digit j and each component c (0 for b, 1 for
a), one polynomial of Q + K limbs in the evaluation domain. Polynomial (j, c)
starts at ADDR4 + (2j + c)·(Q + K)·4.5N, and its limb m uses slot limb m.
Key limbs are addressed by the slot's Q, never by l.

The job works on l + K extended limbs. Extended limb m < l is ciphertext limb
m under q_m, and extended limb l + k is special limb k under p_k, slot limb
Q + k, whose key limb is limb Q + k of each key polynomial. P is the product
of the K special moduli. With D_j the product of the moduli of digit j and
D̂_t = D_j/q_t for a limb t of the digit, the result is defined as follows.

1. ModUp of digit j. Each limb t of the digit is taken to the coefficient
   domain with INTT under q_t. The BCONV formula with source moduli the
   digit's and factors D̂_t^-1 mod q_t and D̂_t mod p converts them to every
   extended limb outside the digit, that is to the ciphertext limbs below l
   of the other digits and to the K special limbs, and each converted limb is
   taken back to the evaluation domain with NTT. The digit's own limbs are
   the source limbs themselves. The multiple u·D_j that the conversion may
   leave is not corrected.
2. Inner product. For each component c, accumulator c is the sum over the
   digits j of the extended limbs of digit j times limb m of key polynomial
   (j, c), slot by slot modulo the limb's modulus.
3. ModDown of accumulator c. Its K special limbs are taken to the coefficient
   domain, converted with the BCONV formula (source moduli p_k, factors
   (P/p_k)^-1 mod p_k and P/p_k mod q_i) to the l ciphertext limbs, and
   taken to the evaluation domain. With conv that result and acc the
   accumulator's limb i, limb i of the destination is
   ((acc - conv) mod q_i)·(P^-1 mod q_i) mod q_i. No rounding term is added,
   and the multiple u·P of the conversion is not corrected.

Destination c is written at ADDR2 for c = 0 and ADDR3 for c = 1, l limbs
each. Every step is exact modular arithmetic, so the result does not depend on
the order of the sums.

ADDR5 is a workspace of 2(l + K) limbs that belongs to the job. Accumulator c
may be kept in limbs c(l + K) to c(l + K) + l + K - 1, with its ciphertext
limbs first. The job never reads a workspace limb before it has written it,
so the workspace needs no initial contents, and its contents after the job
are undefined.

The job reads the source in its digits and again in the ModDown of each
accumulator. A ModDown writes destination limb i only after it has read source
limb i, and the job runs the ModDown of destination 0 first unless ADDR2
equals ADDR0, in which case it runs that of destination 1 first. ADDR2 or
ADDR3 may therefore equal ADDR0. A destination that partly overlaps the source
gives undefined destination contents.

The table at ADDR1 has T = ceil(64·R/N) limbs with R = ceil(l/α)·(1 + l + K) +
4 + l records. Values not listed are ignored.

.. list-table:: KEYSWITCH constant table, b = j(1 + l + K) for digit j and d = ceil(l/α)·(1 + l + K)
   :header-rows: 1
   :widths: 30 70

   * - Record, value
     - Content
   * - b, value t - jα
     - D̂_t^-1 mod q_t for limb t of digit j
   * - b + 1 + m, value t - jα
     - D̂_t mod the modulus of extended limb m, for every m outside digit j
   * - d, value k
     - (P/p_k)^-1 mod p_k
   * - d + 1, value i
     - P^-1 mod q_i
   * - d + 2
     - zero
   * - d + 3, value i
     - q_i - 1
   * - d + 4 + i, value k
     - (q_i - (P/p_k) mod q_i) mod q_i, the negated factor

The conversion factors are the values of records b + 1 + m (below the modulus
of extended limb m) and d + 4 + i (below q_i). One at or above its modulus
ends the job with cause FIELD and FAULT_ADDR zero, as for BCONV, when the
conversion that uses it reaches it. Earlier phases may already have stored
workspace limbs, and the destinations and workspace are then undefined. The
other records are not checked, and a value there at or above its modulus gives
undefined destinations with no fault.

The job fits the scratchpad at every shape. When the limbs of a digit or the
K special limbs do not fit, it converts them in slices of consecutive limbs
and adds the partial conversions, which gives the same result, and it never
writes a converted or inverse-transformed limb to memory.

KEYSWITCH fails FIELD when LIMBS is 0 or above Q, when ALPHA is 0 or above K,
when ceil(Q/ALPHA) is above 4, or when FLAGS or GALOIS is not zero, and ALIGN
for any of ADDR0 to ADDR5. It never fails CAPACITY. Its scratchpad partition
is T + F + 9 limbs of N/W rows, with F = min(K, C - T - 9) and C =
floor(7296·W/N), and it waits for that partition like any other job.

A job that fails any of these checks, or the overlap check below, reads and
writes no operand. Its only transfer is its status write, so its workspace
keeps its contents.

A job that passes these checks is then checked for overlapping operands,
before any of its data is read. With LB = 4.5N bytes per limb, the operands
occupy these byte ranges.

.. list-table:: KEYSWITCH operand ranges
   :header-rows: 1
   :widths: 30 30 40

   * - Operand
     - Start
     - Length
   * - Source
     - ADDR0
     - l·LB
   * - Table
     - ADDR1
     - T·LB
   * - Destination 0
     - ADDR2
     - l·LB
   * - Destination 1
     - ADDR3
     - l·LB
   * - Key
     - ADDR4
     - 2·dnum·(Q + K)·LB
   * - Workspace
     - ADDR5
     - 2(l + K)·LB

The job ends with a fault of cause FIELD and fault address zero when the
workspace overlaps the source, the table, the key or a destination, when the
two destinations overlap, or when a destination overlaps the key or the
table. A destination equal to the source passes.

The workspace is read and written like any other operand. An SLVERR or DECERR
on a store to the workspace ends the job with cause WRITE and that block's
address in FAULT_ADDR, as one on a destination does, and one on a read of a
key or workspace limb ends it with cause READ.

Parameter constants
~~~~~~~~~~~~~~~~~~~

For each limb the slot holds the following constants, each written by
software. The block does not check them, and a wrong constant gives wrong
results without a fault.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Field
     - Value
   * - Q
     - The modulus q, an odd prime with 2^17 < q < 2^36 and q ≡ 1 mod 2N
   * - MU
     - The Barrett constant floor(2^(2s) / q), where s is the bit length of q
   * - PSI
     - ψ, a primitive 2N-th root of unity modulo q
   * - PSI_INV
     - ψ^-1 mod q
   * - N_INV
     - N^-1 mod q

Job completion
~~~~~~~~~~~~~~

When a job ends, the block writes the status word, waits for its B
response, increments HEAD, increments COMPLETIONS if the code is done, and
sets the matching bit of IRQ_STATUS. Software may reuse the entry as soon as
HEAD has passed it.

The registers follow the B response after a fixed number of cycles. Figures
below count from the rising edge at which the event is sampled, here the B
handshake, to the edge that samples the first cycle of a read's access phase.
A read placed at the figure or later returns the new value, and one placed
earlier returns the old value. STATUS, TAIL and the fault record are sampled
in one cycle of the read, and FAULT_CAUSE and FAULT_ADDR change together with
STATUS.FAULTED. The same table gives a FETCH fault, counted from the R beat
that carries the error, and the end of a kill, counted from the B handshake of
the killed job's status write.

.. list-table:: Register timing in cycles
   :header-rows: 1
   :widths: 40 20 20 20

   * - Register
     - Status write B
     - FETCH fault
     - End of a kill
   * - STATUS.BUSY
     - 0
     - unchanged
     - 0
   * - STATUS.FAULTED
     - 0 (set by a fault)
     - 1
     - 1 (cleared)
   * - STATUS.KILLING
     - unchanged
     - unchanged
     - 1
   * - STATUS.FAULT_CAUSE, FAULT_ADDR_LO, FAULT_ADDR_HI
     - 0
     - 1
     - 1
   * - HEAD
     - 1
     - unchanged
     - 1 (old value plus one), 2 (zero)
   * - TAIL
     - unchanged
     - unchanged
     - 1
   * - IRQ_STATUS
     - 2
     - 3
     - 3
   * - COMPLETIONS
     - 0
     - unchanged
     - unchanged
   * - CTRL.ENABLE
     - unchanged
     - unchanged
     - 3
   * - ``ctx_irq_o`` (first edge that samples it high)
     - 3
     - 4
     - 4

The block records one context event per cycle, in the order DOORBELL fault,
FETCH fault, job end and end of a kill. Each figure grows by one cycle for
every event of another context recorded ahead of it in the same cycle.

Faults and kill
---------------

A job fault writes a status word with code fault and the cause. The context
then records the cause and the address involved in FAULT_CAUSE and FAULT_ADDR,
sets STATUS.FAULTED and IRQ_STATUS.FAULT, and stops fetching. The faulted
descriptor counts as consumed.

A context fault (causes FETCH, STATUS and DOORBELL) sets the same record but
writes no status word for the failed fetch. For cause STATUS the job's
descriptor still counts as consumed. For cause FETCH it does not. A job
already running when a FETCH or DOORBELL fault hits its context still
finishes and reports its own outcome. Descriptor fetches of all contexts are
answered in request order, so a FETCH fault is recorded only once the
descriptor fetches issued before it have been answered. A DOORBELL fault is
recorded within two cycles of the edge at which the TAIL write completes, so
every read that follows the write returns it, and ``ctx_irq_o`` is first
sampled high three edges after that edge.

Every fault, context faults included, discards the descriptors fetched ahead,
and they are fetched again after CTRL.CLEAR_FAULT. A descriptor fetch already
picked when a fault or kill hits may still be issued, and its answer is
dropped.

FAULT_ADDR holds the offending operand address (its bits 47:0) for ALIGN,
the block address for READ and WRITE, and the descriptor address for FETCH
and STATUS. It is zero for the other causes.

An uncorrectable scratchpad word faults the job whose read found it with
cause ECC, whichever unit made the read and however late in the job, the
reads of its last store included. A job's status is written only after every
scratchpad access made for it has been checked, so a status of done means that
the job read no uncorrectable word. The bad word may still have reached
memory, and the destination contents of a job that faults with ECC are
undefined. Every uncorrectable word, whether or not it faults a job, is counted
in ECC_UNCORRECTABLE and sets GLOBAL_IRQ_STATUS.ECC_UNCORRECTABLE. A read made
for a job slot that has no job in flight is recorded there only, and no
context's FAULT_CAUSE or FAULT_ADDR changes. Corrected words count in
ECC_CORRECTED alone.

A status write-back error takes the place of the job's own outcome in the
registers. The event is a fault with cause STATUS, so COMPLETIONS does not
count the job and IRQ_STATUS.FAULT is set rather than DONE.

Every dispatched job holds its slot until it ends, including a job that
fails its checks. A kill that arrives before the job has ended replaces a
fault, so the status word says killed. A kill that arrives after the job has
ended but before its status write has completed leaves that status word as it
is, and the kill completes after it.

Writing CTRL.KILL aborts the context's job, if any. The job's reads and
writes in flight are completed and their data discarded, no new request of
the job is issued, and its status word is written with code killed and cause
KILL. The B response of that status write ends the kill whatever its code. An
error there records no fault and sets no FAULT bit. HEAD and TAIL are then
reset to zero, the fault record is cleared, ENABLE is cleared, STATUS.KILLING
falls and IRQ_STATUS.KILLED is set, and the other IRQ_STATUS bits are left as
they are. A kill of an idle context does the same without writing a status
word, once any descriptor fetch of the context in flight has been answered. A
TAIL write to a context that is being killed is ignored and answered with
PSLVERR.

The job raises its last new request at most 4 cycles after the edge at
which the CTRL.KILL write completes. A read whose ARVALID is already high then
stays valid until ARREADY, as AXI requires, and every other read of the job
that waits for the port is withdrawn without an AR. A kill of an idle
context with no fetch in flight, and no event of another context recorded
ahead of it, ends one cycle after that edge, so every read that
follows the write returns the killed state. ``ctx_irq_o`` is then first
sampled high three edges after that edge.

Other contexts are not affected by a fault or a kill.

Stop time
~~~~~~~~~

A fault or kill stops the job's sequencer from issuing, but the units do not
flush. Every task the job has already handed to a unit, or left in its
sequencer's task register, runs to its end, and tasks of other jobs queued
ahead of it in the same unit run first. The job's status is written after the
last of them and after the memory has answered its bursts in flight. The stop
time, from the APB write of CTRL.KILL (or the fault) to the AW of the status
write, is at most

   T_stop = 64 + max_U (C_U + S)·L_U + L_m + 512

cycles, where U runs over the units the opcode uses, S is the number of job
slots (4 full, 2 small), L_m is the memory's longest response time to a read
or write burst and 512 cycles cover 32 bursts of 16 beats on one port. C_U is
the number of tasks (for agt_bconv, groups of up to four output limbs) that a
unit holds, and L_U its longest task among the jobs in flight.

.. list-table:: Unit task queues and lengths, with W the row width and P the transform passes (2, or 3 in the small build above N = 2^12)
   :header-rows: 1
   :widths: 16 30 20 34

   * - Unit
     - Used by
     - C_U
     - L_U in cycles
   * - agt_ntt
     - NTT, INTT, RESCALE, MODSWITCH, KEYSWITCH
     - 4 limbs
     - N·log2(N)/W + 64P per limb
   * - agt_alu
     - element-wise, RESCALE, MODSWITCH, BCONV, KEYSWITCH
     - 4 tasks
     - 8N/W + 64 per limb pass
   * - agt_perm_auto
     - AUTOMORPHISM
     - 2 limbs
     - P·N/W + 64 per limb
   * - agt_bconv
     - BCONV, KEYSWITCH
     - 3 groups
     - (4l + 16)·N/W + 64 per group of l inputs

A KEYSWITCH streaming pass whose stream is closed by a kill receives its
remaining vectors as errors at full rate, so it ends within N/L + 40 cycles
for L ALU lanes (2088 cycles at N = 2^16 in the full build) and is covered by
the agt_alu row.

When every job in flight uses the same N, and conversion groups have the
largest input count allowed at that N (LIMBS up to the CAPACITY limit for
BCONV, max(α, K) for KEYSWITCH, at most 18 where it converts in slices), the
bound without L_m + 512 is:

.. list-table:: Stop bound in cycles before the memory term, full build
   :header-rows: 1
   :widths: 22 15 15 15 15 18

   * - Opcode
     - 2^12
     - 2^13
     - 2^14
     - 2^15
     - 2^16
   * - NTT, INTT, RESCALE, MODSWITCH
     - 2624
     - 4416
     - 8256
     - 16448
     - 33856
   * - ADD, SUB, MUL, MAC
     - 1600
     - 2624
     - 4672
     - 8768
     - 16960
   * - AUTOMORPHISM
     - 640
     - 832
     - 1216
     - 1984
     - 3520
   * - BCONV
     - 23808
     - 47104
     - 93696
     - 186880
     - 165376
   * - KEYSWITCH
     - 23808
     - 47104
     - 93696
     - 186880
     - 158208

.. list-table:: Stop bound in cycles before the memory term, small build
   :header-rows: 1
   :widths: 34 22 22 22

   * - Opcode
     - 2^12
     - 2^13
     - 2^14
   * - NTT, INTT, RESCALE, MODSWITCH
     - 5440
     - 11200
     - 22720
   * - ADD, SUB, MUL, MAC
     - 3520
     - 6592
     - 12736
   * - AUTOMORPHISM
     - 832
     - 1856
     - 3392
   * - BCONV
     - 66944
     - 133504
     - 118144
   * - KEYSWITCH
     - 36224
     - 72064
     - 113024

With jobs of several ring degrees in flight, L_U is taken at the largest N
among them. The conversion groups dominate. A BCONV of 48 source limbs at
N = 2^15 in the full build holds agt_bconv for about 27,000 cycles per group,
so a kill of a job queued behind it waits that long for each group ahead.

Parameter slots
---------------

A parameter slot holds N, the Q and P limb counts, the plaintext modulus t
and the per-limb constants. It has an active copy, which jobs use, and a
shadow copy, which software writes. A slot is invalid until its first commit.

Software writes the whole parameter set into the shadow copy and writes
COMMIT. The slot is then pending. While it is pending, no job of a context
bound to it is dispatched, jobs already dispatched finish on the active
copy, and every write to the slot's shadow registers is refused with PSLVERR
and has no effect. When the last job holding the slot ends, the two copies
swap, EPOCH increments, the slot becomes valid and the pending bit clears.
This takes at most N/32 + 200 cycles after the last holding job ends, where N
is the smaller ring degree of the old and the new set. For a slot's first
commit N is the new set's, and with no holding job the time runs from the
COMMIT write. COMMIT_DONE and GLOBAL_IRQ_STATUS.COMMIT are then set.

A job ends after the B response of its last data write and before its status
write is issued (see Job completion), so the commit does not wait for the
status write or its response. The holding job's status word still carries
the old epoch, and jobs of the slot dispatched after the commit, even while
that status write is outstanding, run under the new one.

After the swap, the shadow copy holds the previous active set. A later commit
therefore needs a complete new set to be written first. A COMMIT write to a
pending slot is ignored and completes without PSLVERR.

A context's binding may be changed at any time. The change applies from the
context's next dispatch. A job in flight keeps the slot it was dispatched
under.

Concurrency
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - A write that clears GLOBAL_IRQ_STATUS, COMMIT_DONE, ECC_CORRECTED or
       ECC_UNCORRECTABLE, and an event that sets or counts in the same
       register, in one cycle
     - The event is kept. Its bit stays set, and a count restarts at the
       number of words of that event. A write to a global
       register meets the events sampled at the rising edge that raises
       PREADY, one edge before the access completes.
   * - Kill in the cycle a commit of the context's slot completes
     - Both take effect. The killed job, if any, had already released the
       slot, so the commit is not delayed by it.
   * - Kill while a commit of the slot is pending
     - The killed job releases the slot when it ends, before its status
       write, which may let the commit complete.
   * - TAIL write and the block's fetch of the same context
     - Order is free. A fetch sees either the old or the new TAIL.
   * - Two contexts bound to one slot, commit pending
     - Both wait for the commit. Neither is dispatched until it completes.
   * - A context waiting for a pending commit, and contexts bound to other
       slots
     - The other contexts are dispatched as if the waiting context had no
       job. Only contexts bound to the pending slot wait.
   * - A job whose scratchpad partition does not fit yet, and jobs of other
       contexts
     - The first such job becomes the waiting job. For 1024 cycles from its
       first refusal, a job of any other context is dispatched if its own
       partition fits. After that, another context's job is dispatched only
       if its partition ends at or below the waiting job's reserved start, and
       only while a second job slot is free. Partitions are whole multiples
       of 16 rows, and the reserved start is 7296 rows minus the waiting
       job's partition, rounded down to a multiple of 64 rows. The waiting
       job is dispatched when it fits and its context's turn comes in the
       round robin, so it waits at most 1024 cycles plus the time for the
       partitions above its reserved start to end. It stops being the
       waiting job when it is dispatched or its context is killed, faulted or
       disabled.
   * - An NTT or INTT job and the last free job slot, while every other job
       slot runs an NTT or INTT
     - The job waits while the round robin goes once over the other ready
       contexts, and any job of another opcode, or one that fails its checks,
       is dispatched first. Transforms leave the AXI ports idle, so this keeps
       them busy. Other transforms picked meanwhile wait too, and if no other
       job is dispatched, the first transform that waited takes the slot when
       its context's turn comes again.
   * - BIND write while the context's job is in flight
     - The job keeps its slot. The next dispatch uses the new binding.
   * - An event that sets an IRQ_STATUS bit and a write of one that clears it
     - The bit stays set.
   * - A fault and CTRL.CLEAR_FAULT in one cycle
     - The fault is recorded and the context stays faulted. The fault's
       cycle ends at the edge two before the first edge that samples
       ``ctx_irq_o`` high, which is one edge after the B handshake of a
       faulted job's status write and two after the R beat that fails a
       descriptor fetch. A CTRL write whose PREADY is sampled at that edge
       or earlier leaves the context faulted, and one sampled later clears
       FAULTED, FAULT_CAUSE and FAULT_ADDR.
   * - The end of a kill and a CTRL write setting ENABLE in one cycle
     - ENABLE is cleared.
   * - A TAIL or RING_BASE write near the end of a kill
     - A TAIL write is refused until STATUS.KILLING falls. A RING_BASE write
       is refused while ENABLE or BUSY is set, as at any other time, and
       ENABLE clears after KILLING falls (see Register timing in cycles).
       The register then agrees with the answer. It holds the written value
       if the write was accepted, and otherwise zero for TAIL and the old
       value for RING_BASE.
   * - Several slots become ready to commit together
     - They commit one per cycle in round-robin order.
   * - Two jobs write the same block
     - Order is that of their completion. Software must not rely on it.
   * - A job reads a block another running job writes
     - Undefined data. Software must order such jobs through completions.

Reset
-----

While ``rst_ni`` is low and until its release has passed the two-stage
synchronizer, the APB port holds ``pready`` low and no AXI channel asserts
valid. An APB transfer started in that window completes once the block is out
of reset. Every control register returns to the value given in the register
tables. Scratchpad contents are not reset and are never read before they are
written.

The AXI interconnect and memory are reset together with the block, as AXI
requires. No response to a request issued before a reset may arrive after it.

Interrupts
----------

``ctx_irq_o[c]`` is high while any bit of context c's IRQ_STATUS is set
together with the same bit of its IRQ_ENABLE. ``global_irq_o`` is high while
any bit of GLOBAL_IRQ_STATUS is set together with the same bit of
GLOBAL_IRQ_ENABLE. Status bits are cleared by writing one.

Registers
---------

All registers are 32 bits wide at word-aligned addresses. A write to an
unmapped address, to a read-only register, or refused as stated below,
completes with PSLVERR and has no effect. A read of an unmapped address
completes with PSLVERR and returns zero. An address that is not word aligned
counts as unmapped. ``pstrb`` must be all ones on a write, and a write with
any other strobe is refused with PSLVERR. ``pstrb`` is ignored on reads and
``pprot`` is ignored. Reserved bits are ignored on write and read as zero, and
range checks look at the field bits only. Every access takes at least two wait
states.

Limb constants are not reset and read as undefined until written. They are
stored at their field width (36 bits, MU 38 bits), and higher written bits
are dropped. PLAIN_T_LO and PLAIN_T_HI behave as two independent halves.

.. list-table:: Address map
   :header-rows: 1

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - Global registers
   * - 0x1000 + 0x40·c
     - Context c registers (c below the context count)
   * - 0x4000 + 0x40·s
     - Parameter slot s registers (s below 16)

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 10 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x41475446
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Register map version
   * - 0x008
     - BUILD0
     - RO
     - build
     - [7:0] contexts, [15:8] job slots, [23:16] AXI ports, [31:24] log2 of
       the largest N
   * - 0x00C
     - BUILD1
     - RO
     - build
     - [15:0] butterflies, [23:16] Q limbs, [31:24] P limbs
   * - 0x010
     - PF_MODE
     - RW
     - 2
     - [1:0] prefetch mode: 0 off, 1 degree one, 2 adaptive. Value 3 is
       refused.
   * - 0x014
     - GLOBAL_IRQ_STATUS
     - W1C
     - 0
     - [0] COMMIT, a slot commit completed. [1] ECC_CORRECTED. [2]
       ECC_UNCORRECTABLE.
   * - 0x018
     - GLOBAL_IRQ_ENABLE
     - RW
     - 0
     - Same bits as GLOBAL_IRQ_STATUS
   * - 0x01C
     - COMMIT_DONE
     - W1C
     - 0
     - [15:0] one bit per slot, set when that slot's commit completes
   * - 0x020
     - ECC_CORRECTED
     - RW
     - 0
     - Count of corrected scratchpad words, saturating. Any write clears it.
   * - 0x024
     - ECC_UNCORRECTABLE
     - RW
     - 0
     - Count of uncorrectable scratchpad words, saturating. Any write clears
       it.

.. list-table:: Context registers, at 0x1000 + 0x40·c
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - RING_BASE_LO
     - RW
     - 0
     - [31:6] ring base address bits 31:6. Bits 5:0 read as zero.
   * - 0x04
     - RING_BASE_HI
     - RW
     - 0
     - [15:0] ring base address bits 47:32
   * - 0x08
     - RING_LOG2
     - RW
     - 1
     - [3:0] k, the ring holds 2^k entries. Values outside 1 to 12 are
       refused.
   * - 0x0C
     - TAIL
     - RW
     - 0
     - [15:0] producer index. A write is the doorbell.
   * - 0x10
     - HEAD
     - RO
     - 0
     - [15:0] consumer index
   * - 0x14
     - BIND
     - RW
     - 0
     - [3:0] parameter slot of the context
   * - 0x18
     - CTRL
     - RW
     - 0
     - [0] ENABLE. [1] KILL, write one to kill, reads zero. [2]
       CLEAR_FAULT, write one to clear FAULTED, FAULT_CAUSE and FAULT_ADDR
       and resume fetching, reads zero. IRQ_STATUS.FAULT stays until its
       W1C.
   * - 0x1C
     - STATUS
     - RO
     - 0
     - [0] BUSY, set from the dispatch of a job of the context until the B
       response of its status write. [1] FAULTED. [2] KILLING. [15:8]
       FAULT_CAUSE.
   * - 0x20
     - FAULT_ADDR_LO
     - RO
     - 0
     - Address bits 31:0 of the last fault, zero where the cause has no
       address
   * - 0x24
     - FAULT_ADDR_HI
     - RO
     - 0
     - [15:0] address bits 47:32 of the last fault
   * - 0x28
     - COMPLETIONS
     - RO
     - 0
     - Count of jobs ended with code done, wrapping at 2^32
   * - 0x2C
     - IRQ_ENABLE
     - RW
     - 0
     - [0] DONE, [1] FAULT, [2] KILLED
   * - 0x30
     - IRQ_STATUS
     - W1C
     - 0
     - [0] DONE, a job ended with code done. [1] FAULT. [2] KILLED.

RING_BASE_LO, RING_BASE_HI and RING_LOG2 writes are refused while ENABLE is
set or a job of the context is in flight.

.. list-table:: Parameter slot registers, at 0x4000 + 0x40·s
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - LOG_N
     - RW
     - 0
     - [4:0] log2 N of the shadow copy, 12 to the build's largest. Other
       values are refused.
   * - 0x04
     - LIMBS
     - RW
     - 0
     - [7:0] Q limb count, [15:8] P limb count of the shadow copy. Each
       must be at most the build's figure and Q at least 1, or the write is
       refused.
   * - 0x08
     - PLAIN_T_LO
     - RW
     - 0
     - Plaintext modulus t bits 31:0, shadow copy
   * - 0x0C
     - PLAIN_T_HI
     - RW
     - 0
     - Plaintext modulus t bits 63:32, shadow copy
   * - 0x10
     - WIN_INDEX
     - RW
     - 0
     - [6:0] limb index, [10:8] field: 0 Q, 1 MU, 2 PSI, 3 PSI_INV, 4 N_INV.
       Selects the shadow constant that WIN_DATA accesses. Not refused
       while pending. A limb index of the build's Q plus P or more, or a
       field above 4, is refused.
   * - 0x14
     - WIN_DATA_LO
     - RW
     - none
     - A write stages bits 31:0. A read returns bits 31:0 of the selected
       shadow constant.
   * - 0x18
     - WIN_DATA_HI
     - RW
     - none
     - A write stores the staged low half and this high half into the
       selected shadow constant. A read returns bits 63:32 of it.
   * - 0x1C
     - COMMIT
     - RW
     - 0
     - Write [0] = 1 to request a commit. Reads [0] PENDING, [1] VALID.
   * - 0x20
     - EPOCH
     - RO
     - 0
     - [15:0] number of commits since reset, wrapping
   * - 0x24
     - REFCOUNT
     - RO
     - 0
     - Number of jobs in flight holding the active copy
   * - 0x28
     - ACTIVE_LOG_N
     - RO
     - 0
     - [4:0] log2 N of the active copy
   * - 0x2C
     - ACTIVE_LIMBS
     - RO
     - 0
     - [7:0] Q and [15:8] P limb counts of the active copy

The shadow registers are LOG_N, LIMBS, PLAIN_T_LO, PLAIN_T_HI, WIN_DATA_LO
and WIN_DATA_HI. Writes to them are refused while the slot's commit is
pending. Reads are never refused.
