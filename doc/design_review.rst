Design review
=============

Two reviews of the architecture worked from the requirements and the
architecture alone. They ran concrete cases through it, recomputed its budgets
and kept only faults shown by a failing case. The architecture document
describes the design with every fix below. R1 to R10 come from the first
review and S1 to S6 from the second.

A covering test marked "not yet run" or "not yet written" is planned,
usually because its feature is not built yet. Unit tests are named by their
cocotb test in the unit's testbench, and top-level tests by theirs in the
top-level testbench. A covering test that fails is listed in the README's
known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - MUL with both sources at the same address. Stream 1 misses on block A
       and owns its slot, stream 2 matches the slot in flight and takes it
       over, stream 1 never receives A and the job hangs.
     - high
     - Only an unclaimed prefetched slot can be claimed. A request that
       matches a claimed slot is a plain miss with its own slot and burst and
       does not update the prefetch table.
     - agt_strm unit test identical_operands (two streams of one job on the
       same limb both complete). make model, read slot model (a claimed slot
       is not shared). Top-level MUL and MAC with identical operands,
       including q-1 squared at the largest modulus: not yet run (agt_alu
       not built).
   * - R2
     - A prefetch of one job runs past its operand into limb D, the same
       context's next job writes D, and a later job claims the stale slot.
       A ring entry prefetched before software filled it fails the same way.
     - high
     - A write burst to a block drops the unclaimed slots of that block on
       its port. The end of a job drops its unclaimed prefetched slots.
       Descriptor fetches and status write-backs never claim or prefetch. A
       job ends only after its last B response.
     - agt_strm unit tests write_drops_prefetch and job_end_drops_prefetch.
       make model, read slot model (no read older than a completed write).
       Top-level test in adaptive mode in which a job writes a buffer that an
       earlier stream ran into and a third job reads it, and a ring refilled
       after wrap-around: not yet written.
   * - R3
     - Random-limb workload at N = 2^12 (18 blocks per limb): misses at 0, 2,
       5, 9 and 14 prefetch up to block 19, 20 blocks against 18 for degree
       one (+11%), and +22% at N = 2^13.
     - high (target)
     - No prefetch passes the last block of the operand that triggered it,
       in either mode. The table entry still advances, so contiguous limbs
       chain.
     - agt_strm unit test prefetch_traffic, which counts AXI bursts of
       interleaved short streams in each mode and the efficiency on one long
       polynomial. Top-level measurement on key-switch streams: not yet run
       (agt_ksw not built).
   * - R4
     - KEYSWITCH at N = 2^16, 48 limbs, dnum 3. Overlapping ModDown with the
       last digit needs 11264 rows against 7296, so the job passes the
       capacity check and then hangs.
     - high
     - ModDown runs after the last digit, one accumulator polynomial at a
       time, in (max(α, K) + 8)·N/W rows. Shapes that still do not fit spill
       to the workspace (S5).
     - KEYSWITCH at N = 2^16, 48 limbs, dnum 3 against the model: not yet run
       (agt_ksw not built).
   * - R5
     - The digit loop ran the inner product only over the other extended
       limbs, so a digit's own limbs never reached the accumulators.
     - high
     - Each own limb runs its inner product in the evaluation domain before
       its inverse transform in place.
     - KEYSWITCH exact against the model at dnum 1, 2, 3 and 4: not yet run
       (agt_ksw not built).
   * - R6
     - The 84% utilization bound assumed the NTT never waits. Later digits
       read four limbs per extended limb, ModDown cannot overlap, and the
       group buffers idled the NTT, about 73% in all.
     - high (target)
     - ModDown after the last digit with its traffic counted. agt_bconv
       refills a group buffer row by row behind the ALU. See S6 for the
       recomputed figure.
     - Utilization measured at N = 2^16, 48 limbs, dnum 3, 200-cycle latency
       from counts at the unit boundaries: not yet run (agt_ksw not built).
   * - R7
     - Contexts A and B share slot 5. A commit of slot 5 for A holds B's
       dispatches for the whole of A's 1.4 M-cycle key switch.
     - medium
     - A slot rewrite reconfigures every context bound to it. One context
       changes parameters alone by committing a free slot and rebinding,
       effective at its next dispatch.
     - Top-level test of two contexts streaming jobs while a third rewrites
       its slot twice, measuring their throughput loss, and a rebind test in
       which the job in flight keeps its old slot: not yet run.
   * - R8
     - Software unmaps a ring and kills the context. The kill's status
       write-back returns SLVERR, which was handled as a job fault that
       writes the status again, so the kill never ends.
     - medium
     - An error on a status write-back faults the context with no retry.
       Kill or fault handling ends with the B response whatever its code.
     - Top-level test status_write_error, an error response on the status
       write-back during a kill and during a fault, each ending with the
       right record.
   * - R9
     - Small build with 8 twiddle lanes: a row pass needs about 69 products
       per 6 laps, so the NTT runs at 84 to 88% at N = 2^14.
     - medium
     - 36 twiddle lanes in the full build and 12 in the small build, at least
       (W - 1 + log2 W)/log2 W.
     - agt_ntt unit tests rate_forward and rate_inverse through make
       ntt-rate, back-to-back transforms at the largest N of each build, and
       the top-level test ntt_rate.
   * - R10
     - A reset in mid traffic while memory keeps running lets responses to
       old IDs arrive after the reset.
     - low
     - The AXI interconnect and memory are reset with the block, as AXI
       requires, and the Interface specification, section Reset, says so.
     - Top-level test reset_in_traffic and agt_strm unit test
       reset_in_traffic, with the memory models reset with the block and an
       access in the first cycle after reset.
   * - S1
     - KEYSWITCH on a ciphertext rescaled to fewer limbs than the key was
       made for. Deriving the digit size from the current limb count cuts
       digits that no longer match the key's digits.
     - high
     - The descriptor's alpha field gives the key's digit size. The job runs
       ceil(l/α) digits, the last one possibly short, and addresses key limbs
       by the slot's full limb count.
     - KEYSWITCH with l below the slot's Q limbs (Q = 48, α = 16, l = 40)
       against the model: not yet run (agt_ksw not built).
   * - S2
     - A read of a block issued while a write to it waits for its B response
       can return the old data, because AXI does not order the two.
     - high
     - Every demand read and prefetch of a block is held while a write to
       that block is outstanding. A write stream completes only after its
       last B response.
     - agt_strm unit test read_waits_for_write_response (a load of a block
       whose write has no B yet waits and sees the new data). make model,
       read slot model.
   * - S3
     - Software writes the shadow copy while a commit is pending. The swap
       then activates a set mixed from two parameter sets.
     - high
     - Shadow writes to a slot with a commit pending are refused with PSLVERR
       and the slot's COMMIT register shows the pending bit. Every commit
       needs a complete set, because the shadow then holds the older one.
     - agt_csr unit test commit_held_by_reference, and top-level test
       mixed_set_refused (shadow writes refused while a commit waits for a
       long job, with the commit bound checked).
   * - S4
     - KEYSWITCH accumulators had no memory of their own, and writing the
       destinations early could overwrite source limbs still to be read.
     - high
     - The descriptor's sixth address is a workspace whose first 2(l + K)
       limbs hold the accumulators. Destinations are written only in ModDown,
       after every source limb has been read.
     - KEYSWITCH in place (destination equal to source) against the model:
       not yet run (agt_ksw not built).
   * - S5
     - The required key-switch shapes exceed the scratchpad: N = 2^16 with 48
       limbs at dnum 1 or 2, and N = 2^14 with 24 limbs at dnum 1 in the
       small build.
     - high
     - When a digit or the special limbs do not fit, the inverse-transformed
       limbs are spilled to the workspace and streamed back into agt_bconv
       for each output group. The rule is in the Interface specification,
       section KEYSWITCH.
     - KEYSWITCH at each of those shapes against the model: not yet run
       (agt_ksw and agt_bconv not built).
   * - S6
     - The 77% utilization figure ignored the serial phases. The schedule as
       described gives about 69.9%.
     - high (target)
     - Open. The ALU is to re-stream some own limbs from memory and run their
       key products while the first conversion group is produced, and the
       budget is to be recomputed with these dependencies. Listed as a risk
       to the 70% target.
     - Utilization measurement of R6: not yet run (agt_ksw not built).

The first review also reasoned through the following and found that they
hold, without a run: a kill in the cycle a commit completes (a commit implies a
zero reference count, and retiring twice is harmless), back-to-back jobs at
N = 2^16 and 2^12 (every block carries its own lap count and modulus), the
AXI latency cover, the commit bound, the scratchpad capacities of 8.02 and
2.00 MiB, and the timing at 400 MHz of the Barrett multiplier, the MAC lanes,
the Omega network and the partition allocator. Of these, the Barrett
multiplier's timing has since been measured (``make synth-unit``, see the
README), and the other units' timing has not been run.
