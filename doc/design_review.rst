Design review
=============

Two reviews of the architecture worked from the requirements and the
architecture alone. They ran concrete cases through it, recomputed its budgets
and kept only faults shown by a failing case. The architecture document
describes the design with every fix below. R1 to R10 come from the first
review and S1 to S6 from the second.

Unit tests are named by their cocotb test in the unit's testbench, and
top-level tests by theirs in the top-level testbench. A covering test that
fails is listed in the README's known issues.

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
       is not shared). Top-level test alu_wide_and_top: MUL with both
       sources the same polynomial and MAC with all three operands the same,
       with q-1 at the largest modulus, on both builds.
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
       Top-level test stale_prefetch, in which a job writes a buffer that an
       earlier stream ran into and a third job reads it, in adaptive,
       degree-one and off modes on a ring of four entries that wraps around
       twice (full build in ``make full-long``).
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
       polynomial. ``make ksw-rate`` measures the efficiency over a whole
       KEYSWITCH on both builds.
   * - R4
     - KEYSWITCH at N = 2^16, 48 limbs, dnum 3. Overlapping ModDown with the
       last digit needs 11264 rows against 7296, so the job passes the
       capacity check and then hangs.
     - high
     - ModDown runs after the last digit, one accumulator polynomial at a
       time. The Key switching document gives the partition,
       6656 rows at this shape, and shapes that do not fit run their
       conversions in input slices (S5).
     - The RTL runs the streaming form of the Key switching document, whose
       partition is T + F + 9 limb buffers (26 buffers of 256 rows at this
       shape).
       Top-level tests ksw_digits, ksw_levels and ksw_sliced against the
       model on both builds, ksw_sliced at the largest N of each build.
       ``make ksw-rate`` runs this shape on the full build.
   * - R5
     - The digit loop ran the inner product only over the other extended
       limbs, so a digit's own limbs never reached the accumulators.
     - high
     - Each own limb enters the inner product unchanged. The Key switching
       document moves these products into ModDown, where the source and key
       limbs stream into the ALU.
     - Model test test_switch_decrypts_within_bound at dnum 1 to 4 (the
       result decrypts under the target key within the noise bound).
       Top-level tests ksw_digits and ksw_levels on both builds: the RTL
       result equals the model's and decrypts within the bound. The own-limb
       products are added in ModDown from source and key streams (Key
       switching document, section Phases), and ksw_own_key_error and
       ksw_rules_own_key_error fail a key limb that only those products
       read.
   * - R6
     - The 84% utilization bound assumed the NTT never waits. Later digits
       read four limbs per extended limb, ModDown cannot overlap, and the
       group buffers idled the NTT, about 73% in all.
     - high (target)
     - ModDown after the last digit with its traffic counted (817 limb reads
       and 384 writes). See S6 for the recomputed figure.
     - ``make ksw-budget`` (schedule budget, 74.8% at the measured unit
       rates, test_budget_at_measured_rates).
       ``make ksw-rate`` measures the RTL at the target shape at 65.5%,
       which misses the target and is listed in the README's known issues.
   * - R7
     - Contexts A and B share slot 5. A commit of slot 5 for A holds B's
       dispatches for the whole of A's 1.4 M-cycle key switch.
     - medium
     - A slot rewrite reconfigures every context bound to it. One context
       changes parameters alone by committing a free slot and rebinding,
       effective at its next dispatch.
     - Tenant test reconfig_under_load (``make tenants``), which measures the
       throughput loss of four contexts while a fifth context's slot is
       rewritten and committed again and again, and top-level test
       ring_degree_switch, in which the job in flight keeps its old slot
       across a rebind.
   * - R8
     - Software unmaps a ring and kills the context. The kill's status
       write-back returns SLVERR, which was handled as a job fault that
       writes the status again, so the kill never ends.
     - medium
     - An error on a status write-back faults the context with no retry.
       Kill or fault handling ends with the B response whatever its code.
     - Top-level test status_write_error, an error response on the status
       write-back of a done job and of a killed job, each ending with the
       right record. No test puts the error on the status write-back of a
       faulted job. ksw_work_write_error, ksw_ecc_error and
       ksw_bounds_error fault a KEYSWITCH at two phases each while another
       context streams, whose jobs must match the model exactly.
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
     - Model tests test_switch_decrypts_within_bound with l below Q (Q = 12,
       α = 4, l = 10, and two other shapes) and test_key_addressed_by_l_fails
       (a key laid out by l does not decrypt). Top-level test ksw_levels on
       both builds: Q = 12, α = 4 with l = 10, 11, 6 and 3, against the model
       and the decryption check.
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
     - The descriptor's sixth address is a workspace of 2(l + K) limbs that
       holds the accumulators. Destinations are written only in ModDown, the
       ModDown whose destination overlaps the source runs last, and ADDR2 and
       ADDR3 must not overlap each other.
     - Top-level test ksw_levels on both builds: ADDR2 = ADDR0 and, in another
       job, ADDR3 = ADDR0, against the model. ksw_field_faults: the
       workspace overlapping each other operand, and the destinations
       overlapping each other, the key or the table, fault FIELD.
   * - S5
     - The required key-switch shapes exceed the scratchpad: N = 2^16 with 48
       limbs at dnum 1 or 2, and N = 2^14 with 24 limbs at dnum 1 in the
       small build.
     - high
     - When a digit or the special limbs do not fit, the conversion runs in
       input slices, each transformed and multiplied into the accumulators,
       so nothing is spilled and the result is exact. The rule is in the
       Interface specification, section KEYSWITCH.
     - Model test test_schedule_arithmetic_matches_model with sliced shapes,
       clean and dirty workspace. Top-level test ksw_sliced on both builds
       (α = K = 24 at the largest N, the special limbs in two slices), which
       in the small build is the 24-limb dnum 1 shape. ``make ksw-largest``
       runs 48 limbs at dnum 1 and 2 at N = 2^16 (ksw_largest_dnum1 and
       ksw_largest_dnum2). Both passed once on an earlier form of agt_ksw
       and have not run on the present RTL.
   * - S6
     - The 77% utilization figure ignored the serial phases. The schedule as
       described gives about 69.9%.
     - high (target)
     - The budget was recomputed as a list schedule with the real
       dependencies (Key switching document). Digits were ALU-bound (295 k ALU
       cycles against 262 k NTT cycles). Own-limb products moved into
       ModDown, ModDown finishes in one ALU pass, and phases overlap under
       the document's rules. The schedule gives 74.8% at the target shape
       at the measured unit rates, with the landing-slot caps of rule 4
       (see T2).
     - ``make ksw-budget`` for the schedule. The RTL runs the streaming form
       with the differences that the Key switching document lists, and
       ``make ksw-rate`` measures it below the target (README, known issues).

