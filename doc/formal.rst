Formal proofs
=============

We prove a few control invariants with SymbiYosys where random simulation is
weakest: ordering, exclusive ownership, nothing lost or duplicated, and
progress within a bound. Each proof is a property wrapper in ``dv/formal``
that instantiates one unit unchanged, plays the unit's neighbours and keeps a
small shadow model of what the unit should hold. The environment is built into
the wrapper rather than assumed. An input that the real neighbour would never
drive is masked, so every input sequence the solver picks is legal. The only
assumption is that the first cycle is in reset. ``rst_ni`` is free after that,
and each property therefore also holds across a reset in mid-traffic.

Yosys reads the wrappers through ``read_slang`` with ``FORMAL`` and
``SYNTHESIS`` defined. In that mode every property is a clocked
``assert property`` of one expression, because Yosys reads neither
implications nor sequences. Without ``FORMAL`` the same wrapper states each
property as concurrent SVA, with ``|->`` and ``|=>`` where they read
naturally, and the benches in ``dv/formal/sim`` run those forms in Verilator
under random stimulus. The units' own concurrent assertions sit behind
``SYNTHESIS``, so only that simulation checks them. The exception is
agt_param, whose one-expression assertions on reference counts and commits
are read with ``FORMAL`` and proved together with the wrapper's properties.

Running
-------

