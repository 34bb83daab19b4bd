Memory streaming
================

Read slot protocol
------------------

Each port has 32 read landing slots. A slot holds one 1 KiB block and is
tagged with the context, the epoch, the block address, whether it was
prefetched, and, once a stream claims it, its owner. The ARID of a burst is
the slot number, so the R channel needs no other lookup. The protocol below
was model-checked in Murphi (``dv/murphi/``) before the slot logic was
written, and every rule in this section is one the models rely on.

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
       table alone. With no free slot it evicts the oldest unclaimed
       prefetched slot and waits until a slot is free.
   * - Prefetch of block X
     - Held while a write of X is outstanding. Skipped when the context
       already has a Fetching or Valid slot of X, or when no slot is free. A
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
once other streams consume. At most one write of a block is outstanding, so
two writes of one block cannot land out of order.

Lookup pipeline
~~~~~~~~~~~~~~~

A request is arbitrated in one cycle, looked up in the next and allocated in
the one after. Arbitration picks one demand or prefetch and registers it for
lookup, and a demand is accepted there, so a stream can issue a block every
cycle while its earlier block is still in lookup. Lookup returns the slot to
the stream with the entry of the stream's slot table that the request
carries, because the ports answer a stream's requests out of order. A stream
that stops on an abort or a read error waits until every accepted request has
its slot before it sweeps its slots.

Lookup reads the tags, the free vector, the newest-allocated pointer and the
outstanding writes, and decides to claim, miss into the lowest free slot,
evict, hold, wait or skip. A demand miss is reported to the prefetcher from
lookup. Allocate writes the decision one cycle later without looking again. R
responses, consumption and B responses change the tags in any cycle, field by
field, so an allocate in the same cycle never overwrites a landing. A held or
waiting request stays in lookup and blocks the requests behind it.

Three bypasses are needed. Lookup compares against the tags as allocate leaves
them in the same cycle, so the slot that allocate claims, fills or evicts is
neither claimable, free nor evictable to the request behind it. Lookup also
sees a write that allocate issues in that cycle, so a read of the same block
is held. No prefetch of a job enters lookup behind that job's end.

The pipeline model passes writes and job ends through both stages and lets
them act in allocate. The RTL drops slots in the cycle a write, job end, abort
or sweep arrives, so lookup also forwards those drops. A slot dropped in the
same cycle is neither claimable nor evictable to the request in lookup, and a
prefetch that reaches allocate in the cycle its job ends, its job is aborted
or a write of its block arrives is discarded there.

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

The plan left these open, and the models take them as stated above. A read
error faults the job when the claimer consumes the block, not at the claim.
Eviction takes the oldest unclaimed prefetched slot even when it is still
Fetching, and the miss waits for the drain. A prefetch is skipped rather than
evicting or duplicating a live slot. The slot limits on one port add up to at
most 32. One write per block is outstanding. A job end cancels its queued
prefetches. Kill done waits for the context's bursts to drain, although the
Dropping state alone already keeps them from being claimed. The epoch tag is
kept, but with the job-end drop in place no slot of an old epoch is ever left
to retire, so removing the commit retire is not caught by the model.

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
     - Eviction of a Fetching slot goes through Dropping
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
       no stream holds more claimed slots than its limit.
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
       an expected failure for now, because its fill does not reach a full
       port (almost every prefetch of its short streams is skipped).
   * - T8
     - Kill
     - An abort with claimed and prefetched bursts in flight. The kill
       completion follows the last beat of every burst of the job, and no
       scratchpad write of the job follows it.

Prefetch miss queues
--------------------

Every read port reports its demand misses to the prefetcher, one per port per
cycle, and each port has a two-entry queue in front of the prefetcher's
pipeline. The pipeline takes one miss per cycle from the queues in
round-robin order. In adaptive mode it holds a miss back while another miss of
the same context is in one of its two later stages, because the table word of
that context is being rewritten. A miss is only a hint, so two cases drop one
without any other effect:

* A miss that finds its port's queue full is dropped. It issues no prefetch and
  does not touch the table.
* A job end or the first cycle of a job abort empties every queue and the
  pipeline, whichever job the queued misses belong to.

The demand read itself is never dropped. A dropped miss can cost one later
miss that a prefetch would have turned into a claim, and the table entry of a
dropped miss starts one miss later. In the full build the four ports can each
report a miss of one sequential stream in the same cycle, which is where the
queues fill.

``dv/unit/strm/test_strm_drops.py`` counts, on the prefetch workloads of the
unit tests, the misses offered to the queues and those refused because the
queue was full. Misses emptied by a job end are not counted. The short
workload is the interleaved three-limb streams at N = 2^12 of the traffic
test, the long one a single eight-limb polynomial. To see what the drops
cost, we also ran the same test once on a copy of the prefetcher with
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
     - 429
     - 78
     - 442
     - 3 of 13
     - 445
     - 5 of 18
   * - Full, adaptive
     - 429
     - 188
     - 443
     - 3 of 14
     - 455
     - 10 of 33
   * - Small, degree one
     - 208
     - 16
     - 217
     - 8 of 9
     - 217
     - 8 of 9
   * - Small, adaptive
     - 210
     - 80
     - 216
     - 6 of 6
     - 218
     - 4 of 6

On the long workload no miss is dropped in degree-one mode, and in adaptive
mode 32 of 137 (full) and 47 of 128 (small) are, with the same 144 bursts and
every prefetch claimed in both queue depths. The drops cost no read traffic.
On the full build's short workload they cost at most seven prefetch claims in
443 bursts, and the deeper queues would raise the adaptive mode's added
traffic over degree one from 0.2% to 2.2%.