The key-switch schedule of the Key switching document changes the
architecture, so it went through a third review under the same rules. Its
findings are K1 to K10, and each fix is in the Key switching document, the
Interface specification or agt_bconv.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - K1
     - The streams of every pass opened when its producer started, so 6 to 8
       passes held 520,704 bytes against 131,072 bytes of landing slots.
       With one shared pool the target shape fell to 66.9% and dnum 1
       deadlocked.
     - high
     - At most two streamed passes are open. A KEYSWITCH owns all 32 landing
       slots per port while its passes run, split 14, 14 and 4.
     - test_budget_slot_pool_never_deadlocks (dnum 1 to 4, both builds).
       Top-level test ksw_sliced of the small build, the 24-limb dnum 1
       shape at N = 2^14 with 200-cycle latency.
   * - K2
     - An SLVERR on a key block or a kill during an ALU pass closed the
       stream, and the ALU waited for data forever, stalling other jobs'
       ALU tasks as well.
     - high
     - A closed or errored stream delivers zero vectors flagged with an
       error up to the end of the pass, and the ALU ends the pass with an
       error. Streams carry an id.
     - agt_alu unit test stream_err_mid_pass, agt_strm unit tests
       read_stream_slverr and read_stream_kill, and top-level tests
       ksw_key_error, ksw_review_accumulator_error, ksw_review_stalled_kill
       and ksw_kill_alu_wait.
   * - K3
     - With one digit (l ≤ α) no digit writes the accumulators, yet ModDown
       read them from the workspace.
     - high
     - The first write of an accumulator limb stores and later ones add. A
       limb nothing wrote is finished with MULC.
     - Model tests with a random workspace at l = α = 8 and l ≤ α at dnum 3.
       Top-level tests ksw_review_digits_alone and ksw_review_edge_shapes,
       whose one-digit shapes start on a workspace of random values (small
       build, ``make ksw-long``).
   * - K4
     - Sliced conversions took their factors from the start of the record,
       so limb 16 used limb 0's factor.
     - high
     - agt_bconv takes factor i from value table_idx + i for any offset
       within the record.
     - agt_bconv unit test record_offsets, both builds.
       test_sliced_factors_from_record_start_fail.
   * - K5
     - A conversion ring buffer was released when its last ALU pass started,
       so a stalled pass could see its rows overwritten by the next group.
     - high
     - A ring buffer is released when its last pass completes.
     - ``make ksw-budget``. Top-level test ksw_review_ring_release (small
       build), with blocks of key and workspace limbs answered 3,000 cycles
       late. No assertion in agt_ksw checks the release.
   * - K6
     - The rule "MUL when no earlier digit touched the limb" erased the
       result of the first slice in a sliced digit.
     - medium
     - MUL only when no earlier digit or slice wrote the limb, else MAC.
     - Model tests with sliced shapes.
   * - K7
     - A spare input buffer loaded early broke the consecutive input
       addressing of TASK_BCONV.
     - medium
     - The input window alternates between the two ends of the input area.
     - ``make ksw-budget``. The RTL loads no spare input buffer (Key
       switching document, section Differences from the streaming
       schedule), so it has nothing to check.
   * - K8
     - The Interface specification still described spilling and had no
       overlap rule, table layout or KEYSWITCH job checks.
     - medium
     - Section KEYSWITCH rewritten with the arithmetic, workspace, overlap
       rules, record table, slices and checks.
     - Top-level tests ksw_field_faults (every FIELD rule, ALIGN of each
       address and each forbidden overlap) and ksw_levels (ADDR2 = ADDR0 and
       ADDR3 = ADDR0), both builds.
   * - K9
     - The budget left out the constant-table load, and a task could not
       name a stream operand.
     - low
     - Table load counted (817 reads). Stream handshake specified.
     - test_budget_of_target_shape.
   * - K10
     - A KEYSWITCH at N = 2^16 holds 7168 of 7296 rows and every landing slot
       for about 1.47 M cycles, so an N = 2^16 job of another context waits.
     - low
     - Documented in the Key switching document.
     - ``make ksw-rate`` runs the target shape beside one context's NTT
       jobs and reports that context's loss, and ksw_beside_ntt does the same
       at N = 2^12.

