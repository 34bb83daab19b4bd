Scratchpad
==========

The scratchpad (``agt_spad``) holds the limb buffers of the jobs in flight. It
has ``BANKS`` banks (64 in the full build, 16 in the small build), each
``bank_depth`` = 7296 words deep. A word holds four 36-bit coefficients (144
bits) plus 9 SECDED check bits, so a bank is one ``agt_ram_1r1w`` of 153-bit
words with one read and one write per cycle.

Every access is a vector of one word in every bank. The request gives one row
address per bank (``addr[b]`` is the address in bank ``b``) and a rotation
``rot``. Data lane ``j`` belongs to bank ``(j + rot) mod BANKS``, in both
directions. Writes are always whole words, so the ECC never needs a
read-modify-write.

Both directions move the whole vector by one barrel rotation
(``agt_spad_rotate``), with one level of two-way multiplexers per bit of
``rot``, six levels in the full build and four in the small build. Level
``k`` moves every word by ``2**k`` banks when bit ``k`` of ``rot`` is set.
We use the rotation rather than a separate selection per lane (one word of
all ``BANKS`` by the lane's own bank index), because that would need about
ten times the multiplexers in the full build.

Ports
-----

Each port carries one vector per cycle. Read and write clients are arbitrated
separately by round-robin arbiters (``agt_rr_arb``), so one read and one write
are granted in every cycle in which they are requested. After every grant the
priority moves to the client after the granted one, so a client that holds its
request is granted within ``RD_CLIENTS`` (``WR_CLIENTS``) grants of its port,
and clients that all request are granted in turn.

Each side has a second copy of its arbiter, with its own priority pointer,
that only drives the request select. The ready outputs come from their own
arbiter and never from the select index, which carries the buffer tree of the
multiplexer (about 20,000 payload bits on the write side of the full build).
An assertion checks that each copy grants the same client as its arbiter in
every cycle.

=====================  =========  ====================================================
Port                   Direction  Meaning
=====================  =========  ====================================================
``rd_req_valid_i[c]``  in         Read request of client ``c``
``rd_req_ready_o[c]``  out        Grant, combinational from the valids
``rd_req_i[c]``        in         ``agt_vrd_req_t``: job, ``addr[BANKS]``, ``rot``
``rd_rsp_valid_o[c]``  out        Response for client ``c``, no backpressure
``rd_rsp_o``           out        ``agt_vrd_rsp_t``: data lanes and ``err``, shared
``wr_req_valid_i[c]``  in         Write request of client ``c``
``wr_req_ready_o[c]``  out        Grant, combinational from the valids
``wr_req_i[c]``        in         ``agt_vwr_req_t``: job, ``addr[BANKS]``, ``rot``, data
``part_i[j]``          in         Partition of job slot ``j``: rows ``base`` to ``limit - 1``
``fault_valid_o``      out        One fault report
``fault_o``            out        ``agt_spad_fault_t``: job and cause
``busy_o[j]``          out        Job slot ``j`` has an access in flight or a fault not yet reported
``ecc_corrected_o``    out        Words of one read vector with a single error, 0 to ``BANKS``
``ecc_uncorrected_o``  out        Words of one read vector with a double error, 0 to ``BANKS``
=====================  =========  ====================================================

A request must hold its payload stable while it is valid and not ready. The
ready outputs are low while reset is asserted and in the first cycle after its
release.

Timing and ordering
-------------------

A read granted in cycle ``t`` returns in cycle ``t + SPAD_RD_LATENCY`` (4) with
``rd_rsp_valid_o`` high for its client only. The pipeline is as follows.

=====  ==============================================================
Cycle  Read pipeline
=====  ==============================================================
t      Arbitration, partition compare per bank, request registered
t+1    Partition check of all banks, bank read
t+2    SECDED decode, registered in the bank
t+3    Rotation into lane order, zeroing of out-of-bounds data
t+4    Response, word counts of the errors per group of eight banks
t+5    ``ecc_corrected_o`` and ``ecc_uncorrected_o``
=====  ==============================================================

A write granted in cycle ``t`` is rotated into bank order and compared with
its partition in cycle ``t`` and encoded and written in cycle ``t + 1``, where
the bank results are combined into the write enable. A read therefore sees every
write granted in an earlier cycle. A read and a write of the same word granted
in the same cycle return the old word.

Errors
------

A single-bit error in a word (data or check bit) is corrected in the response
and counted in ``ecc_corrected_o``. A double-bit error sets ``err`` in the
response, is counted in ``ecc_uncorrected_o`` and raises a fault
``{job, CAUSE_ECC}``. The data of that word is then undefined. The two counts
give the number of words of the vector with each kind of error, so agt_csr
counts words as the Interface specification asks. They are summed in two
steps (eight banks, then the groups) to keep the adder chains short at
400 MHz, so they come one cycle after the response and are zero in every other
cycle.

Every address of an access is checked against the partition of its job slot
(``base <= addr[b] < limit`` and ``addr[b] < bank_depth`` for every bank). An
access that fails in any bank is not performed. A write writes no bank, and a
read returns all-zero data with ``err`` set and raises no ECC event. Both
raise a fault ``{job, CAUSE_BOUNDS}``.

Faults are held as one pending flag per job slot and cause and reported one
per cycle in round-robin order, so faults that arrive together are all
reported and a repeat of a pending fault is merged with it. A bounds fault is
reported at the earliest 3 cycles after the handshake and an ECC fault 5
cycles after it. With all flags pending a report waits at most
``2 * 2**JOB_W - 1`` further cycles.

``busy_o[j]`` is high from the cycle after an access of job slot ``j`` is
granted until its last fault report has left, and it covers the reads in the
three pipeline stages, the write in its write stage, the pending flags and the
fault register. agt_cmd_seq ends a job only while its slot is not busy, so a
fault of the job's last read reaches the job before its status is written, and
no fault of a job can reach the next job of the same slot.

The scratchpad contents are not reset. A reset drops the reads in flight (no
response follows), a write granted in the cycle before reset is asserted, and
the pending faults.

SECDED code
-----------

The code is an extended Hamming code over the 144 data bits. Hamming positions
count from 1, the powers of two are the check positions, and data bit ``i``
takes the ``i``-th position that is not a power of two (3, 5, 6, 7, 9 and so
on up to 152). Check bit ``k`` is the XOR of the data bits whose position has
bit ``k`` set, and the overall parity bit makes the 153 bits even.

=========  ===================
Bits       Content
=========  ===================
143:0      Data
151:144    Check bits 7 to 0
152        Overall parity
=========  ===================

On a read the syndrome is the recomputed check bits XOR the stored ones. Odd
parity with a syndrome of 0 to 152 is a single error at that position (0 is
the parity bit). Even parity with a nonzero syndrome, or odd parity with a
syndrome past 152, is uncorrectable. Errors of three or more bits are not
always detected.

Bank map
--------

Rows are counted from the start of the limb buffer, which is aligned to
``min(R, 64)`` rows, where ``R = N / W`` is the number of rows of a limb. A row
has ``BANKS`` word columns. Word column ``k`` of row ``r`` is placed in bank

.. math::

   \mathrm{bank}(r, k) = (k + \mathrm{skew}(r)) \;\mathrm{mod}\; B, \qquad
   \mathrm{skew}(r) = (r + \lfloor r / B \rfloor + \lfloor r / 4B \rfloor) \;\mathrm{mod}\; B

with ``B = BANKS`` (``agt_pkg::agt_row_skew``). A client reading row ``r`` sets
every ``addr[b]`` to the row's address and ``rot = skew(r)``, so lane ``k`` is
word column ``k``. For a gather the client picks the lane order, and ``rot`` is
the bank of lane 0.

Every access pattern of the NTT touches each bank exactly once. A column pass
writes its results back to the words it read, so the write side of a corner
turn uses the same vectors as its read side and the table covers both.

.. list-table:: Conflict-free access patterns
   :header-rows: 1
   :widths: 30 70

   * - Pattern
     - Why each bank is touched once
   * - Row ``r``, both builds
     - The banks are ``k + skew(r)`` for ``k = 0 .. B-1``, a rotation of all
       banks.
   * - Full, ``R <= 64``: all ``R`` rows, word columns ``j + R t``,
       ``t < 64 / R``
     - For ``r < 64`` the skew is ``r``. The banks are ``j + R t + r`` with
       ``r < R`` and ``t < 64 / R``, and ``R t + r`` takes every value from 0
       to 63 once.
   * - Full, ``R = 128, 256``: rows ``64 a + i``, ``i < 64``, one word column
       ``k``
     - ``skew(64 a + i) = i + a + floor(a / 4) mod 64``, and ``a`` is fixed
       within the vector, so the banks are ``k + c + i`` for a constant ``c``.
   * - Small, every ``R``: rows ``16 a + i``, ``i < 16``, one word column
       ``k``
     - ``skew(16 a + i) = i + a + floor(a / 4) mod 16``, so the banks are
       ``k + c + i``.
   * - Small, ``R = 128``: rows ``r`` and ``r + 64`` (``r < 64``), word
       columns ``j + 2 s``, ``s < 8``
     - ``skew(r + 64) = skew(r) + 69 = skew(r) + 5 mod 16``. Row ``r`` takes the
       8 banks of one parity and row ``r + 64``, shifted by the odd 5, the 8
       banks of the other.
   * - Small, ``R = 256``: rows ``r + 64 t`` (``r < 64``, ``t < 4``), word
       columns ``j + 4 s``, ``s < 4``
     - ``skew(r + 64 t) = skew(r) + 5 t mod 16``. The bank is
       ``j + skew(r) + 4 s + 5 t``. Modulo 4 it is ``j + skew(r) + t``, which
       differs for each ``t``, and within one ``t`` the terms ``4 s`` differ.

The row runs must start at a multiple of ``B`` rows. A run that crosses such a
boundary meets a step of ``floor(r / B)`` and repeats a bank.

``dv/unit/spad/bankmap_check.py`` enumerates every vector of every pattern of
both builds at every ``R``, checks that each touches every bank once, and
checks that each pattern family covers every word of the limb buffer exactly
once.

Verification
------------

The SECDED codec, ``agt_fifo`` and ``agt_rr_arb`` are tested in
``dv/unit/common`` through a small harness. The scratchpad is tested in
``dv/unit/spad`` against a Python model of its words, for both builds, with
Verilator's random initial state and assertions on. The bench checks every
response in the exact cycle, the ECC word counts a cycle later and the fault
reports. Errors are injected by writing the RAM model's array through the
simulator.

``python3 -m pytest dv/unit/common dv/unit/spad`` runs all of them, 7 common
tests, 7 scratchpad tests per build and the bank map check.

=================================  =================================================================
Test                               Content
=================================  =================================================================
bank map                           Every pattern of the table, both builds, every ``R``
secded_encoder                     Encoder against the Python code, 504 words
secded_single_errors               All 153 single errors of 8 words corrected
secded_double_errors               All 11628 double errors of 3 words flagged
fifo_random_traffic                Depths 2, 4 and 5, random valid and ready, order and count
fifo_random_flush                  As above with random flushes
arb_fairness                       Grant against a round-robin model, no wait past 4 grants
arb_random_requests                Grant against the model with requests that drop ungranted
random_rows_and_gathers            Rows, bank-map gathers and scatters from all clients
read_after_write                   Same-cycle read returns the old word, next cycle the new one
ecc_injection                      Every code bit as a single error, double errors, rewrite clears
ecc_counts_only_performed_reads    Errored reads followed by an out-of-bounds read and idle cycles
bounds_violations                  Reads and writes past every partition, empty partition, faults
reset_in_traffic                   Reset under traffic three times, contents kept
ports_round_robin                  All clients request 48 vectors each at once, granted in turn
=================================  =================================================================