``make formal`` runs every ``dv/formal/*.sby`` file, each task in
``build/formal_<file>_<task>``. A failed, undecided or erroring task fails the
target. ``make ci`` runs it on every landing.

Results
-------

An unbounded proof by k-induction states its induction depth, and a bounded
check states its bound. Run times are
wall-clock times of the task that proves all of a unit's properties at one
size, measured with ``make formal`` on two cores.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 10 7 7

   * - Property
     - Unit
     - Kind
     - Engine
     - Depth
     - Result
     - Run time
   * - The occupancy equals pushes less pops since the last reset or flush,
       and ``in_ready_o`` and ``out_valid_o`` follow it
     - agt_fifo
     - full and empty
     - abc pdr
     - unbounded
     - pass
     - 1 to 2 s
   * - A tracked entry reaches the head after exactly the pops of the entries
       ahead of it and leaves with the data it was pushed with
     - agt_fifo
     - nothing lost, duplicated or reordered
     - abc pdr
     - unbounded
     - pass
     - same task
   * - The head holds while it is stalled
     - agt_fifo
     - handshake
     - abc pdr
     - unbounded
     - pass
     - same task
   * - The grant is one-hot, goes only to a requester, and is given whenever
       any request is present, with ``gnt_idx_o`` naming it
     - agt_rr_arb
     - exclusive grant
     - abc pdr
     - unbounded
     - pass
     - 2 s each
   * - A held request sees at most N - 1 used grants go to others, and holds
       the grant once it has seen N - 1
     - agt_rr_arb
     - progress within N grants
     - abc pdr
     - unbounded
     - pass
     - same task
   * - Live partitions never overlap
     - agt_cmd_alloc
     - exclusive ownership
     - smtbmc bitwuzla (full), abc pdr (small)
     - unbounded, k = 2 (full)
     - pass
     - 17 s full, 10 s small
   * - A live partition lies inside the scratchpad and equals its grant, and
       a freed job's partition reads zero
     - agt_cmd_alloc
     - ownership
     - same
     - same
     - pass
     - same task
   * - An offered base is aligned, and its range lies inside the scratchpad
       and clear of every live partition
     - agt_cmd_alloc
     - exclusive ownership
     - same
     - same
     - pass
     - same task
   * - Any aligned range clear of the live partitions is offered, so a freed
       partition can be taken again
     - agt_cmd_alloc
     - freed space reused
     - same
     - same
     - pass
     - same task
   * - A slot's reference count equals the number of jobs holding it, so it
       never underflows or overflows
     - agt_param
     - nothing lost or duplicated
     - smtbmc bitwuzla
     - unbounded, k = 3
     - pass
     - 21 s full, 15 s small
   * - A commit happens only on a slot that was pending and that no job held
       or acquired in the commit cycle
     - agt_param
     - exclusive ownership
     - smtbmc bitwuzla
     - unbounded, k = 3
     - pass
     - same task
   * - The epoch moves by one in the cycle ``commit_done_valid_o`` names the
       slot and holds otherwise, and the commit clears pending and sets valid
     - agt_param
     - ordering
     - smtbmc bitwuzla
     - unbounded, k = 3
     - pass
     - same task
   * - A pending slot without holders commits within 16 cycles, counting the
       cycle of the commit
     - agt_param
     - progress within a bound
     - smtbmc bitwuzla
     - unbounded, k = 3
     - pass
     - same task
   * - A landing slot is never handed to a stream while a stream owns it, and
       at most one stream is handed a slot per cycle
     - agt_strm_rd_port
     - exclusive ownership
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - 45 s full, 34 s small
   * - No burst is issued on a slot whose previous burst is still in flight
     - agt_strm_rd_port
     - nothing duplicated
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task
   * - A slot goes back only to the stream whose demand is in lookup, with
       that demand's table entry, and no request is accepted over one still
       in lookup
     - agt_strm_rd_port
     - routing, nothing lost
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task
   * - A demand claims only a live, unclaimed, prefetched slot of its own
       context, epoch and block
     - agt_strm_rd_port
     - never another context
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task
   * - A burst fills a free slot with no burst owed, or a demand miss evicts
       a landed unclaimed slot. A prefetch is issued only if its job has not
       ended or been aborted and no write of its block arrives in that cycle.
     - agt_strm_rd_port
     - exclusive ownership
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task
   * - The AR of a slot carries the block that the slot was filled for, and
       R beats arrive only for a burst in flight
     - agt_strm_rd_port
     - routing
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task
   * - A slot is reported landed only while it holds its own complete burst
       and has not been retired, and never in the cycle a demand miss evicts
       it
     - agt_strm_rd_port
     - dropped or evicted blocks never delivered
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task
   * - A slot is freed only when landed and claimed, so once per burst
     - agt_strm_rd_port
     - consumed once
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task
   * - A queued burst is withdrawn only after its slot was retired or its
       job aborted, and no AR of a slot is raised in the cycle after one that
       retired the slot or aborted its job
     - agt_strm_rd_port
     - nothing issued after an abort or a drop
     - smtbmc bitwuzla
     - unbounded, k = 2
     - pass
     - same task

Every wrapper also has a cover task, run in bounded mode with smtbmc, which
shows that the properties are not vacuous. It reaches a pop while a tracked
entry waits at the back of a full FIFO of depth 4 (step 6), a requester of
five granted after four grants to others (step 6), an allocation request with
every job live (step 6), a commit while another slot is held (step 5), a
stream claiming a prefetched slot whose burst is still in flight (step 7) and
the same claim on the tracked slot of the agt_strm_rd_port proof (step 7).

Sizes and environments
----------------------

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Unit
     - Sizes proved
     - Environment in the wrapper
   * - agt_fifo
     - DEPTH 1, 3 and 4, 2-bit entries
     - Every input free. A flush also drops a push of the same cycle.
   * - agt_rr_arb
     - N 2, 3, 4 and 5
     - Requests and ``advance_i`` free.
   * - agt_cmd_alloc
     - 12 pages, both builds (four and two job slots), page fields as the
       full build sizes them
     - An allocation asks for at least one page, only when ``fit_o`` is high
       and only for a job without a partition. Any job may be freed at any
       time.
   * - agt_param
     - both builds, 16 slots
     - A job acquires only while it holds no reference and only a slot
       without a pending commit, and releases the slot it holds. Register and
       constant requests are held while stalled, and a constant limb is below
       the limb count.
   * - agt_strm_rd_port
     - both builds, 32 slots, 20 or 10 requesters (four or two load streams
       and four pass read streams per job slot), one tracked slot
     - Demands are held while stalled, and their priority classes are free.
       A stream is not swept in the cycle after it was handed a slot. The
       unpacker reads landed slots and frees only a landed slot that a
       stream has owned for more than a cycle. The read data answers only
       bursts in flight, with 16 beats each and RLAST on the last.
       Descriptor reads stay idle. Every other input is free.

The agt_cmd_alloc proof of the full build and the agt_param and
agt_strm_rd_port proofs use k-induction, so their wrappers add lemmas on the
unit's own state, which are proved like the other properties. For
agt_cmd_alloc the range list must be compact, in address order, and hold
exactly the live jobs with their granted ranges. For agt_param each cycle of
waiting must move the commit arbiter's pointer at least one place closer to a
pending slot without holders. The reference-count property reads the unit's
counter by its hierarchical name, because no port shows it outside a register
read. The agt_param proof cuts the five constant RAMs, whose read data becomes
free, because no property depends on their contents.

Routing of landed blocks
------------------------

A landed block must reach only the stream whose demand filled or claimed its
slot, at most once, and a dropped or evicted block must reach no stream. The
checker ``agt_strm_route_check`` states this for agt_strm_rd_port from its
ports. It follows each request from its acceptance through lookup to
allocate, where ``pf_claim_o`` and ``pf_issue_o`` tell a claim from a new
burst, and keeps a shadow of a slot in the states of the Read slot protocol
section of the Memory streaming document (Free, Fetching, Valid, Dropping)
with the tags of the request that filled it. The shadow applies the retires
that reach the port itself (a write of the block, a job end or abort of an
unclaimed slot, a sweep of a claimed one, an eviction), so a retire that the
port missed, or a drop that it made without cause, shows up as a
disagreement at the next claim, landing or free. It also follows the port's
AR queue when it withdraws a burst (``arq_withdraw``), after which a retired
slot is free and a claimed slot of an aborted job is freed by its sweep. The
landing RAMs are cut, so a burst's data is identified by the AR that carried
its slot number and block address.

The proof tracks one slot, which the solver picks freely in the reset cycle.
Since the properties hold whichever slot it picks, they hold for every slot.
The checker reads one signal inside the port, the slot of a prefetch in
allocate (``al_slot_q``), because no port shows it before its AR, and the AR
property then confirms it. The induction lemmas say that the shadow's state
and tags equal the port's flags and tags of the tracked slot, that the
checker's lookup and allocate records equal the port's pipeline registers,
that the one-hot register of the slot in allocate (``al_fill_q``) decodes
``al_slot_q`` while a burst is in allocate and is zero otherwise, that every requester index held there is below the requester count, that at
most one entry of the AR queue and register carries the tracked slot's ID and
then the shadow's block, that the queue has room for the burst in allocate,
that the shadow's withdrawn flag equals the port's, that the read
slave's beat count equals the port's, and that a stream owning the slot for
more than a cycle is the shadow's owner. The lemmas read the port's internals
by hierarchical name. With them k-induction closes at k = 2 on both builds, so
the properties hold from any reachable state and cover landing, frees, drops
of bursts in flight and eviction, which no short bounded run reaches with 32
slots.

The proof fails on each of three faulty copies of
``rtl/strm/agt_strm_rd_port.sv``, so it is not vacuous. Without the mask that
hides a slot in allocate from ``landed_o``, the landed property fails, which is
the eviction fault D4 of the Design review document. Without the context
compare in lookup, the claim property fails. When the queue head is withdrawn
only for a dropped slot and not for an aborted job, the AR property fails on
the small build. All three copies fail in the induction step, since the failing
states lie deeper than the two cycles of the base case.

The checker and the wrapper count every requester of a port, the load
streams first and the pass read streams after them (``REQS`` of the streaming
package), so the proof covers slots handed to pass read streams as well.

Simulation of the concurrent forms
----------------------------------

``make test`` runs each wrapper for 20,000 cycles of random stimulus in
Verilator, with assertions on, random initial state, fixed seeds and a reset
of one to three cycles about every 2,000 cycles. Each bench also counts the
events that make its properties bite, and fails if one never occurs.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Test
     - Wrapper and size
     - Events required
   * - ``test_formal_sva_common.py``
     - agt_fifo at DEPTH 1, 3 and 4 with 8-bit entries, agt_rr_arb at N 5
     - FIFO full, a pop while the tracked entry waits at the back of a full
       FIFO, flush of a non-empty FIFO, a requester granted after N - 1
       grants to others
   * - ``test_formal_sva_full.py``, ``test_formal_sva_small.py``
     - agt_cmd_alloc over 12 pages, agt_param and agt_strm_rd_port, each on
       both builds
     - every job live, a refused request, a clear probe range, a freed range
       granted again, commits after a wait, acquires held off by a pending
       commit, a claim of a slot still in flight, frees, sweeps of owned
       slots and landed slots, and, for the routing checker on every slot,
       a claim of a landed slot, an eviction and a burst landing on a
       dropped slot

Delivery in the streaming unit
------------------------------

``dv/formal/agt_strm_route_bind.sv`` binds the checker, with every slot
followed, into each agt_strm_rd_port of the agt_strm unit benches
(``test_strm.py`` with the read stream tests, ``test_strm_drops.py``,
``test_strm_evict.py`` and the rate tests), so its concurrent forms run under
the directed slot, eviction, drop, kill and pass stream tests on both builds.
It also binds ``agt_strm_deliver_check`` into agt_strm. That checker holds
each slot of each port for the requester its port handed it to, until the
slot is freed or that requester sweeps. A port's landing RAM is read either
by the unpacker for a load stream or by one of the two pull ports for the
pass read stream bound to it. The checker asserts that a slot is never handed
while held, that it is read only while landed and for the requester holding
it, and that it is freed only with a read of its own. It runs in simulation
only, because the whole streaming unit is far past what the proof can take.

On a copy of agt_strm_rd_port without the mask that hides a slot in allocate
from ``landed_o``, the bound routing checker stops ``test_strm_evict.py`` on
the small build and reports a slot landed without its own burst.

Limits
------

The proof holds for the sizes above, with descriptor reads idle and the
unpacker and read data played by the wrapper as described. It checks where
each burst's data is delivered and in which state, not the data bits, which
the unit benches compare against the model. A slot's read error is carried
with the slot and is not part of these properties.

The induction lemmas of agt_param and agt_strm_rd_port read unit internals by
hierarchical name, and the agt_strm_rd_port proof follows one landing slot
that the solver picks. Delivery of landed slots to the load and pass read
streams (``agt_strm_deliver_check``) is checked in simulation only.