Eight more faults of the plan, the specification and the RTL were found
while the units were designed and verified, outside a review.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - D1
     - Small build, N = 2^13 and 2^14 (R = 128 and 256 rows). The plan's
       corner turn hands the Omega network a column of R coefficients, but
       the network has only W = 64 lanes.
     - medium
     - The row field is split into two column passes (row bits 6 and up, then
       bits 0 to 5), a third pass. The coefficient domain runs its column
       passes first. The Automorphism document gives the passes.
     - agt_perm_auto unit tests random_draws_every_degree and cycles_per_limb
       (small build), ``dv/unit/perm/test_perm_plan.py``, and the top-level
       tests auto_coefficient and auto_evaluation.
   * - D2
     - RESCALE or MODSWITCH in the evaluation domain. The specification
       subtracted the correction h slot by slot after the forward transform,
       which subtracts it from the constant coefficient only (4095 of 4096
       coefficients wrong against exact division).
     - high
     - h is removed coefficient by coefficient before the forward transform,
       in the ALU's RED step.
     - Top-level tests rescale_both_domains and modswitch_both_domains with
       the big-integer CRT check, both builds.
   * - D3
     - A KEYSWITCH output phase keeps three threads in flight, and agt_bconv
       converts a group when its fourth task arrives, so the first group of
       a phase never closes and the job hangs.
     - high
     - agt_ksw sets the last-of-group flag on every fourth output thread and
       on the last one, and keeps up to nine output threads in flight, one per
       buffer of a ring of nine, so every group closes.
     - Top-level tests ksw_digits and ksw_sliced on both builds.
   * - D4
     - A demand miss evicts a landed slot and hands it to its stream from
       lookup, one cycle before allocate clears the old landing, so the
       stream reads the evicted block's data as its own. It became frequent
       when the per-stream slot limits changed.
     - high
     - agt_strm_rd_port reports a slot in allocate as not landed.
     - Top-level tests ksw_digits and ksw_levels on the small build, where
       the read port's assertion fired. No unit test reproduces it.
   * - D5
     - KEYSWITCH with DIN of digit 1 started behind the last conversion of
       digit 0's DOUT. A DOUT thread still running opens a pass after the
       phase step, and agt_ksw_pass marked a pass as earlier only at a phase
       step, so that pass counted as DIN's. DOWN of digit 1 then waited for
       no pass of DOUT and could read an accumulator limb of its own digit
       while DOUT's write stream to it was still open.
     - high
     - A pass belongs to the phase of the thread that opens it, so one opened
       by an older thread counts as earlier from its opening, and so does
       one granted in the cycle of the step itself, whose thread becomes
       older a cycle later.
     - Assertions in agt_ksw_pass on a read of a limb whose write stream is
       open and on the mark of a pass granted in a step's cycle, agt_ksw_pass
       unit tests grant_before_step and grant_in_step_cycle
       (``dv/unit/cmd/test_ksw_pass_step_review.py``, small build, the second
       failing before the fix), top-level tests ksw_digits and
       ksw_phase_overlap (small build).
   * - D6
     - Rule 2 of the streaming schedule in the RTL's form, where the next
       digit's DOUT starts only once DOWN has started its last thread and
       every older DOUT thread has ended. Holding the last group's transforms
       back behind the next digit's inverse transforms would hold the next
       DOUT back with them.
     - low (rate)
     - Table and input threads have four thread slots of their own, so a
       held output thread never keeps an input thread from starting. The
       last group's forward transforms are then held until the next input
       phase has started every thread and issued its last inverse transform
       (Key switching document, section Phase steps).
     - ``python3 dv/model/ksw_budget.py --form rtl``, which models the hold,
       the assertions in agt_cmd_seq on held forward transforms, the
       agt_ksw unit tests ksw_late_group_order and ksw_kill_held_group, and
       ksw_step_min_kill, which kills a job beside held transforms (small
       build).
   * - D7
     - Key switching document, differences of the RTL from the schedule. It
       gave the RTL's traffic at the target shape as 1313 limbs (833 reads),
       which leaves out the 64 accumulator limbs that DOWN of digits 1 and 2
       reads, and said the schedule's own-limb MAC in ModDown needs three
       read streams, where it has two and -conv in the scratchpad, which
       agt_alu takes.
     - low
     - The document counts the RTL's traffic from the budget script, 1201
       limbs (817 reads and 384 writes) with the own-limb products in
       ModDown.
     - ``python3 dv/model/ksw_budget.py --form rtl`` counts the limbs.
   * - D8
     - KEYSWITCH at N = 2^12, l = Q = 12, α = K = 4, killed while the third
       conversion group of digit 0's DOUT is partly issued (thread 8's BCONV
       issued, thread 9's waiting for thread 1 to end). The context stays busy
       and killing and the job never ends. A kill 300 cycles earlier ends
       within the stop bound. The suspected cause is that the sequencer issues
       no task after the abort while agt_bconv holds the group open until its
       last task, not confirmed inside the block. A KEYSWITCH of another
       context submitted after the hang did not end either.
     - high
     - The sequencer issues a conversion group's BCONV tasks only once every
       member thread has started, and after an abort it still issues the rest
       of a group that has begun, so agt_bconv never holds a group open.
     - Top-level test ksw_rules_group_kill (small build).
   * - D9
     - KEYSWITCH at N = 2^12, l = Q = 6, K = 3, α = 2, killed after the first
       ModDown starts while the last digit's passes still run (ksw_moddown_kill),
       and use case 3's kill in mid-KEYSWITCH (uc3_kill), small build with
       overlapped phases. A read of the job's workspace left 28 and 72 cycles
       after the kill write. A block request of a pass read stream or load
       stream that waits for a port whose landing slots are full stays valid
       after its job's abort and is issued once a slot frees, against the
       Interface specification's rule that no request of a killed job is
       issued after the kill.
     - medium
     - A waiting block request is withdrawn at its job's abort, as it already
       was at its job's end, and the read port's handshake assertion allows
       it.
     - Top-level tests ksw_moddown_kill and uc3_kill (small build), both
       failing before the fix.

The first review also reasoned through the following and found that they
hold, without a run: a kill in the cycle a commit completes (a commit implies a
zero reference count, and retiring twice is harmless), back-to-back jobs at
N = 2^16 and 2^12 (every block carries its own lap count and modulus), the
AXI latency cover, the commit bound, the scratchpad capacities of 8.02 and
2.00 MiB, and the timing at 400 MHz of the Barrett multiplier, the MAC lanes,
the Omega network and the partition allocator. The timing at 400 MHz is
measured by ``make synth-unit`` for the lanes and by ``make synth`` for the
units (Synthesis and timing document).

The streaming schedule of the Key switching document then went through a
fourth review, which worked from the requirements, the plan and the
specification of the streaming schedule (the Key switching, Memory streaming
and Interface documents) with the budget script as the schedule's executable
form. It found the faults T1 to T7 below, and each fix is part of the
schedule in the Key switching document. T8 was found by a top-level test of
the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - T1
     - Digit 1, first MAC pass. The key and accumulator streams shared the
       pass's 14 slots per port. The key stream claims all 14 on port 0
       (its blocks 0, 4, ..., 52) before the accumulator stream asks for its
       block 0, agt_alu needs both vectors 0 together, and the pass hangs
       with the ALU tasks of every job slot behind it (counterexample C1 of
       the Memory streaming document inside one pass).
     - high
     - Each read stream of a pass has its own cap, the pass's cap divided by
       its number of read streams (7 and 7, or 14), which the open record's
       per-stream cap carries. The budget already gave each stream its
       share.
     - ksw_late_accumulator, with the first four blocks of every
       accumulator limb answered 1,000 cycles late, per landing on the small
       build and in ``make ksw-long`` on the full build.
   * - T2
     - Target shape while contexts on the other three job slots run NTT jobs.
       The KEYSWITCH held 14, 14 and 4 slots per port, and the Memory
       streaming limits still gave every other load stream its base limit of
       4 and one stream the boost to 20, so the limits on a port reached 44 to
       60 of 32. In the small build, whose base limit is 8, the job's own
       load stream at that limit already made 36, and the other job slot's
       stream added 8 more, or 16 with the boost. The read slot
       protocol then no longer guarantees a slot to a stream below its limit,
       and nothing said which side yields.
     - high
     - No boost while a KEYSWITCH pass is open. Other job slots with a load
       task keep their base limits, and each pass gets an equal share of the
       rest, 14, 12, 10 or 8 per port with none to three of them streaming
       (14 or 10 small), set when its streams open. The target shape then
       gives 74.8%, 71.5%, 66.1% and 59.4% at the measured rates, so 70%
       holds while at most one other job slot streams.
     - test_budget_caps_beside_other_job_slots and ``ksw_budget.py
       --other-streams``. ksw_beside_ntt runs a KEYSWITCH beside NTT jobs of
       three contexts (one in the small build) with agt_strm's slot limit
       assertions on, per landing on the small build and in ``make
       ksw-long`` on the full build. ksw_review_beside_loads runs a
       KEYSWITCH twice beside another job slot's loads with the same
       assertions (small build).
   * - T3
     - Kill in the first cycle of a KEYSWITCH pass, with the second open pass
       and two scaling passes of the next phase behind it in agt_alu's
       four-entry task table. An ADD of another context waits for all four,
       8192 cycles at N = 2^16, where the Streams section promised 2048.
     - low
     - The Streams section gives the bound as four tasks of the KEYSWITCH,
       8448 cycles at the largest N of either build.
     - ksw_kill_alu_wait, a kill at the first accumulator read with an ADD
       of another context submitted in the same cycle, per landing on the
       small build and in ``make ksw-long`` on the full build, and
       ksw_review_accumulator_error and ksw_review_stalled_kill (small
       build).
   * - T4
     - SLVERR on one key block in digit 0's first MAC pass. The job must end
       with READ and that block's address in FAULT_ADDR, but the ALU
       completion carries only ``err``, which a scratchpad error also sets,
       and the stream end record only {job, sid, err}. agt_ksw could give
       neither the cause for certain nor the address.
     - medium
     - The stream end record carries the address of the first failed block.
       agt_ksw takes READ or WRITE and the address from the end records of
       the pass's streams and the scratchpad's cause only when none failed.
     - Model test test_block_model_key_read_error, the agt_ksw_pass unit
       test causes_from_end_records, and ksw_key_error on the streaming form
       (small build, in ``make ksw-long``).
   * - T5
     - A pass completes at cycle t, and the pass two after it opens its
       streams at t, reusing the write stream id whose last block waits
       about 200 cycles more for its B response. The stream interface
       reuses an id only after its stream has ended.
     - low
     - A pass stays open until its write stream has ended. The budget models
       it, +33 cycles at the target shape.
     - test_budget_pass_open_until_write_stream_ends, and the agt_ksw_pass
       unit test open_issue_retire.
   * - T6
     - ModDown at the target shape. The NTT runs ahead of the ALU, so
       agt_ksw, issuing a pass as soon as its scratchpad operand was ready,
       put own(i + 1) into agt_alu's in-order table ahead of finish(i) while
       own(i) and finish(i) were open. own(i + 1) then held the ALU head for a
       memory latency waiting for its streams, with finish(i)'s data landed
       behind it. The budget let its ALU take tasks out of order and missed
       the 21,469 cycles this costs at the measured rates (74.8% to 73.7%).
     - medium (target)
     - agt_ksw issues a pass with streams only once its streams are open
       (rule 8). The budget holds the ALU from a pass's issue to its last
       chunk.
     - test_budget_issue_waits_for_open_streams, and assertions in
       agt_ksw_pass and agt_cmd_seq that a pass is issued only with its
       streams open.
   * - T7
     - Kill while the NTT transforms output m of a digit. The streams of both
       of m's passes opened when that transform started, but agt_ksw issues
       nothing after the kill, so no pass pulls their err vectors or feeds
       their write streams. They never end, the job end waits for its
       streams, and the kill never completes. In the budget's schedule every
       one of the 480 passes has such a window, and together they cover 58%
       of the job.
     - high
     - On a kill or fault agt_ksw asks agt_strm to discard the streams of
       every open pass it has not issued. A discarded stream ends at once
       with ``err``, delivers nothing and drops its partial block. The stream
       interface needs this request.
     - test_budget_streams_open_before_pass_issue (the window exists).
       ksw_kill_transform kills in the inverse and in the forward transforms
       of digit 1, each followed by an exact job of the same context, and
       the agt_ksw_pass unit test abort_discards_unissued.
   * - T8
     - KEYSWITCH jobs of contexts 1 and 2 on both job slots of the small
       build. Job slot 1 opened the read stream of its pass 1 and then, for
       pass 0 granted meanwhile, the read stream of pass 0, 28 slots at cap
       14. Job slot 0's next read stream of cap 14 then waited for room and held
       the opening port, so job slot 1 could not open the write streams that
       its two passes needed to issue. No pass ended and both jobs hung.
     - high
     - agt_ksw_pass opens every stream of one pass before the next pass, and
       agt_cmd_open takes openings only from a job slot with a pass partly
       open. Every cap then belongs to a pass that ends without the port.
     - ksw_digits on the small build. The unit tests
       one_read_passes_every_job_slot, mixed_passes_every_job_slot and
       two_read_passes_every_job_slot (``dv/unit/cmd/test_ksw_open.py``) run
       two (small) or four (full) job slots of agt_ksw_pass through
       agt_cmd_open against a model of the 32 landing slots, and each pass
       must open within 3,000 cycles. All three hang without the fix.
       Assertions in agt_cmd_open and agt_ksw_pass check that one pass at a
       time is partly open.

We also worked through the following and found that they hold. The memory
traffic (817 limb reads and 384 writes, 941,184 and 442,368 cycles) and the
unit totals of the budget at the measured rates (NTT 1,336,276, conversion
992,735 and ALU 1,146,880 cycles, 456.1 M useful products) agree with a
count by hand. With limb loads
ahead of pass streams (rule 5), the load stream's cap of 4 per port keeps it
near 76 bytes per cycle, and with the limits on a port within 32 a pass at the
head of the ALU always gets a slot once the load stream's blocks are unpacked,
so no pass starves. Unclaimed prefetched slots are evicted by any demand miss
and count against no cap, so open passes never wait on slots held by prefetch,
and the ring cannot deadlock because passes open and complete in order. The
budget runs to its end with every buffer and slot returned for every l and α
up to 16 with at most four digits and K = α, α + 1 and 16 at N = 2^12 on both
builds (1,328 shapes), and for l = 48 at N = 2^16 with α = 12, 16, 20, 24 and
48 and K = α or 48, and l = 24 at N = 2^14 in the small build, sliced or not.
The first write of every accumulator limb stores in each digit order, in
sliced digits and in dnum 1, where the first ModDown slice stores -conv
(test_schedule_arithmetic_matches_model with a dirty workspace). Slice offsets
stay inside their records (s + n ≤ 48 < 64), and ``table_idx`` covers the 440
records of the largest table. In place, each ModDown reads source limb i
before it writes destination limb i, and the second ModDown writes limb i only
after the first has read it, since passes open in order. After a kill or an
SLVERR, and with the discard of T7, every issued pass ends with ``err``, the
conversion group in flight finishes, partial write blocks are dropped, and the
next job never reads workspace it has not written. The prefetch efficiency of
key-switching streams against 90% and the added traffic of prefetches evicted
by pass streams were not worked out, because the budget does not model the
prefetcher.

The RTL of the streaming form then went through a review of its own, which
read agt_ksw, agt_ksw_pass, the sequencer's pass and phase logic, the opening
and discard ports of agt_cmd, the read stream engines, pull ports and slot
budget of agt_strm, and the write streams against the Key switching document.
Each suspicion was run as a test at the smallest shape that shows it. It found
the faults V1 and V2 below, both in agt_ksw_pass. V2 is the fault of T8
within one job slot and was mended with it, and V1 was mended after the
review.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - V1
     - Two passes are granted while no other job slot's load stream has a
       task, and agt_strm takes no opening for a while. A load stream of the
       other job slot then gets a task, and only after that are the second
       pass's streams opened. Its read stream still carries a cap of 14 per
       port, where rule 4 gives 10 in the small build and 12 in the full
       build for the moment of the opening. agt_ksw_pass takes the cap when
       it grants the pass. agt_strm then holds the opening back until the
       slots are free, so nothing is over-committed, but the pass waits where
       it should have opened with the smaller cap.
     - low
     - agt_ksw_pass takes a pass's caps from the other job slots' loads
       when it loads the pass's first opening, and keeps them for the pass's
       other read stream.
     - agt_ksw_pass unit test caps_at_the_opening
       (``dv/unit/cmd/test_ksw_pass_review.py``), both builds, which failed
       before the fix.
   * - V2
     - Thread 1's MAC pass has opened its key stream and its accumulator
       stream waits. Thread 0's pass retires and thread 2 gets the freed
       pass, number 0. agt_ksw_pass opens the lowest-numbered pass that has
       streams left, so thread 2's key and write streams open between thread
       1's key and accumulator streams, where passes are meant to open oldest
       first. Both passes then hold part of their caps and neither can issue.
       With KEYSWITCH jobs on both job slots of the small build, four passes
       in this state hold 4 × 7 = 28 slots, no further read stream of 7 fits
       within the 32, and the held opening keeps agt_cmd's opening port
       (agt_hold_mux) on its job slot, so no pass can complete its opening.
       This is one way in which the hang of ksw_digits on the small build
       could arise. A reduced case hangs the same way. The dnum 3 and dnum 4
       jobs of ksw_digits alone on the two job slots, at a fixed latency of
       200 cycles, stop with both in digit 2's DOUT and no transfer at the
       port after about 72,000 cycles. With agt_ksw_pass changed in a copy of
       the RTL to open the remaining streams of a pass it has started before
       any stream of the other pass, the reduced case ended in 152,322 cycles
       (173,234 under random latency). On that copy the small build also
       passed ksw_digits, ksw_levels, ksw_kill_transform and ksw_beside_ntt,
       and agt_ksw_pass passed its unit tests and passes_open_in_thread_order.
     - high
     - The fix of T8. agt_ksw_pass opens every stream of a started pass
       before any stream of the other, so a job slot has at most one pass
       partly open.
     - agt_ksw_pass unit test passes_open_in_thread_order
       (``dv/unit/cmd/test_ksw_pass_review.py``), both builds, which failed
       before the fix, and the tests of T8.

The following held on the small build at N = 2^12. Each case is checked
against the model, and every KEYSWITCH that ends done also with the
decryption check (``dv/tests/test_top_small_ksw_review.py``).

* dnum 1 to 4, one job at a time beside another context's jobs
  (ksw_review_digits_alone).
* Five edge shapes (ksw_review_edge_shapes). They are α = K = 1 with four
  one-limb digits, l = 1, l = 7 of Q = 8 with a one-limb last digit in place
  of ADDR3, α = 4 above l = Q = 3 in place of ADDR2, and Q = 5 with α = 2.
* A table of three limbs at l = Q = K = 16 with dnum 4
  (ksw_review_table_limbs).
* Ring buffers reused within output phases of 10 to 12 threads (l = 10 of
  Q = 12, α = 4, K = 4), while one block of every key limb of component 1 and
  of every workspace limb answers 3,000 cycles late (ksw_review_ring_release,
  rule 3).
* An SLVERR on the accumulator stream of a MAC pass, the pass's second read
  stream, ends the job with READ and that block's address. An ADD of another
  context queued at the error waited 855 cycles beyond its time alone, within
  the 8,448 cycles of four agt_alu tasks at N = 2^14
  (ksw_review_accumulator_error).
* A kill while a MAC pass stalls at the head of agt_alu on an accumulator
  block answered 20,000 cycles late. An ADD of another context queued at the
  kill waited 589 cycles beyond its time alone, and the kill ended 17,219
  cycles after its write, within the stop bound with that latency in its
  memory term (ksw_review_stalled_kill).
* The same KEYSWITCH run twice beside another job slot that keeps loading
  two operands for ADD and MUL jobs, with agt_strm's slot limit assertions
  on (ksw_review_beside_loads).

The first four start each KEYSWITCH on a workspace of random values,
because unwritten test memory reads as zero and would hide a MAC in place of
a first write. The long sliced shape, ksw_sliced_long at N = 2^14 with
l = Q = α = K = 20, whose digit and special limbs both run in two slices,
also passed on the small build (``make ksw-long``). The full build was not
run in this review.

The nine output and four input thread slots of agt_ksw and the sequencer, and
the hold of the last conversion group's transforms, then went through a review
by a reader who had not written them. It read the diff and agt_ksw,
agt_ksw_pass, agt_cmd_seq and its parts, worked buffer reuse, accumulator reads
across digits, rule 7, kills with two phases in flight, sliced shapes, dnum 1
and 4, l < Q, in-place shapes and two jobs at once through the RTL, and ran
its suspicions as agt_ksw unit tests and top-level tests of the small build.
It found no fault in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - W1
     - The plan bench of agt_ksw left the new outputs ``inputs_o`` and
       ``next_late_o`` unconnected, so Verilator stopped on it and the
       mutant rows whose test it is could only end as build errors.
     - medium
     - The bench connects both outputs.
     - test_ksw_plan (small build).
   * - W2
     - Mutant rows M143 and M145 name lines of agt_cmd_seq that the hold
       rewrote, so ``make mutants`` reports them as line-gone and fails.
     - low
     - Both rows left the table, as its rule allows for a line that is gone.
     - ``make mutants``.
   * - W3
     - The Key switching document still gave eight shared thread slots and a
       hold that never waits for unstarted threads.
     - low
     - The sections Buffers, Phase steps and Differences from the streaming
       schedule give the slots and the hold as built.
     - None (document).

These held in the same review: output slot s always uses ring buffer T + F + s
and a thread starts only in an inactive slot, DIN and MIN load only after every
conversion of the phase before has completed, no DOUT or MOUT pass opens while
an older thread runs or an earlier pass is open, the hold excludes special
limbs before MIN and a mixed last group does not deadlock, held threads keep
only an output slot and its buffer, group ids are not reused while an older
group has a conversion pending, and the task tag still fits its 8 bits.

The change of the transform datapath to four limb contexts (agt_ntt and
agt_twid, with one twiddle set per x shared by its blocks) then went through
a review by a reader who had not written it. It worked cases through the RTL
and ran each suspicion as an agt_ntt unit test on both builds.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - N1
     - A kill while agt_ntt holds four limbs of the largest N and one more
       waits in each job slot's task register. The last completion came
       33,065 cycles after the kill in the full build against the 25,344 of
       the stop bound (21,735 against 15,104 small), because the Interface
       specification still counted C_U = 2 limbs for agt_ntt, which now
       holds four.
     - medium
     - The Interface specification counts C_U = 4 limbs for agt_ntt, and the
       NTT rows of its stop bound grow to 2624 to 33856 cycles (full) and
       5440 to 22720 (small). A unit that holds more tasks ahead stops later,
       and the bound says so.
     - agt_ntt unit test stop_bound_limbs_ahead
       (``dv/unit/ntt/test_ntt_review.py``, both builds), which failed
       against the old bound.
   * - N2
     - The port table of the Transform datapath document said one twiddle
       set per block, where one set per x is taken by every block of that
       x through a use count.
     - low
     - The row is reworded.
     - None (document).

These held, each in the same unit bench on both builds with the RTL's
assertions on:

* An N = 2^16 limb (2^14 small) followed by four N = 2^12 limbs of their own
  moduli in both directions, with all four contexts full and the large
  limb's context and table slot reused by the fifth limb, exact against
  galois and completed in task order (large_then_four_small).
* Nine limbs of every N with a slow consumer of completions and contention
  on the scratchpad ports. Every context was reused, the set queue was full
  for thousands of cycles, a set was pushed in the cycle the ring took one,
  and use counts of 255 and 0 occurred (contexts_reused_under_backpressure).
* A reset with four limbs in the datapath and sets queued in the middle of a
  row pass, followed by exact limbs and no completion left from before the
  reset (reset_with_four_limbs).

By reading alone, the set queue and its use-count queue stay in step (the
count is pushed about 10 cycles before its set reaches the head, and one pop
takes both), the largest use count is 255 and fits its 8 bits, a table slot
and a limb context are freed only after their last use, and the small
build's borrowed product lane keeps each square's own modulus. A top-level
kill of an NTT job, the timing of the new selects and the ASAP7 macro builds
of the table RAM and the set queue were not checked in this review.

Directed tests from the ports on both builds at N = 2^12 then found the
faults P1 to P5, each a break of a rule of the Interface specification with
every result still exact, and P6 in the timing constraints. P7 turned up
while the register timing of the Interface specification was measured, P8 in
the port budgets of the submodules, and P9 to P11 in tests written from the
Interface specification and the streaming document.

.. list-table::
   :header-rows: 1
   :widths: 5 30 9 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - P1
     - A TAIL write past the ring's size faults the context with DOORBELL
       and the block keeps the old TAIL, but TAIL reads the refused value,
       because agt_csr stored every accepted TAIL write and agt_cmd_ring
       judged it a cycle later.
     - medium
     - agt_cmd_ring holds the only TAIL, and the register reads it.
     - Top-level tests doorbell_past_ring and doorbell_job_pending (both
       builds). Unit tests tail_after_doorbell_fault (agt_csr) and
       doorbell_overflow (agt_cmd).
   * - P2
     - CTRL.CLEAR_FAULT completing in the cycle of a fault, or one cycle
       after it, leaves the cause recorded with FAULTED clear, and the
       context fetches and runs its next job. agt_cmd_ring and agt_csr
       each let a fault win over a clear of their own cycle, but saw the two
       one cycle apart.
     - high
     - agt_cmd_ring alone decides whether a context is faulted. The
       registers show the cause only while it is, a clear is a request to
       the ring, and a FETCH fault stops fetching in the cycle its event
       is sent.
     - Top-level tests clear_fault_status_b and clear_fault_fetch_error
       (both builds, every offset from 3 cycles before to 5 after). Unit
       tests clear_meets_fault (agt_csr) and clear_meets_context_fault
       (agt_cmd).
   * - P3
     - A job faulted by a read error writes its status while prefetch bursts
       of its operand are still answering, because the sequencer ended an
       aborted job once its tasks were done and could not see bursts in
       agt_strm's read ports.
     - high
     - An aborted job ends only once agt_strm holds no landing slot of it,
       queued addresses included. A normal end does not wait, since landed
       unclaimed prefetches stay until it.
     - Top-level tests read_error_drain, kill_drain, kill_reads_in_flight
       and kill_between_streams. Unit tests abort_waits_for_reads
       (agt_cmd) and read_error_busy (agt_strm). An assertion in
       agt_cmd_seq.
   * - P4
     - Read addresses queued in a read port before a kill are issued after
       it, and a queued prefetch of a block is issued while the block's own
       write waits for its B. Nothing after lookup reached the queue.
     - high
     - The read port keeps its own queue of four addresses. The head is
       withdrawn once its job is aborted or its slot dropped, and waits
       while a write of its block issued after its lookup has no B. An
       address already valid on AR is held.
     - Top-level tests kill_in_ar_stall, ksw_kill_ar_stall and
       keyswitch_port_stall, and the AXI order monitor in every top-level test. agt_strm unit tests T9 to
       T11 and the read port's proof.
   * - P5
     - A BCONV factor at or above its modulus faults the job with FIELD, but
       the group's products are formed and summed first, so the reduction's
       bound assertion fires.
     - medium
     - The MAC array clears a faulted group's factors, and the write buffer
       drops its rows.
     - Unit test factor_faults (agt_bconv, both builds). Top-level test
       bconv_factor_field.
   * - P6
     - Every unit port had 500 ps on the far side, but several handshakes
       are combinational from valid to ready (agt_spad's grants, the task
       intake of agt_bconv, agt_perm's slot return), so no run could fail
       on them.
     - medium
     - Budget files split the period across each combinational handshake
       on both sides (Synthesis and timing, section Combinational
       handshakes), and ``make comb-ports`` lists every combinational path
       between ports.
     - ``make comb-ports`` and the synthesis runs of the budgeted designs.
   * - P7
     - A COMPLETIONS read placed 0 or 1 cycles after the B of a context's
       first job returned an unwritten word of the count RAM.
     - medium
     - A context register read waits out the cycle in which the count is
       written.
     - Unit test completions_read_after_event (agt_csr). Top-level test
       first_completion_read.
   * - P8
     - With true budgets on the submodules, four chains crossing submodules
       in one cycle did not fit 2.5 ns before placement: the stream unit's
       opening room through the engine cap sum (-41.7 ps), the read port's
       lookup behind a write's AW (-164 ps), the key-switch thread pick
       (-262 ps) and the partial-open flag into the opening mux (-146 ps).
       After clock tree synthesis every output also lost the insertion
       delay. The twiddle unit's seed and derivation operands fed the
       Barrett lanes' first multiply within the cycle, and missed the lane's
       need by up to 295 ps (seed) and 759 ps (derivation), because
       agt_twid timed the lanes as register shells.
     - medium
     - The cap sum lands in a register plus the cap opened in the cycle
       before, lookup holds in an AW's cycle, the thread pick works by ring
       groups, and the partial flag is registered from the next state (the
       last two cycle-identical, checked by assertions). Output delays are
       counted from a register's clock pin like the inputs. Every twiddle
       lane takes its operands, valid bit, side-band and slot from a
       register in agt_twid, and set assembly waits the extra cycle.
     - agt_strm_share unit test (both builds), the read port proof, agt_strm
       unit tests, the agt_cmd and key-switch unit tests, and ``syn/run.sh``
       on each design. For the twiddle lanes, the agt_ntt unit tests (both
       builds), ``make ntt-rate``, and ``syn/run.sh`` on agt_twid_seed and
       agt_twid_derive in both builds.
   * - P9
     - A table value at or above its modulus in a record that the Interface
       leaves unchecked (BCONV record 0, and the KEYSWITCH records other
       than the conversion factors) reached the element-wise lanes' Barrett
       multipliers, whose assertion on reduced operands stopped every
       simulation of that allowed case.
     - low
     - agt_mulred checks its operands only where the instance sets
       CHECK_OPERANDS, which agt_alu_lanes clears, and the lanes check their
       own operands only for subops whose table constants are reduced. The
       results bound stays for reduced operands.
     - bconv_record_zero and ksw_unchecked_records on both builds (the full
       build's in ``make rules-long``), and the agt_alu and agt_ntt unit
       tests.
   * - P10
     - The streaming document said that at most one write of a block is
       outstanding. The write port issues a STORE's write and a status write
       into the same descriptor line without waiting, so two writes of one
       block with different AWIDs can be outstanding.
     - low
     - The document now says so. The read port waits for both B responses.
       The order in which the memory applies the two is left open (a known
       issue).
     - read_waits_for_two_writes in the agt_strm unit bench (both builds).
   * - P11
     - The Interface did not say in which cycle a global register write
       meets an event, so a clearing write of an ECC count that dropped the
       word of its own cycle passed every test (mutant M233).
     - low
     - The Concurrency table gives the outcome: the event is kept, and a
       global write meets the events sampled at the edge that raises PREADY.
     - ecc_count_meets_clear in the agt_csr unit bench (both builds), and
       ecc_clear_meets_pair at the top level.
