Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan against the
requirements added the cases marked B. Each fault below was fixed in the plan
and then in the specification, or is listed with the reason there is no fix.
The last column names the test or run that covers the case, or says that the
part concerned is not built.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With an empty FTQ, fetch has already taken the two blocks after one
       whose F2 finds a taken jump known only to the BTB. Pulling back only
       the enqueue pointer lets those blocks reach rename and loses the
       target.
     - high
     - An override is a redirect for fetch as well. The fetch pointer is
       pulled back and every stage holding a younger block drops it.
     - ``test-bpu`` (override_timing), ``test-top`` (rate_jchain8,
       rate_jchain128), FTQ order checker in every top-level test
   * - 2
     - A not-taken branch unknown to the micro-BTB shifts no history bit at
       F0 while F2 agrees on end and target, so the speculative history
       stays one bit short.
     - high
     - F2 also overrides when the history bits differ. Micro-BTB entries
       carry the number of conditional branches and are refreshed when the
       branch kinds change.
     - ``test-bpu``, fold checker of ``hf_ghist`` bound in the top-level
       tests, TAGE model monitor in the top-level tests, ``test-tage``
   * - 3
     - A loop block cached in the micro-op cache up to its taken branch is
       hit on the exit iteration, and the instructions after the branch are
       never delivered.
     - high
     - Micro-op cache lines keep start and end offsets, and a hit needs the
       same start and an end at or beyond the FTQ end.
     - ``test-top`` (uc_loop_exit, both directions; loop_exit_iteration
       cover point of the kernel_* tests)
   * - 4
     - A flush after a not-taken branch in the same block restores a
       commit copy that lacks that branch's bit.
     - high
     - Flushes are raised only when older blocks have committed, and the
       commit copy is restored with the block's bits before the flush point.
     - ``test-ghist`` (flush_restart), ``test-top`` (inject_branchy,
       inject_dispatch), fold checker
   * - 5
     - Straight-line code reads about 2.5 data ways per block because a
       sequential block entering a new line has no predicted way.
     - high
     - A next-line way table in flops, read in IF0.
     - ``test-top`` data-way figure (see the README)
   * - 6
     - A 32-bit instruction straddling two blocks that take different paths
       hangs, starts predecode inside an instruction, or reports a fault
       after the instruction instead of at it.
     - high
     - The instruction belongs to the block where it starts; predecode holds
       the block until the next window arrives; a fault on the second half
       is reported at the instruction with ``tval_next``.
     - ``test-dec`` (straddles, fault on a straddle), ``test-top``
       (bare_rvc_edge, sv39_rvc_edge, decerr_rvc_edge, uc_straddle for the
       four path combinations, uc_straddle_axierr and uc_straddle_ptwpf_sv39
       for an error and a page fault on the second half)
   * - 7
     - A ``fence.i`` while old code sits in decode and in a miss buffer lets
       that code fill caches after the invalidate.
     - high
     - A fence first empties fetch and decode and holds fetch, then
       invalidates and marks busy miss buffers no-fill.
     - ``test-fetch`` (fence_nofill), ``test-icache`` (fence),
       ``test-top`` (fence_branchy, sfence_sv39_pages)
   * - 8
     - A predictor flush with blocks in flight lets their updates write the
       cleared arrays, and a redirect after reset restores an unwritten
       checkpoint.
     - medium
     - A flush is taken at a flush redirect, untrained entries are dropped,
       and fetch restarts as after a restart redirect.
     - ``test-bpu`` (pred_flush, pred_flush_kept, reset_sweep_restart),
       ``test-top`` (pflush_branchy)
   * - 9
     - Reset while a burst and a walk are outstanding lets the old responses
       reach the new requests.
     - medium
     - The AXI slave, the walker and the backend share the reset.
     - ``test-top`` (reset_bare_pages, reset_sv39_pages), ``test-env``
       (reset_drop), ``test-icache`` and ``test-itlb`` (reset)
   * - 10
     - Full micro-op cache tags compared in IF0 do not fit in flops, and a
       macro read would break the icache gating or the latency budget.
     - medium
     - Partial tags in flops in IF0, the full tag in the data line checked
       in IF2.
     - ``test-top`` (uc_alias)
   * - 11
     - The checkpoint store is a macro, so the repaired history is ready two
       cycles after a redirect and both latency budgets miss by one.
     - high
     - The first block after a redirect starts fetch from the micro-BTB and
       its table reads start one cycle later.
     - ``test-bpu`` (backend_redirect_timing), ``test-top`` latency figures
   * - 12
     - A redirect to a 32-bit instruction in the last parcel of its window
       needs the next window, so its first micro-op reaches rename in
       cycle 8.
     - low
     - None; 8 is within the budget.
     - ``test-top`` (lat_ic_straddle)
   * - 13
     - F2 fits the clock only if the corrector's threshold compares run in
       parallel with the tag compares.
     - low
     - The corrector sums both outcomes in F1 and registers their
       magnitudes, so F2 has only the two threshold compares, beside the tag
       compares, and a final multiplexer.
     - Not run: ``make synth`` has not timed ``hf_tage`` with the corrector
   * - B1
     - After a redirect the first block can reach rename before F2 has fixed
       its end, and the instructions past a branch that F2 predicts taken
       reach rename.
     - high
     - Micro-ops of a block enter decode only after F2 has written the
       block, and those past the final end are dropped there.
     - ``test-dec`` (tb_pdec, sequential blocks finalized late), ``test-top``
       (lat_ic_straddle)
   * - B2
     - A taken prediction on an instruction that is not a control transfer
       (another process's BTB entry, or an alias) is never corrected.
     - high
     - Predecode redirects when the predicted exit is not a control
       transfer ending at the block end, and training rewrites the BTB entry.
     - ``test-dec`` (early redirect for a bogus exit), ``test-top``
       (uc_bogus_exit, through BTB aliases)
   * - B3
     - The second half of a taken 32-bit branch in the last parcel of its
       window lies in no fetch block.
     - high
     - Such a branch is predicted by the block that starts in the next
       window, as a one-parcel transfer at its parcel 0 (rows R1, R4 and
       R6).
     - ``test-top`` (bare_rvc_edge, straddle_loop)
   * - B4
     - A predictor flush waiting for an empty FTQ may never start, or clears
       the history before the flushed block commits.
     - high
     - The flush waits for the next flush redirect and the commit of its
       named block, then sweeps and restarts at the saved target.
     - ``test-bpu`` (pred_flush_kept), ``test-top`` (pflush_branchy)
   * - B5
     - Blocks delivered from the micro-op cache leave stale branch positions
       in a reused FTQ entry.
     - high
     - Lines store their branch positions and kinds and write them to the
       FTQ on delivery.
     - ``test-top`` (uc_ftq_reuse), BTB training monitor in every top-level
       test

Redirect timing and straddling exits
------------------------------------

The change that lets the first block after a redirect read the predictor
tables in its allocation cycle, the ordering of early redirects, the
invalid-address check at every block start and the block formation for a
taken 32-bit transfer that straddles two windows was reviewed before its RTL
by a reviewer with no part in it, who had the requirements, the plan and the
changed plan. The cases below are the faults it showed. The straddling-exit
part was built later, to the fixes recorded in rows R1, R4 and R6.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A loop whose back edge is a 32-bit branch at parcel 15 is held in
       the micro-op cache. No stitching happens, so the branch's micro-op
       leaves without its predicted-taken flag and the next block's
       parcel-0 checks have no first half to work from, so every
       iteration mispredicts.
     - high
     - The line that ends with a first half keeps the straddler's micro-op,
       whose kind, compressed flag and immediate give its kind, length and
       direct target. The block waits in the delivery stage for the next
       block's final prediction, checks it at parcel 0 and sets
       ``pred_taken`` from it, and the next block reports the transfer at
       parcel 0 on either path.
     - ``test-top`` (straddle_loop, straddle_loop_progs)
   * - R2
     - A table-read hold puts a block's F2 after its IF3. Predecode checks
       the micro-BTB prediction and its early redirect undoes the correct
       F2 prediction, so predictions depend on write-queue timing.
     - high
     - Predecode accepts a block only once its FTQ entry is final, and
       hf_bpu takes an early redirect only for a final block.
     - ``test-bpu`` (early_wait tests, an early redirect of a block in
       F1), ``test-dec`` (tb_pdec with late F2 writes)
   * - R3
     - A full write queue holds the first block after a redirect, so a
       window-end 32-bit target reaches rename in cycle 9.
     - medium
     - No training update is offered in a redirect or override cycle or
       the cycle after it, and only to a queue with room. Superseded by
       the separate write ports of Training writes beside prediction
       reads: no read is held and training is offered in every cycle.
     - ``test-top`` (lat_ic_straddle)
   * - R4
     - A 32-bit instruction at the last parcel below an invalid address
       leaves its second half in an invalid block, so the stitch waits
       forever or a fault is reported where no instruction starts.
     - medium
     - An invalid block delivers no micro-op of its own after a block that
       ends with a first half, and the straddling instruction becomes a
       second-half fault with ``tval_next``.
     - ``test-top`` (runoff_straddle_bare, runoff_straddle_sv39)
   * - R5
     - Under Sv48 a fault at 2^47 carries pc bits 47:0, which sign-extend to
       the wrong address, and a direct jump whose target crosses 2^47 is
       fetched at the sign-extended address.
     - low
     - A block start formed by an adder carries a 48-bit overflow flag,
       formed from bit 47 of the base and bits 47:46 of the result, to the
       start check. The FTQ keeps it per block, and a fetch-fault micro-op
       carries address bits 63:48 in ``imm[15:0]``. Indirect and return
       targets stay 48-bit predictions.
     - ``test-bpu`` (bad_sequential_sv48, crossing_jump_up,
       crossing_jump_down, wrapping_jump_down, wrapping_jump_up,
       backend_target_overflow, early_redirect_overflow, reset_pc_*),
       ``test-dec`` (tb_decode fault addresses), ``test-top`` (runoff_sv48,
       crossjump_up_sv48, crossjump_down_sv48, directjump_sv48, wrap_sv48)
   * - R6
     - A mispredict of a straddling transfer names the earlier block, but
       the plan rewrites the next one, and the specification does not say
       so or how the backend commits a block without micro-ops.
     - low
     - The specification states the remap, the rewritten block, its
       one-parcel exit and the commit of a block without micro-ops. hf_bpu
       applies the mispredict to the next block when that FTQ entry is
       allocated and starts at parcel 0.
     - ``test-top`` (straddle_loop, straddle_loop_progs, bare_loop_straddle,
       sv39_loop_straddle)

Block formation
---------------

The change that gives every block start its own BTB entry and cuts a block
after its second transfer was reviewed before and during its RTL by a
reviewer with no part in it, who had the requirements, the plan, the changed
plan and the specification. The cases below are the faults it showed,
merged over three readings of the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A loop block whose line is filled with a shorter end than a later
       run through the icache is reported by the micro-op cache with fewer
       transfers, so its BTB entry flips between the two paths, and a fill
       that the specification lets be skipped changes the predictions.
     - high
     - Training reads only what lies between the block's start and its
       final end: reported transfers up to the end, old slots after it,
       and a cut learnt from the block's own exit. Both paths report the
       same transfers there.
     - BTB and training monitors of ``test-top``, once their models follow
       the changed specification
   * - B2
     - The BTB models build the predecode report from committed
       instructions and keep the per-window set and merge rule, so they
       cannot form the new entry.
     - medium
     - The specification gives the set, hit rule, entry, training and port
       rules. Because of B1 the commit stream is enough for a model.
     - Model updates of ``test-btb``, ``test-bpu`` and the top-level monitors
   * - B3
     - A window whose later branches are never taken is split into more
       blocks than before, so a loop iteration takes more blocks, FTQ
       entries and commits with no mispredict removed.
     - medium
     - A block is cut only after it has been seen to exit at a transfer
       after its second, and a run to parcel 15 not taken clears the cut.
     - ``test-top`` (rate and branch-kernel runs)
   * - B4
     - After code is rewritten, an entry that names transfers where there
       are none, or a cut inside an instruction, is never written again,
       so each pass pays an early redirect or shifts history bits for
       instructions that are not branches.
     - medium
     - A not-taken block with no reported transfer that hit an entry with a
       slot at or before its end clears that entry. A bad cut runs the
       block to parcel 15, which clears the cut at training.
     - ``test-top`` (smc_btb_bare, smc_btb_sv39)
   * - B5
     - A loop branch that is slot 1 of one block and slot 0 of another
       block of its window trains two loop-predictor entries, and neither
       reaches full confidence.
     - medium
     - Loop entries are keyed by the branch address (the window and the
       slot's parcel offset), every hit slot among a block's history bits
       steps its own entry, and the checkpoint keeps one record per slot.
     - ``test-pred-units`` (tb_hf_tage_loop, a loop branch in slot 1 of one
       block and slot 0 of two others), loop monitor in every top-level test
   * - B6
     - A not-taken block cut before a 32-bit instruction at parcel 15 waits
       in predecode for a second half that belongs to the next block, which
       costs the redirect latency budget.
     - low
     - Such a block never waits. The specification says so and predecode
       implements it.
     - ``test-dec`` (tb_pdec, a cut block before a straddle)
   * - B7
     - A bad cut rewritten to run to parcel 15 could skip the jump check
       for transfers after the cut.
     - low
     - The jump rule then uses parcel 15 as the end, in the specification
       and in predecode.
     - ``test-dec`` (tb_pdec, a cut end inside an instruction and a jump
       after a cut end)
   * - B8
     - The fall-through was formed after the direction, ahead of a target
       compare that now runs for every block at F2.
     - low
     - The not-taken end and fall-through are formed from the BTB response
       alone, beside the direction, and the direction only selects.
     - Not timed: the two runs of ``make synth-hf_ifu`` were made before
       this change was merged
   * - B9
     - The plan gave the entry width as 139 and 143 bits.
     - low
     - Corrected: 135 bits before the change, 140 after. One macro column
       still holds it.
     - Not applicable

Fetch and decode stages in a redirect cycle
-------------------------------------------

The change that lets the micro-op cache delivery stage, predecode and the
instruction buffer go on in a redirect cycle that keeps their blocks was
reviewed before it was merged by a reviewer with no part in it, who had the
requirements, the plan, the changed plan and the RTL diff. The RTL had been
written beside the review, and both faults were fixed before the merge.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A loop block whose line ends with the first half of a 32-bit
       instruction is popped from the micro-op cache in the cycle of an
       override that turns its exit from taken to not taken. The record of
       the last delivered block keeps the fetch-time direction, so the next
       block is not told to skip the second half, and predecode decodes it
       as an instruction.
     - high
     - The record is written from the final prediction: the block dangles
       only when its final end is parcel 15, and only a redirect that
       drops the block clears the record.
     - ``test-top`` (straddle_loop, straddle_loop_progs, uc_straddle); no
       directed test of the override cycle yet
   * - F2
     - The first block after a redirect hits the micro-op cache with a cold
       micro-BTB entry and a taken exit before parcel 15. The delivery check
       compares the final end with the end fetch saw, fails, and the block
       is fetched again through the icache, so the first micro-op reaches
       rename in cycle 10 or 11.
     - medium
     - IF2 also forms the targets of the line's first two control
       transfers, and the delivery stage accepts a taken final end at either
       of them.
     - ``test-top`` (lat_uc_cold_ubtb)

Registered backend redirect
---------------------------

Synthesis of the whole design shows the backend redirect input passing
through hf_bpu_redirect, hf_ftq and hf_bpu_redirect again before it fans out
to every unit in its arrival cycle (``doc/synthesis.rst``). A plan to
register the redirect and act on the register in the next cycle was read by
a reviewer with no part in it, first as an outline (S1) and then as an
implementation plan (RR1 to RR4). The change is built. The whole-design
synthesis has not been repeated on it.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The plan does not say which stages act on the registered redirect.
       If the micro-op queue flushed one cycle late, rename would accept
       micro-ops of discarded blocks in cycle 1 while the queue still
       holds eight micro-ops of younger blocks.
     - medium
     - A backend redirect always drops every block in fetch, predecode,
       decode, the delivery stage and the queue, so those stages flush on
       the port's valid alone, with no pointer compare and no FTQ read.
       Only the FTQ rewrite, history, return stack, loop predictor and F0
       take the registered fields in cycle 1, and the target enters F0 and
       IF0 from the register in that cycle.
     - ``test-bpu`` (backend_redirect_timing), ``test-top`` (lat_ic_straddle,
       lat_uc_straddle, inject and ooo tests), queue and scoreboard checks
   * - RR1
     - The FTQ still presents a block in the arrival cycle, because it is
       rewound only in cycle 1. When fetch trails the FTQ, fetch takes a
       discarded block after the drop, and its micro-ops reach rename ahead
       of the first correct block.
     - high
     - Fetch takes nothing from the FTQ while the drop broadcast drops
       everything, so the fetch pointer does not move in the arrival cycle.
     - ``test-top`` (lat_ic_straddle failed without the fix, inject and
       stall tests), checker rule a_no_take_on_backend_redirect
   * - RR2
     - With a full FTQ, the registered rewind leaves the enqueue register
       full in cycle 1, so the first block allocates in cycle 2 and misses
       the latency budget.
     - medium
     - The FTQ's full test and its backend lookup use the enqueue pointer
       after the registered rewind.
     - ``test-ftq`` (full_backend, fails without the fix), FTQ checker
       alloc_ready rule
   * - RR3
     - The plan's latency table counts rename one cycle late and omits the
       redirect to a 32-bit instruction at the end of a window, which has
       no slack.
     - low
     - The table uses the architecture's count: 5 on a micro-op cache hit,
       7 on an icache hit, 8 for the window-end case.
     - ``test-top`` (lat_ic_straddle 8 of 8 at the window end,
       lat_uc_straddle)
   * - RR4
     - The plan gives F0's address to both the port and an early redirect
       or override of the same cycle, so the first block could start at the
       early redirect's target.
     - low
     - In the arrival cycle F0 takes the port ahead of an early redirect or
       override for its address, mode and allocation.
     - ``test-bpu`` (backend_with_early)

Way prediction after a redirect
-------------------------------

A stale entry of the set way table made the first block after a redirect
replay its data read, and the replay cost two cycles, so a redirect took up
to 12 cycles to rename on an icache hit. The change reads all four data ways
for the first block after a redirect that gets no way from the FTQ and for
its sequential successor, passes a block's hit way to same-line successors,
and re-reads a wrong way in the compare cycle. The plan and the RTL were read
by a reviewer with no part in them, and every fault below was fixed before
the merge.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WP1
     - After a backend redirect into eight straight-line windows, every
       block passed the four-way read on to its successor, because the
       flag was reloaded on each allocation and the first block's hit
       never matched the recorded pointer. Eight blocks read 32 ways.
     - high
     - Only the first block sets the successor flag, and its hit clears
       the flag also in a cycle that allocates a block.
     - ``test-top`` (data-way reads per block over the program set,
       lat_way_stale)
   * - WP2
     - While fetch lags behind a refill, an override marks the next block
       dequeued as the first after the redirect. An older queued block
       then reads four ways and the override's own first block reads one.
     - medium
     - The first block is named by its FTQ age, so older blocks dequeued
       after the redirect keep the normal way sources.
     - Not covered by a directed test (README known issues)
   * - WP3
     - The rule that keeps a block out of the micro-op cache behind an
       icache block ending at the window end passed itself on to every
       following sequential window up to the next taken block.
     - medium
     - A block sent past the micro-op cache does not pass the rule on.
     - ``test-top`` (kernel_lp_* shares, lat_way_stale_uc)
   * - WP4
     - The re-read of a wrong way in the compare cycle enabled one data
       array without counting it in counter 9 or 11, so the data-way
       figure undercounted real reads.
     - low
     - A re-read counts as one data-way read in counter 11.
     - ``test-top`` (data-way reads per block), icache checker
       a_reread_one_way
   * - WP5
     - After an override dropped the block that a first block would
       inherit its way from, the first block took the dropped block's way
       in another set instead of reading four ways.
     - low
     - A discarded block ends the sequential relation, and the first block
       after a redirect inherits no way.
     - Not covered by a directed test (README known issues)

Decode restaging
----------------

The change that lets a redirect act on the instruction buffer, the D1 lanes
and the micro-op queue only by clearing valid bits, and that takes the FTQ
read out of D0, was read as a plan by a reviewer with no part in it, who
worked the cases below through it without simulating. The plan was revised
for each fault before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T4
     - The first block after a backend redirect is overridden at F2 and
       written into the instruction buffer in the override cycle. A rule
       that cleared every entry written in a redirect cycle would lose it,
       and the machine would wait for it forever.
     - high
     - An entry written in a redirect cycle is cleared only when the
       redirect drops its pointer.
     - Checker a_kept_load of the predecode record (see case D1) in every
       top-level test, ``test-dec``; no directed test of the case (README
       known issues)
   * - T5
     - A 32-bit branch at parcel 15 that the next block predicts taken at
       its parcel 0 would leave decode not taken if the exit mark used only
       the block's own direction and end.
     - high
     - The entry keeps its straddle-taken flag, and the exit mark of a
       32-bit instruction at parcel 15 takes it, with the fault term.
     - ``test-top`` (straddle_loop, lat_ic_straddle)
   * - T6
     - D0 and the buffer write read the final end from the FTQ by a pointer
       formed in the buffer, a path through three units in one cycle.
     - medium
     - Predecode passes every block with its final end and direction
       (``pd_end``, ``pd_taken``), and the buffer reads nothing from the
       FTQ.
     - ``test-dec``, ``test-top`` (lat_ic_straddle); the timing of D0 is
       not yet measured (README known issues)
   * - T7
     - Instruction ranks formed at the buffer write would sit behind the
       boundary chain of predecode.
     - medium
     - No rank is formed at the write. D0 forms the ranks from registered
       starts, the registered end and the issued-parcel mask.
     - ``test-dec``, ``test-top``; the timing of D0 is not yet measured
       (README known issues)

Predecode record register
-------------------------

The change that passes every block from a record register of predecode,
which D0 reads as the youngest block of a three-entry instruction buffer,
was read as a plan by a reviewer with no part in it, who worked the
occupancy states, the D0 sources, the backend-redirect and straddle
timelines, overrides and early redirects naming the record, and fences
through it without simulating. One fault was found and fixed before the RTL
was written.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The checker that covers T4 watched the buffer write in the cycle of
       a redirect that keeps its block. With the record, that block loads
       the record in the redirect cycle and reaches the buffer later, so the
       check could no longer fire for T4, and a record lost to a keeping
       redirect would show only as a hang.
     - low
     - ``a_kept_load`` in the predecode checker requires a record loaded in
       such a cycle to be valid with the same pointer in the next cycle, and
       ``a_named_record_held`` in the decode checker requires a record that
       is D0's head and is named by a keeping redirect to issue nothing in
       that cycle and to move into the buffer.
     - Both checkers in every top-level test and ``test-dec``, each
       printing how often it fired

Registered fetch head
---------------------

The plan presented the FTQ head to IF0 from a register and issued the first
block after a backend redirect from a register that captures the port's
target. It was read by a reviewer with no part in it. The faults below were
found in the plan, and the plan was not built, so IF0 still takes the FTQ
head with the bypass from allocation.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T8
     - With the first block issued from a restart register and the second
       block taken from the head register one cycle after its allocation, a
       redirect to a 32-bit instruction at parcel 15 stitches one cycle
       later and reaches rename one cycle past the 8-cycle target.
     - high
     - The second block after a backend redirect must be issued the same
       way (next window of the restart target, matched against the head in
       its IF1 cycle).
     - Not built (README known issues)
   * - T9
     - A restart lookup with no end hits a micro-op cache line that ends
       before the final end (micro-BTB miss, line filled on a taken pass),
       and the delivery stage fails the block, which then reaches rename in
       cycle 11 instead of 7.
     - high
     - The restart block compares the hit way's end with the head's end in
       IF1 and goes through the icache when the line does not cover it,
       with a stated exception to the power rules.
     - Not built (README known issues)
   * - T10
     - The plan's redirect timeline counted the cycle of the first micro-op
       at rename one later than the architecture's count.
     - low
     - Cycle 0 is the cycle the redirect is valid and the count ends in the
       cycle the micro-op is shown to rename. The timelines in the
       architecture use this count.
     - ``test-top`` (lat_ic_straddle, lat_uc_straddle)

Registered fetch head, corrected plan
-------------------------------------

The corrected plan issues the first two blocks after a backend redirect from
the port's target and its next window, matches each against the FTQ head
register in its IF1 cycle, and compares the hit line's end there. It was read
by a reviewer with no part in it, who found the faults below in two readings,
and the plan was corrected for them. The corrected plan needs changes in the fetch buffer,
IF2, the micro-op cache lookup and the power checker besides the FTQ and IF0
selection, and it has not been built, so IF0 still takes the FTQ head with
the bypass from allocation.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - The ITLB, icache and micro-op cache read enables of a restart block
       in IF1 were formed from the head register of ``hf_ftq`` (start
       compare and end compare), so they were functions of another unit's
       outputs, and the path from the head register through IF1 into the
       ITLB answer and the IF2 registers spans three and four units.
     - medium
     - A restart block reads the ITLB and the icache whatever its lookup
       found, and also the hit micro-op cache ways, as a stated exception to
       the power rule limited to the two restart blocks. The match and the
       end compare are registered into IF2, which chooses the result. The
       match has no drop term, because no redirect other than a new port
       valid can drop N in cycle 2 or N+1 in cycle 3.
     - Not built (README known issues)
   * - Q2
     - Build E: the plan gave no loop-buffer rule for a restart block, which
       has no FTQ end, direction or target in its IF0 cycle, and wrote the
       next window with P's 32-byte window.
     - low
     - A restart block never hits the loop buffer and leaves its supply
       state as an IF0 miss does. The next window uses the window size of
       the build.
     - Not built (README known issues)
   * - Q3
     - The table of a backend redirect to a line that ends at a jump (fetch
       units, Lines that end at a jump) changes, because the target block
       of the early redirect enters IF0 one cycle after its allocation and
       reaches rename in cycle 11 instead of 10.
     - low
     - The plan states the new figure. No target of the requirements
       covers this sequence.
     - Not built (README known issues)
   * - Q4
     - The take of the head by a restart match compared ``fq_start_pc``
       and ``fq_valid`` in ``hf_fetch_issue`` and advanced the FTQ's fetch
       pointer in the same cycle, a path from an ``hf_fetch`` input to an
       ``hf_fetch`` output.
     - medium
     - ``hf_ftq`` forms the match from its own registers (head loaded from
       the allocation fields in the cycle of the registered backend
       broadcast, and for R2 the allocation at the next window) and
       registers it with the head. Fetch sends only a flop that a restart
       block is in IF1 and reads the registered flag.
     - Not built (README known issues)

FTQ views and prefetch offer
----------------------------

The FTQ presents training and commit from registered views, keeps the
straddle transfers in flops, and forms the prefetch offer from registered
pointers, so the offer is presented one cycle later after a redirect than
before. This moves work between cycles at the port to ``hf_prefetch``, and
the text was read by a reviewer with no part in it after the RTL had been
built. The reviewer worked through steady-state offers, an early redirect or
override that keeps the offered block, a backend redirect, back-to-back
commits, a commit held for the rewrite of the same cycle, a flush with the
commit of the flushed block, and the writes that can reach an entry waiting
for training, and found no fault. ``make test-ftq``, ``prefetch_on``,
``prefetch_off`` and ``lat_ic_full`` cover these cases.

Micro-op cache lines cut at a jump
----------------------------------

A micro-op cache line that ends at an unconditional direct jump or call
inside the predicted block is delivered from the micro-op cache, the block
ends at the jump, and the delivery stage raises the early redirect with the
same retraining as predecode. The plan was read by a reviewer with no part
in it before its RTL. T11 was avoided by leaving out the straddling jump, and
T12 is listed in the README known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T11
     - A line that keeps a straddling ``JAL`` redirects the next block B
       from the delivery stage while predecode takes B in the same cycle
       with its old prediction, so predecode raises a second early
       redirect for B one cycle later.
     - medium
     - Straddling jumps are not cut by the delivery stage. Such a line
       fails unless B ends at parcel 0 taken, as before, and predecode
       raises the one early redirect.
     - The part concerned is not built
   * - T12
     - The two early-redirect sources are merged by a multiplexer in
       ``hf_ifu``, a third unit on the path to ``hf_bpu_redirect``.
     - low
     - Not changed. ``hf_bpu`` keeps one early-redirect input, and the
       select is the delivery stage's valid flop, as for the two
       write-back ports.
     - Not checked by a unit run (README known issues)
   * - T13
     - The timeline of a line cut at its jump allocated the target block
       in the broadcast cycle of the early redirect.
     - low
     - F0 allocates nothing in an early-redirect cycle, so the target is
       allocated in cycle 6 and reaches rename in cycle 10. The latency
       tests measure the first micro-op of the redirected block, at
       rename in cycle 5.
     - ``test-top`` (lat_uc_hit, lat_uc_straddle, lat_uc_cold_ubtb)

Prediction side timing and the return stack
-------------------------------------------

A plan for the unit timing budget moved the micro-BTB's history bits into a
register of ``hf_ghist``, split the return-stack repair from its top search,
let a micro-BTB return take the return-stack top at F0 and let training go
on in the arrival cycle of a backend or predecode redirect. It also gave an
empty return stack its prediction. The plan was read by a reviewer with no
part in it, who worked the cases below through it without simulation. The
history register, the split repair, the live count and training in the
arrival cycle showed no fault. Every fault below is fixed in the RTL. PT2
was fixed later by the FTQ reserve (section FTQ reserve).

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT1
     - A loop calls a one-block leaf from one place. F0 looks the return up
       while the call is in F1, so the stack top lacks its push, and F2
       overrides every iteration, where the entry's stored target was
       right. The same happens to a return right after another return.
     - high
     - F0 takes the stack top only when no block issued in the two cycles
       before was predicted by F0 as a call or return, and otherwise the
       entry's target.
     - ``test-bpu`` (return_leaf, return_micro_btb)
   * - PT2
     - Training in the arrival cycle does not help ``lat_ic_full``: the
       backend has held retirement, so no committed block is left to train
       at the arrival. The oldest block commits in cycle 0, can train from
       cycle 1 only, which was quiet, and N+1 was allocated in cycle 3.
     - high
     - Training is offered in every cycle since the separate write ports
       of section Training writes beside prediction reads, and the FTQ
       keeps two entries in reserve for N and N+1 (section FTQ reserve),
       so neither waits for a commit.
     - ``test-ftq`` (reserve), ``test-top`` (lat_ic_full,
       lat_ic_full_straddle)
   * - PT3
     - A mispredict redirects to a block ending in a return that hits the
       micro-BTB. The top register still holds the wrong-path top in
       cycles 1 and 2, so F0 of the first two blocks takes it and F2
       overrides.
     - medium
     - F0 keeps the entry's target in the two cycles after a backend or
       predecode redirect.
     - Not covered by a directed test
   * - PT4
     - The interface specification described the micro-BTB return flag as
       the block containing a return, while F0 now acts on it as a return
       exit.
     - low
     - The flag is specified as the block's exit being a ``RET``, which is
       what F2 writes.
     - Interface specification, section Micro-BTB

ITLB answer registers
---------------------

A plan moved the registers that hold the ITLB's answer from ``hf_fetch`` and
``hf_prefetch`` into ``hf_itlb``, so that the lookup is no longer a path from
an input to an output. It was read by a reviewer with no part in it (T18,
T19) and, after its revision, by a second one (T23, T24). It was built
together with the change in the next section, which also registers the walk
report of ``hf_itlb``, so the fixes of T18 and T23 below are the ones built.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T18
     - With the ITLB answer registered, a probe that misses in the cycle of
       a walk response for its page parks in P2, where the response is no
       longer seen, and prefetch stops until the next walk or redirect.
     - medium
     - ``hf_itlb`` reports a walk response on ``wk_done`` one cycle after
       it arrives, so a response in the P1 cycle is seen in P2, and a
       ``wk_done`` in the P2 cycle wins over the park.
     - ``test-itlb`` (registered report), ``test-fetch``, top-level
       translation tests with prefetch on (sv39_pages, sv48_pages); no
       directed case places a response in the P1 cycle
   * - T19
     - With translation known only in P2, a next block taken in P1 is
       probed past a block that the ITLB cannot translate, and the held
       block is lost.
     - low
     - The prefetcher takes its next block in the P2 cycle of the held
       block, and drops it unprobed when the held block parks. The answer
       registers join the ITLB's register enables.
     - ``test-fetch``, ``prefetch_on`` and the queue checker
       (``a_take_held_block``) in every top-level test
   * - T23
     - Taking the next block only after the held block leaves P2 gives one
       probe in three cycles on main, and reaching two that way needs a
       path through ``hf_itlb``, ``hf_prefetch`` and ``hf_ftq``.
     - low
     - The next block is taken in the P2 cycle from flops of
       ``hf_prefetch`` (T19), which keeps one probe every two cycles.
     - ``prefetch_on`` and ``prefetch_off`` (stall figure)
   * - T24
     - A walk response in the P2 cycle itself must also prevent the park,
       or the probe parks after the only response that could wake it.
     - low
     - ``wk_done`` clears the park ahead of setting it, in P2 as in any
       cycle, and the report of a response in P2 arrives in the next
       cycle, which clears a park set in P2.
     - As T18

Walk report and icache outputs
------------------------------

A change registered the walk report and the miss event of ``hf_itlb``, so
that a response is seen one cycle after it arrives, and made every output
of ``hf_icache`` that does not need the tag compare leave flops: the read
port ready, the completion report, the events and the reread need, which
``hf_fetch`` now gates with its own inputs. It was read by a reviewer with
no part in it, together with the ITLB answer registers above. The reviewer
worked demand lookups back to back, a way replay that cannot reread, a
killed IF1 block, walk responses before, in and after a lookup cycle,
prefetch with responses in P1 and P2, ``fence.i`` with a completion in the
invalidate cycle, ``sfence.vma`` and ``satp`` changes with walks in flight,
and the redirect timelines (rename in cycles 7, 8 and 5), and found no
fault in them.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A head block rereads in IF2 while another block waits in IF1. The
       reread, which ``hf_fetch_track`` forms from ``cmp_reread``, gates the load
       of the ITLB answer registers, the IF1 hold and the probe's read in
       the same cycle, so the tag compare reaches outputs of ``hf_fetch``
       through four units, which the stated exception did not cover. The
       load cannot simply stay high, or the block in IF1 replaces the
       translation that the second compare of the rereading block needs.
     - medium
     - The exception in the timing budget of the microarchitecture names
       these paths and their reason. They end at register and array
       enables inside ``hf_fetch``, which times them from register to
       register. The reviewer's alternative, a copy of the tag kept in
       ``hf_icache`` for the second compare, was not taken, because the IF2
       outcome of the rereading block also needs its hit and fault from the
       answer registers in that cycle.
     - ``make synth-hf_fetch`` (not run by this change), ``test-fetch``
       (way_replay), ``lat_way_stale``, ``way_cost``

Fetch output registers
----------------------

The block offered to prefetch is read into a register of ``hf_ftq`` one
cycle ahead, and the hit way of a delivered block reaches its FTQ entry from
a register one cycle after delivery. A second reading of the RTL worked the
cases below through these changes without simulation. The offer after an
early redirect or an override, fetch passing the prefetch pointer, a full
queue and the hit-way write in redirect, fence and reset cycles showed no
fault.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T25
     - A backend mispredict for B arrives in cycle 0 while the offer lies
       past B. Prefetch is stopped in cycle 0, but the FTQ has not yet
       rewound, so the offer register loads a block that the redirect
       discards. The registered redirect rewinds the queue in cycle 1, when
       prefetch is not stopped, and ``hf_prefetch`` takes and probes the
       discarded block. Replays, flushes and restarts reach the FTQ the same
       way.
     - medium
     - The arrival of a backend redirect clears ``pf_valid`` of the offer
       register, which the late-input rule allows. The offer is formed again
       from the rewound pointers in cycle 1.
     - Prefetch queue checker (a_take_held_block) in every top-level test,
       which fails ``redirects_dispatch``, ``inject_branchy`` and
       ``prefetch_on`` without the fix
   * - T26
     - A block is trained in the cycle after the next block's delivery,
       before that block's hit way is written into the FTQ, so the BTB and
       micro-BTB entries keep their old way for the successor.
     - low
     - Not changed, because holding the training for the write would put an
       input of ``hf_ftq`` on ``tr_valid``. The loss of the way hint is
       described in Fetch units, section Fetch pipeline.
     - Not covered (a way hint only, README known issues)

Speculative stack top at F0
---------------------------

A plan let F0 keep the calls and returns of the blocks in F1 and F2, so that
a micro-BTB return close to its call takes the call's return address. Its
author worked cases SR1 to SR3 through it before the RTL was written. A
reviewer with no part in it read the plan while the RTL was being written
and reported T27 to T30, which came after the RTL. T27 to T29 were fixed
later. Case SR1 replaces the fix of PT1, and SR2 narrows that of PT3.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - A call C is issued in cycle c and its one-block callee R, ending in a
       return, in c+1, from two call sites in turn. With the rule of PT1, R
       takes the entry's target, which belongs to the other call site, and
       F2 overrides every second call.
     - high
     - F0 registers the push flag and return address of each issued block
       for two cycles and R takes C's return address. A return in c+2
       behind R (a pop behind a push) takes the stack top register.
     - ``test-top`` (rate_ret_near, no override in the rate window)
   * - SR2
     - F2 overrides C in c+2. The blocks issued in c+1 and c+2 are
       discarded and the broadcast block in c+3 must not see their stages.
     - medium
     - The broadcast cycle treats both stages as empty and shifts an empty
       stage into the second, and the stack top register there already
       holds C's corrected operation.
     - Not covered by a directed test
   * - SR3
     - A backend redirect arrives in c+1 after C was issued in c, and the
       first block N after it ends in a return. The stack top register
       holds the wrong-path top in the two cycles after the arrival.
     - medium
     - The arrival clears both stages. N takes the entry's target. N+1
       takes N's return address when N was a call, and otherwise the
       entry's target, so the unrepaired top is never used.
     - Not covered by a directed test
   * - T27
     - A call block whose micro-BTB entry still holds a plain jump (code
       patched from ``jal x0`` to ``jal ra`` with the same offset) is not
       overridden, because F2 compares end, direction, target and history
       bits but not the exit kind, so F0 records no push for it and a leaf
       return right after it is overridden on every call.
     - medium
     - The return-stack operation of the exit (push for a taken call, pop
       for a taken return) joins the F2 override compare, so the stale entry
       is overridden and rewritten once.
     - ``test-top`` (smc_call, no override in the rate window after the
       patch)
   * - T28
     - A return whose target F0 takes from a stage or the stack top still
       sends the icache way stored for the entry's own target, so a leaf
       called from two sites whose return lines lie in different ways pays
       a reread on the icache path.
     - medium
     - F0 sends no way for such a block, so fetch uses its set way table.
     - ``test-top`` (ret_way, no icache way reread in the rate window)
   * - T29
     - The interface specification, section Micro-BTB, still gave the
       earlier rule for a return close to its call.
     - low
     - The section gives the rule of the stages.
     - Interface specification, section Micro-BTB
   * - T30
     - The return select is said to read flags held in registers, but it
       also takes the override window and the stack's live flag. No new
       critical path comes of it.
     - low
     - Not changed. The override term is redundant with the registered
       flags and can be replaced by the registered override-pending flag.
     - ``make synth-hf_bpu`` not run on this change

Prediction side for the unit budget
-----------------------------------

hf_ghist registers the override decision and the F2 bits and applies a
recovery in the cycle after its arrival, and ITTAGE selects its provider in
F1 with the BTB base joined in ``hf_bpu_pred``. The text of these changes was
read by a reviewer with no part in it after the RTL was written, without the
RTL. The case below is the one fault reported.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P10
     - F2 decides to override B in c+2, and in c+3 an early redirect of an
       older block A wins over the override. hf_ghist acts on its registered
       override in c+3 while A's recovery is addressed, and the text did not
       say which restore wins, so A's restore could build on B's history.
     - medium
     - No change to the RTL. The override's writes in c+3 are replaced in
       c+4, whose restore takes its base from A's checkpoint row and head
       copy (or the commit copy), never from the registers the override
       wrote, and the buffer bits written in c+3 lie at or above A's
       restored head. An early redirect in c+2 already stops the decision,
       and a backend arrival in c+2 drops it through ``rec_pend_reg``. The
       text now says so.
     - ``test-ghist-smoke`` (overrides fired in a redirect cycle and
       redirects in the broadcast cycle, fold invariant and model checks);
       no top-level directed test places the two in one cycle

Build E and its loop buffer
---------------------------

The sizes of build E and the loop buffer (``doc/build_e.rst``) were read by a
reviewer with no part in them before any RTL of E was written. Every fix
below is in the document, and the RTL of E follows it except T16, which
waits for the registered fetch head.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T14
     - A loop-buffer block issued again from the fetch buffer behind a
       delivery-stage head that waits was looked up against the advanced
       record index, missed and ended supply, so a body of three records
       supplied one block in three and the loop-kernel share could not be
       met.
     - high
     - The fetch-buffer entry of a loop-buffer block keeps its record
       index, and a block issued again reads that record without a lookup
       and without moving the index.
     - ``test-fetch-lb-e`` (a held block is not looked up again and reads
       its record), ``make test-top-e``
   * - T15
     - The tagged-row, corrector-row and BTB-set rules were not given for
       E's 8-bit folds and 16-byte windows, so no model of E could be
       written.
     - low
     - The index rules of E are given in a table, and the predictor models
       follow them (``make test-pred-models``, build E).
     - ``make test-pred-models``
   * - T16
     - The IF0 lookup compared the block's target with the record behind
       the one-cycle prediction loop, across four units.
     - low
     - The lookup takes the fetch head from a register. This depends on the
       registered fetch head, which is not built (cases T8 and T9).
     - Not built
   * - T17
     - The new SIZES register was not said to exist in build P.
     - low
     - SIZES exists in both builds, with its value for each.
     - ``test-ctl`` and ``test-ctl-e`` (SIZES in both builds), the SIZES
       check of ``make test-top`` and ``make test-top-e``
   * - L1
     - A trigger with the tail of the captured body, arriving from an
       iteration fetched through the icache before the body was usable,
       captured the loop again before the first loop-buffer issue, at every
       completion. Refusing every trigger with the body's tail instead would
       keep a body captured in a warm-up iteration whose block shape later
       changes, and that loop would never supply again.
     - high
     - A body is fresh from its completion until an IF0 issue in state
       captured at its head. Only a fresh body refuses a trigger with its
       own tail. Once the body is not fresh, such a trigger starts a capture
       when it is confirmed, as any trigger whose loop overlaps the body.
     - ``make test-lbuf-smoke`` (both cases), ``make test-lbuf`` (fresh,
       confirm)

Loop-buffer overflow in an abandoning cycle
-------------------------------------------

The rule that keeps an overflow tail only when no older lane of the capture
cycle abandons the capture (Build E, Cycle rules) was written after its RTL,
when top-level runs showed wrong-path lanes behind a redirect setting the
overflow tail. It was then read by a reviewer with no part in it, with the
loop-buffer section and ``hf_lbuf_capture.v``. Both faults cost loop-buffer
supply only: no block is lost, duplicated or reordered. Both are fixed in
the description of build E and in the RTL, as the reviewer proposed, with
the overflow tail forgotten after 16 barred triggers.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L2
     - A backend redirect names the first wrong-path lane in the cycle that
       lane overflows the body (the 49th micro-op or the 17th record). The
       lane abandons the capture only after its own checks, so the overflow
       tail is kept and a loop of 12 micro-ops with that tail is barred until
       reset.
     - medium
     - A lane that a redirect drops in its D1 cycle abandons the capture
       before its own checks, so its overflow is not kept, and a drop in the
       C cycle of the overflowing lane leaves the overflow tail as it was.
       Only a fault lane or a lane of a block that the redirect names and
       keeps abandons after its checks.
     - ``make test-lbuf`` (overflow_drop: the drop in the C cycle and in the
       D1 cycle of the 49th micro-op, then the loop captured at its next
       trigger; it fails when dropped lanes are treated as before)
   * - L3
     - The overflow tail is cleared by reset only, but an overflow often
       lies on a path that never returns to the tail: a backend redirect that
       arrives cycles after the overflowing lanes, or a loop whose tail is
       appended not taken in its last iteration, after which the capture runs
       on into the code after the loop.
     - high
     - A tail appended not taken abandons the capture before its own checks,
       so no overflow follows it, and the overflow tail is forgotten at its
       16th barred trigger. The commit of the tail's block is not seen by the
       loop buffer, so the pending form was not taken.
     - ``make test-lbuf`` (overflow_late: an overflow followed by a late
       redirect bars the loop for 16 triggers and the next one captures it,
       and three loops that leave during their capture are captured at
       their next entry; it fails without either part of the fix)

Loop-buffer resume and trigger confirmation
-------------------------------------------

The rules that resume supply after a miss at the record that starts at the
missing block's target, confirm a trigger whose loop overlaps the body, and
forget an overflow tail at its 16th barred trigger (Build E, Loop buffer)
were read by a reviewer with no part in them, with the requirements and the
fetch, redirect and micro-op cache sections, after their RTL had been
written. The reviewer found no case that loses, duplicates or reorders a
block, delivers stale micro-ops or hangs. Every fault below costs supply
only. None is fixed in the RTL, and L6 was a fault of the text only.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L4
     - A loop whose shape changes while part of its body still matches
       (a branch of record 0 turns not taken, so each pass is A', B, C with
       C still a hit) never triggers again, because its only backward
       transfer is now a loop-buffer block. A' and B go through the icache
       at every pass although the new shape fits.
     - medium
     - Fixed by the miss count of Build E, Loop buffer (cases L15 and
       L18), not by the marking first proposed.
     - ``make test-lbuf`` (stale)
   * - L5
     - An enclosing loop that fits (28 micro-ops around a captured inner
       loop of 4 micro-ops) is never captured while the inner loop
       supplies, because the inner hits clear the candidate between two
       outer triggers, so at most 12 of its 28 micro-ops come from the
       loop buffer.
     - medium
     - Fixed by the rules of Build E, Loop buffer, Enclosing loops (cases
       LC1 to LC5 below). Without confirmation alone nothing is captured,
       because the supply rule refuses every outer trigger while inner
       blocks are in flight, so the enclosing loop is measured by the FTQ
       distance of two of its triggers, supply is held for one pass, and the
       loop is captured from its next trigger.
     - ``make test-lbuf`` (nest), ``lb_nest_on`` and the ``lb_nest_*`` runs
       of ``make test-top-e`` (cycles listed, README known issues)
   * - L6
     - The fresh flag outlives its body. After a fresh body's loop exits
       and another loop's capture is abandoned (state empty, tail register
       holding the new tail), every trigger of the new loop is refused as
       fresh until some other capture completes.
     - medium
     - The RTL already clears the flag at the start of a capture, at a
       discard and at reset, so only the text was wrong, and it now says
       so. A fresh flag with an abandoned capture in state empty is not
       reached, because the abandoned capture cleared it when it started.
     - ``make test-lbuf`` (``confirm``, ``overflow_late``), not this
       sequence as such
   * - L7
     - The overflow tail survives a discard, so after an ASID change or a
       fence.i a loop that fits with the same tail address is barred for 16
       triggers.
     - low
     - Proposed, not built: clear the overflow tail and its count at every
       discard.
     - Not covered
   * - L8
     - The reset values of the overflow tail's count, the state, the fresh
       flag and the supply pointer's valid bit are not stated.
     - low
     - Not fixed in the text. The RTL resets the state, the overflow
       tail's valid bit, the fresh flag and the supply pointer's valid bit,
       so an overflow before a reset bars nothing after it. The barred
       count is not reset and is read only while the overflow tail is
       valid.
     - Not covered
   * - L9
     - A trigger named only in the capture cycle of its last lane still
       starts a capture, and the text does not say what it does to the
       candidate and the barred count.
     - low
     - Not fixed in the text.
     - Not covered
   * - L10
     - A loop left by a taken branch out of its range ("beqz a0, out") after
       two passes appends the code after the loop until the 49th micro-op,
       which bars that 12-micro-op loop for 16 triggers. A backend redirect
       after the capture cycle of the overflowing lanes does the same.
     - low
     - Proposed, not built: an overflow after a taken ``BR`` or ``JAL`` out
       of the range from head to tail does not set the overflow tail.
     - Not covered
   * - L11
     - The resume search takes the first record with the matching start, so
       in a body that calls one function twice a miss after the second call
       resumes at the first return record and one more block misses.
     - low
     - Proposed, not built: search from the expected record onward.
     - Not covered
   * - L12
     - After a redirect into the middle of a body of four full windows, the
       first block misses and ends at its last parcel, so the parcel rule
       sends the two hitting blocks after it through the icache too.
     - low
     - Proposed, not built: the record's dangle flag goes to fetch with
       ``lk_hit``, so that only a dangling record carries the condition on.
     - Not covered
   * - L13
     - The overlap test ignores calls, so an outer loop that calls the
       function holding the captured inner loop discards it at its first
       trigger and, once it overflows, repeats this every 17 outer passes.
     - low
     - Proposed, not built: count a barred trigger only when no loop-buffer
       block was issued since the previous trigger.
     - Not covered
   * - L14
     - The text says every lane of the capture cycle advances the slot ring.
       If invalid lanes did, a block split across two D1 groups would get
       slots that are not contiguous.
     - low
     - Not fixed in the text. The RTL advances the ring by the valid lanes
       of the cycle.
     - Not covered

Loop-buffer enclosing loops
---------------------------

The rules that measure a loop around the body, hold supply and capture it,
keep a body against the triggers of its inner loops, and count one miss a
pass (Build E, Loop buffer, Enclosing loops and Supply) were read before
their RTL by a reviewer with no part in them, with the requirements and the
Loop buffer and fetch sections, including the wait of fetch for a block's
final prediction during a supply. The reviewer worked the cases through the
text and ran the unit tests with the first form of the miss count. Every fault below costs supply only. All five
are fixed in the text and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LC1
     - A missed flag cleared only by a loop-buffer issue of record 0 is
       never cleared once record 0 stops hitting, so a body whose first
       block changed is never emptied and its new shape is never captured.
     - high
     - A pass starts at every IF0 issue at record 0's start, hit or not,
       and only the first miss of a pass counts. Counting misses by the
       pointer of the last miss, as proposed, was built and emptied the
       outer body of lb_nest_fixed_4 at every few passes under F2
       corrections of the micro-BTB's shape.
     - ``make test-lbuf`` (stale)
   * - LC2
     - The hold's count of triggers runs across the held loop's exit and
       the next entry, so a three-pass outer loop with eight or more inner
       passes reaches 16 before its next trigger and is barred instead of
       captured.
     - medium
     - A lane at the hold tail not taken sets the left flag and restarts the
       count, and the 16th trigger of a hold that was left releases it
       without a bar.
     - ``make test-lbuf`` (nest, three_passes_long)
   * - LC3
     - The outer candidate is reloaded by every trigger around the body, so
       a two-pass loop takes it from the loop around it at every round and
       a fitting round is never measured.
     - medium
     - A trigger around the body loads only an outer candidate that is not
       valid.
     - ``make test-lbuf`` (nest, round)
   * - LC4
     - The pointer compare of a redirect is exact within 47 entries, so an
       override 48 to 80 entries after a committed trigger clears the outer
       candidate under rename stalls.
     - low
     - Redirects do not clear the candidate once the registered commit
       pointer has reached its pointer.
     - Not covered by a directed case
   * - LC5
     - The hold lowers ``lk_hit`` but leaves the supply running, so the final
       wait of fetch holds a head that cannot hit for up to three cycles at
       every hold.
     - low
     - Setting the hold ends a running supply as a discard does and sets
       ``e`` to 0.
     - ``lb_nest_*`` runs of ``make test-top-e`` with the final wait, not
       as a directed case

Micro-op cache restaging
------------------------

A plan for the timing budget registers the decoded lanes in the fill unit
before collection, registers the fill request in the cache before the
victim choice and the writes, and gives the delivery stage registered final
facts and decoder state. The plan was read by a reviewer with no part in
it, who worked the redirect, fence and back-to-back cases through it
without simulation. The fill changes showed no fault. U1 is fixed in the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A backend redirect to a block whose line keeps the first half of a
       32-bit instruction at parcel 15 waits for the next block's final
       prediction, which F2 writes in cycle 4. Loading it into a register
       first delivers the block in cycle 5, and rename sees it in cycle 6.
     - high
     - The next block's end, direction and target are still taken from F2
       in the cycle F2 writes them, besides the register. The path from the
       F2 inputs to the queue write is a stated timing exception of
       ``hf_uopc_deliver``.
     - ``test-top`` (lat_uc_straddle and lat_uc_hit keep 5 cycles; it
       was not checked that their redirects include this case)

FTQ reserve
-----------

A replay into a full FTQ whose first block N ends with the first half of a
32-bit instruction at parcel 15 reached rename in cycle 9, because the
rewind freed only the entry that N took and N+1 waited for the oldest block
to commit and train. A plan kept two FTQ entries in reserve for the first
two blocks after a backend redirect, with ordinary allocation stopping at 46
blocks. The plan was read by a reviewer with no part in it, who worked the
cases below through it without simulation. The case of the first block,
a redirect that keeps the youngest block, restarts, a second backend
redirect in the next cycles, predictor flushes and the micro-op cache
straddle path showed no fault. FR1 and FR2 are fixed, and FR3 is listed in
the README known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR1
     - A redirect keeps the youngest block of a queue at 46, so N and N+1
       take the reserve in cycles 1 and 2. F2 of N overrides in cycle 3
       and rewinds the queue to N+1 in cycle 4. The reserve is open only
       in cycles 1 and 2, so the block that replaces N+1 waits for
       training, and N, which ends with a first half, waits with it. An
       early redirect of N does the same.
     - medium
     - The reserve is admitted by pointer instead of by cycle. The FTQ
       registers the pointer of N at the backend broadcast, and an
       allocation into the pointer of N or N+1 finds the queue full only
       at 48 blocks until N has been trained. The replacing block is
       allocated in the cycle after the broadcast.
     - ``test-ftq`` (reserve, round with an override of N)
   * - FR2
     - The plan said that an early redirect or override raised in the
       arrival cycle of a backend redirect is dropped, where the Redirects
       section says that it acts on the prediction side in that cycle and
       is replaced in the next.
     - low
     - The sentence is removed, because the pointer rule of FR1 does not
       depend on which cycles those redirects can take.
     - Architecture, section Fetch target queue
   * - FR3
     - The plan said that a redirect finds the reserve in use only with
       retirement held across two redirects. A load miss at the head of
       the backend is enough: the queue is at 46, a mispredict keeps the
       youngest block, so N and N+1 fill it to 48, and a second mispredict
       names N+1 before the head retires. Its first block waits for
       training, and every latency figure is missed for that redirect.
     - low
     - Not fixed, because a larger reserve only moves the limit to more
       redirects in a row. The case is stated in the architecture and
       listed in the README known issues.
     - Not covered by a test

Refill installs after a redirect
--------------------------------

A replay whose blocks N and N+1 both hit reached rename in cycle 9 when a
refill installed in cycle 2 or 3, because the install takes the icache
arrays and holds the IF1 read of N or N+1 for a cycle. A plan let an install
wait while IF1 reads the first block of a redirect or its sequential
successor, with completions held in a two-entry queue and installed with
their wake-up. The plan was read by a reviewer with no part in it, who
worked the cases below through it and the RTL without simulation. The
single redirect, an install in cycle 4, a full FTQ, redirects one cycle
apart, fence.i and reset with a completion waiting, a demand merge into a
waiting prefetch, two waiting completions for one set and a micro-op cache
hit on N showed no fault. Every fault below is fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IC1
     - R beats of different IDs interleave, so completions can arrive in
       consecutive cycles. Two backend redirects four cycles apart protect
       cycles 2, 3, 6 and 7, and five arrivals from cycle 2 leave a third
       completion waiting in cycle 6 with no entry. Early redirects on cold
       code repeat the pattern without a backend redirect, and an IF1 hold
       of N makes three protected cycles in a row. A lost completion never
       wakes its blocks and fetch hangs.
     - high
     - A completion waits at most two cycles, which bounds the queue at
       three entries, one a cycle of waiting. Only backend redirects
       protect their blocks. A completion that has waited two cycles
       installs in a protected read, so a second backend redirect within
       three cycles can still take 9 cycles, as the architecture states.
     - ``test-icache`` (protect, random), checker assertions
       ``a_completion_bound`` and ``a_completion_order``
   * - IC2
     - The flag reaches ``rd_ready``, ``fl_valid``, ``cmp_reread``,
       ``cmp_wait`` and ``cmp_id`` in its own cycle, a unit input to unit
       output path that the timing budget does not allow.
     - medium
     - ``rd_protect`` is driven by a register of ``hf_fetch`` with no
       logic between and is the second timing exception of ``hf_icache``,
       stated in the timing budget and the synthesis constraints with its
       reason.
     - Not covered: ``make synth`` was not run for the change
   * - IC3
     - Without a limit a completion waits longer than two cycles. With
       redirects protecting cycles 2, 3, 6 and 7 and arrivals in cycles 2
       to 4, the third completion installs in cycle 8, four cycles late.
     - low
     - Fixed by the limit of IC1. Fetch units states the wait of two
       cycles once.
     - ``test-icache`` (protect), ``a_completion_bound``
   * - IC4
     - The planned flag also covered the first blocks of F2 overrides and
       predecode redirects, which the 8-cycle figure does not cover, and it
       was taken at the FTQ dequeue, not at issue into IF1.
     - low
     - The flag is set only after a backend redirect. It is loaded into
       IF1 with the first issue of the block, and a block dequeued while
       IF1 is held keeps it in its fetch buffer entry until then.
     - ``test-top`` (lat_ic_refill, lat_ic_full_straddle)
   * - IC5
     - The file list left out the fetch files that carry the flag, the
       port table and the timing documents.
     - low
     - The port is in the ``hf_icache`` port table and the exception in
       the architecture and synthesis documents. Build E shares the RTL
       and runs the same unit and top-level tests.
     - Documents only
   * - IC6
     - If ``rd_ready`` fell whenever a completion waits, a protected N
       would hold in IF1 and keep the completion waiting, for ever.
     - low
     - ``rd_ready`` is low only in the cycle in which the head of the
       queue completes with an install, as the port table states, and the
       merge search retries only for that buffer.
     - ``test-icache`` (model checks ``rd_ready`` every cycle),
       ``a_stall_on_install``
   * - IC7
     - A last beat in cycle 0 installs in cycle 1, which costs nothing, so
       a test that counts last beats in cycles 0 to 2 can pass without a
       single qualifying redirect.
     - low
     - The test counts icache-hit redirects with a last beat in cycle 1
       or 2 and requires at least 20 of them and at least 5 for each of
       the two cycles.
     - ``test-top`` (lat_ic_refill)

Training writes beside prediction reads
---------------------------------------

The tagged and bimodal tables, ITTAGE and the BTB wrote training updates
from queues that drained only in cycles without a prediction read of the
written bank, so a one-block loop or a chain of blocks on one bank held
prediction every other cycle. A plan moved every array that training writes
onto separate read and write ports, with one write register per unit, a
write in the cycle after acceptance and a same-row bypass, and removed the
holds and the training offer rules. The plan was read by a reviewer with no
part in it, who worked reads and writes of one row, consecutive updates of
one row, decays in each cycle of a write, BTB sets and ways, ITTAGE and the
sweeps through it without simulation and found no fault in them.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The BTB sweep clears valid bits only, so the write address and data
       pins of its macros come straight from the write register, which
       misses the 50 ps hold time of the macros at BC.
     - medium
     - The BTB sweep also writes a zero entry into every way of its set,
       so every write pin of the predictor arrays passes the sweep
       multiplexer, as the corrector's pins did in the whole-design run
       that met hold at BC.
     - ``make synth-hf_btb`` (hold slack at BC)
   * - W2
     - The requirements call ``hf_tage`` banked so that prediction reads
       and commit updates never collide, and the plan removed the banks of
       the tagged tables without saying how that is still met.
     - low
     - The architecture states that the separate write port keeps reads and
       updates apart and that the 128-row macro groups are the banks.
     - Architecture, section Global history and TAGE
   * - W3
     - Stale texts: the units table named the pending block of a held read,
       the E test list a BTB write queue, design review rows R3 and PT2 the
       removed offer rules, and the decay table's first row left out a read
       of a row that the previous update writes.
     - low
     - All four texts corrected.
     - Documents only

Micro-op cache delivery rate
----------------------------

A plan for build P made the room flag of the micro-op cache delivery stage
count the micro-ops rename takes in the cycle, and held a micro-op cache
block in IF2 behind a head that waits for room, with its line read again,
instead of failing it and issuing it again from IF0. The plan was read by a
reviewer with no part in it, who worked redirects, fences, failures of the
head, fills of the re-read way, loop-buffer blocks of E and long rename
stalls through it without simulation. UD1 (b), UD2 and UD3 are fixed in the
plan. UD1 (a) is not, and is listed in the README known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UD1
     - The rule that setting CTRL[0] never slows a loop down fails in two
       cases the plan leaves. (a) An icache block right behind a micro-op
       cache head fails in the cycle the head leaves and is issued again.
       (b) A micro-op cache block behind a head that waits for the decoders
       to drain fails and is issued again. A loop of blocks that alternate
       between a thrashing micro-op cache set and hits takes several cycles
       a pair more with CTRL[0] set.
     - medium
     - (b) The hold also applies while the head waits for the decoders or
       for its own final prediction, which the stage knows from its
       registers. (a) Not fixed: holding an icache block needs a reread of
       its line or two pops of the fetch buffer in a cycle. Listed in the
       README known issues.
     - (b) ``test-top`` (uc_cost against uc_cost_off); (a) no test
   * - UD2
     - The hold's select reaches the micro-op cache read address, the IF1
       icache read, the ITLB lookup and answer registers and IF0's issue
       through ``hf_fetch_issue``, a path from a unit input to unit outputs
       that the timing budget forbids.
     - medium
     - An icache block in IF1 makes its read and lookup and loads the ITLB
       answer registers in the held cycle anyway, and repeats them in the
       next. The remaining paths (IF0's issue and the read port select) are
       a stated timing exception, with an input delay of 150 ps on
       ``uc_wait`` in unit runs of ``hf_fetch``.
     - ``make synth-hf_fetch`` (the ``uc_wait`` paths end 19.3 ps past
       the output budget, listed in the README known issues)
   * - UD3
     - The exact room flag subtracts rename's take, which follows
       ``m_uop_ready``, a backend input arriving at 1,000 ps, through an
       adder and a compare.
     - low
     - Two flags are formed ahead from the queue count and the group shown
       to rename, with and without that group, and ``m_uop_ready`` selects
       between them at the flop.
     - ``test-uopc-e``, ``test-top`` (uc_cost; ``a_queue_bound`` of the
       micro-op cache checker in every run)

Loop-buffer straddles, watch and misses
---------------------------------------

The rules that capture a loop whose back edge straddles a window end, watch
a completed body until its newest block commits, and empty a body that
keeps missing (Build E, Loop buffer) were read by a reviewer with no part in
them, with the requirements, the straddle and delivery-stage sections and
the loop-buffer RTL, before their RTL was written. Every fault below costs
supply only, and each is fixed in the text and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L15
     - Body [A taken to C, C], then A turns not taken: each pass is A', B,
       C. A' misses and sets the miss flag, B misses with no supply
       running, and C hits the last record, which cleared the flag. The
       body is never emptied, C is never a trigger, and A' and B go
       through the decoders at every pass, slower than with CTRL[0] clear.
     - medium
     - Only a clean pass clears the miss count: the last record issued
       from the loop buffer in a supply that has run since record 0 was
       issued from it.
     - ``make test-lbuf`` (stale, with a bridge block and without)
   * - L16
     - Block X ends in lane 0, and block A in lanes 1 to 3 ends with a
       straddling ``JAL`` predicted taken. X's record, A's record and the
       second record after A fall in one C cycle, one more than the two
       record writes of the loop buffer.
     - low
     - Each of the two blocks of a group writes its record and, after a
       straddling transfer, a second record, so up to four records are
       written in a cycle. The 16-record limit counts all of them.
     - ``make test-lbuf`` (straddle, two second records in one body, and
       the 16-record limit with a second record)
   * - L17
     - A loop with a trip count of 2 completes its body on its last pass,
       and the backend's mispredict of the tail names the completing block
       while it is watched, so a body whose records are right is emptied
       at every entry with that trip count.
     - low
     - A mispredict that names the completing block at the tail's parcel
       (``s_redirect_offset``) leaves the body in place. A straddling tail
       is named at parcel 7 of its own block.
     - ``make test-lbuf`` (watch, the tail's mispredict of a plain and of
       a straddling tail)
   * - L18
     - Found in the top-level runs after the review, with the body emptied
       at the second miss: the word count of ``lp_strscan``, whose ``if``
       goes either way in two passes in a row, lost its body 79 times and
       fell from 77.8% to 69.7% of its micro-ops from the loop buffer, and
       ``lb_straddle`` lost a right body whose back edge the predictor had
       not yet learned.
     - medium
     - The body is emptied at the fourth miss without a clean pass.
       ``lp_strscan`` then loses it three times (77.4%).
     - ``kernel_lp_strscan`` of ``make test-top-e`` (share printed),
       ``make test-lbuf`` (stale)

Micro-op cache blocks that hold no micro-op
-------------------------------------------

A plan for build P filled the block after a straddling transfer that ends
at parcel 0, which holds no micro-op and so never reached the fill path,
and let the delivery stage write in the cycle after the last D1 write. The
plan was read by a reviewer with no part in it, who also built it into a
private copy of the design and ran the top-level runs that need no program
build. UE1 and UE2 are fixed. UE3 and UE4 need changes to the IF0 and IF2
rules of ``hf_fetch`` and are listed in the README known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UE1
     - In hand runs of the ``loop_cycles`` test with mispredicts resolved in
       the cycle after rename, the loop of ``edge_loop`` took 1,115 cycles
       with CTRL 0x7 against 1,102 with 0x6, and 16 of 24 random straddle
       loops were slower by 6 to 15 cycles. The backend mispredict of a
       straddling branch reached the fill path as the drop of every block,
       so the fill of the block with the first half was cancelled in every
       warm-up iteration, although the redirect rewrites the next block.
     - high
     - The fill path follows the redirect broadcast of ``hf_bpu``, where a
       backend redirect arrives one cycle later with the pointer of the
       block it rewrites. A mispredict keeps the fills of that block and
       of every older one. Over the whole run ``edge_loop_on`` then takes
       931 cycles against 938, and 28 of the 30 ``edge_random`` loops take
       no more cycles with CTRL[0] set. The other two are listed in the
       README known issues.
     - ``make test-uopc-p`` (backend redirects after the last micro-op),
       ``edge_loop_on`` and ``edge_random_on_1`` to ``_30``
   * - UE2
     - ``uc_stale_straddle_ring`` fails its cover point of three pointer
       reuses after a straddle delivered from the micro-op cache (0),
       because the empty block after the head's ``JAL`` is now delivered
       from the micro-op cache and ends the stage's straddle record.
     - medium
     - The run uses a new program whose head ends with a ``BNE`` across its
       window end that is never taken, so the block after it holds
       micro-ops in a set that no block keeps (6 reuses). The old program
       stays as ``uc_stale_straddle_empty``, a known failure.
     - ``uc_stale_straddle_ring``
   * - UE3
     - A loop exit whose block after the straddle the micro-BTB predicts
       taken at parcel 0 hits the empty line at IF0. F2 then predicts the
       exit, the final end lies past the line's end, and the block fails
       in the delivery stage and is issued again through the icache,
       where without the line it went there at once.
     - low
     - Not fixed. Sending the block to the icache from IF2 when the end
       written by F2 passes the line's end is a change of ``hf_fetch``. One
       failure per such exit, listed in the README known issues.
     - Not seen in the ``edge_*`` runs of P or in hand runs of straddle
       loops, counted with a probe of the delivery stage outside the suite.
       In most of them the block after the straddle is served by the longer
       line of its fall-through pass, which a mispredict now keeps
   * - UE4
     - A block that hits in the lookup and is sent through the icache by
       the IF0 straddle rule does not set that rule's condition, so the
       empty line after it can be tried with a skip expectation of 0 and
       fails in the delivery stage.
     - low
     - Not fixed. Sending every hit on a line with the skip flag through
       the icache behind an open icache block is a change of ``hf_fetch``.
       Listed in the README known issues.
     - ``edge_random_on_27`` shows one failure of the empty line with a
       skip expectation of 0 in its second pass, seen with a probe of the
       delivery stage outside the suite. Whether the block before it went
       through the icache by the IF0 rule was not traced

Fetch holds behind a waiting head
---------------------------------

A plan for both builds kept the icache block behind a waiting head of the
delivery stage in IF1 without repeating its ITLB lookup, icache read or page
walk, and kept its translation and array read across the hold. The plan was
read by a reviewer with no part in it, with the requirements, the fetch,
ITLB and icache sections, the walker and events rules, the fetch RTL and the
ASAP7 macro models, who worked the cases by hand without simulation. Each
fault below is fixed in the RTL. The plan's waits of a block that retries
for a free miss buffer or walk tag were left out.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FH1
     - The plan kept the held block's tags and window in the array outputs.
       The ASAP7 macro models set their read data to X at an edge with the
       enable low, so the compare after a hold of more than one cycle sees
       undefined tags and data. The reread already compared tags left idle
       for one cycle.
     - high
     - A held block reads no array before the release and reads the tags
       and its data ways in the release cycle. A reread reads the four tag
       arrays again with the hit way. The RAM checker treats an idle cycle
       of an icache array like a write.
     - ``a_idle_lost`` of the icache arrays, ``a_read_leaves_if1`` and
       ``a_reread_one_way`` in ``make test-fetch``, ``test-fetch-lb-e`` and
       every top-level run; the ``hold_*`` cases of ``make test-fetch``
   * - FH2
     - A walk report for the held block's tag, or any report after a retry
       answer, arrives in the release cycle. The block leaves IF1 with its
       old wait answer, the fetch buffer records a wait on a tag whose
       report has passed, and the block hangs or takes the fault of a later
       walk of another page on that tag.
     - high
     - The block stays in IF1 for one more cycle when such a report comes
       and applies it there.
     - ``hold_walk_report_at_release``, ``hold_fault_report_at_release``
       and ``hold_fault_report_at_release_behind_uc`` of ``make
       test-fetch``, the walker timed to the end of holds in ``make
       test-fetch-lb-e``, ``a_report_not_left`` of the hold checker
   * - FH3
     - One flag gated both the lookup and the read, so an install or a
       reread during the hold repeated the lookup, and a lookup in the cycle
       that reported the fault of the block's own walk walked the page
       again. A block held by an install in its first IF1 cycle looked up
       again in the next, when the fault of the covering walk was reported,
       and walked the page again as well.
     - medium
     - A lookup flag of its own, cleared only by a report for the block, so
       an install or a reread repeats the icache read only. A lookup that
       meets the response of a covering walk waits on that walk's tag.
     - ``a_lookup_once`` and ``a_no_walk_after_fault`` of the hold checker,
       ``make test-itlb`` (``LK_WAIT_ARRIVING``), ``hold_fault*`` of
       ``make test-fetch``
   * - FH4
     - The plan's load of the ITLB answer registers dropped the reread term
       and took the late kill: a block behind a rereading block loaded its
       translation under the second compare of that block, and the drop
       broadcast reached the enables of the answer registers.
     - high
     - The answer registers load in the first IF1 cycle of an icache block
       that is not a reread, without the kill. A killed block that loads is
       harmless, because the next block looks up for itself.
     - ``make test-fetch-lb-e`` (rereads under Sv39)

Final prediction during a supply
--------------------------------

A plan for build E made a block that hits the loop buffer while a supply
runs wait at IF0 until its FTQ entry is final, with the block that starts a
supply exempt. It was read by a reviewer with no part in it, with the
requirements, the loop-buffer and fetch sections, the RTL of fetch, the FTQ
and the loop buffer, who ran the plan's scratch change on the top-level
tests. The arming of the wait (Build E document, Loop buffer, Supply) was
added after the review, because the wait measured slower than CTRL[0]
clear at every supply start. The wait as built, with its arming, was then
read by a second reviewer with no part in it, with the requirements, the
plan and its review, the verifier's nested-loop cases and the changes of
the branch, who ran scratch changes on the top-level tests of E (cases FA1
and FA2).

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FW1
     - The plan held the issue but not the dequeue, so the waiting block
       entered the fetch buffer, whose end, direction and target are
       written only at allocation. In the cycle after the F2 write it was
       looked up with the micro-BTB's end, hit, issued together with the
       override that named it and failed in the delivery stage (five
       failures of this kind in ``lb_nest``). When IF0 does not issue in
       the override cycle, the override also sets ``e`` to 0 and the block
       misses.
     - high
     - The wait holds ``fq_ready``, so the block stays in the FTQ until it
       is final and is looked up with its final prediction. Not fixed: a
       block already in the fetch buffer keeps the fields it was taken
       with, and an override in a cycle without an issue still sets ``e``
       to 0 (README weaknesses).
     - The final-prediction phase of ``make test-fetch-lb-e``; delivery
       failures in ``lb_nest_on`` 7 on the design before, 6 with the wait
   * - FW2
     - The plan's term used the lookup hit for ``can_issue``, which put the
       IF0 lookup, the end of E's worst path, on the enables of the IF1
       registers and the fetch buffer.
     - medium
     - The term is formed from registers only (the supply register of
       ``hf_lbuf``, a final-flag register of ``hf_ftq`` and the armed
       flag) and holds the dequeue, for a block that hits or misses.
     - The unit constraints of ``hf_fetch`` time the two inputs as register
       outputs. The whole design of E was synthesized with the wait
       (Synthesis document), and the wait's own paths were not looked at
   * - FA1
     - ``uc_supply`` clears only at the end of a redirect cycle, so the wait
       held the FTQ head in the cycle of the keeping redirect that ends the
       supply. That head is F0's new entry, so the hold changed nothing but
       its issue cycle, and three nested loops with two inner loops or three
       levels took one to four cycles more than with CTRL[0] clear, where
       they had taken the same.
     - medium
     - The wait is off in a redirect cycle (``!rd_valid`` in ``lb_wait``).
     - ``make test-fetch-lb-e`` (keeping redirects with F0's entry shown in
       their cycle), and ``lb_nest_sibling_on_1`` and ``_4`` and
       ``lb_nest_three_on_3`` of ``make test-top-e``: sibling 4 and three 3
       take their base cycles or fewer, sibling 1 takes 3 cycles more with
       the enclosing-loop capture (listed)
   * - FA2
     - Any keeping redirect in a supply arms the wait, and only a backend
       redirect disarms it. In nested loops whose inner exit the backend
       resolves once an outer pass it was armed again after nearly every
       backend redirect and held 87 to 197 blocks a run, none of which F2
       then changed, which made those loops 18 to 31 cycles slower than
       without the wait.
     - medium
     - Not fixed. Arming only on a redirect that names a loop-buffer block
       was built and measured: with the IF1 hold of the next section both
       armings give those loops the same cycles, fewer than on the design
       with neither the wait nor the hold, and the narrow one made three
       other nested starts slower, by up to 131 cycles. A disarm on a clean pass needs an output of
       ``hf_lbuf`` and was not built. Listed in the README weaknesses.
     - ``lb_nest_exit_on_1``, ``_2`` and ``_5`` of ``make test-top-e``
       (listed on cycles)

Icache block behind a micro-op cache block in IF2
-------------------------------------------------

A plan for both builds made an icache or fault block in IF1 wait while the
block ahead of it is a micro-op cache block (a loop-buffer block in E) in
IF2, so that it no longer reaches IF2 while the delivery stage holds the
block handed over ahead of it. It was read by a reviewer with no part in
it, with the requirements, the final-wait plan and its review, the fetch
sections of the specification and the fetch RTL, who ran the plan's
scratch prototype on top-level tests of both builds and traced the holds.
Each fault below is fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IH1
     - The plan compared the two fetch-buffer slot bits of the IF1 and IF2
       blocks, which wrap. When a delivery-stage failure sent the issue
       order back to the head H while IF2 held H+3, a micro-op cache
       block, H waited a cycle in IF1 behind its own third successor (52
       such holds in ``uc_bogus_exit``).
     - medium
     - Epoch and slot are compared together (bits 3:0 of the FTQ pointer,
       which step by one across the FTQ wrap).
     - ``a_hold_has_cause`` in the fetch unit tests and every top-level
       run; with the slot compare it fires in ``make test-fetch-lb-e``
   * - IH2
     - The plan left three passages of the Fetch units document that the
       hold makes false: the IF1 column of the w table, the release-cycle
       read of a block behind a held IF2 block (it now reads one cycle
       later) and the failure of a released block behind a held IF2 block
       that follows the head into the stage.
     - low
     - The passages are rewritten (Fetch pipeline, Blocks held behind a
       waiting head, and Micro-op cache, Lookup and delivery), and the
       interface document's rule on icache accesses during a stage wait
       with them.
     - ``make test-fetch`` (behind_uc) and ``make test-fetch-lb-e``: no
       IF2 failure of an icache block behind the stage outside the cycle
       after a stay with the wait flag low
   * - IH3
     - The planned assertion and cover looked only at holds that should
       happen, so a term that holds too often, as in IH1, passed them.
       The hold checker had no input for the micro-op cache flag of IF2.
     - low
     - The checker gets ``if2_uc`` and checks both directions from FTQ
       pointers: ``a_behind_uc_waits`` (the block never leaves IF1 behind
       such a predecessor) and ``a_hold_has_cause`` (with the wait flag low
       it stays only behind it, or for an install, a reread or a walk
       report), with the cover ``c_behind_uc_hold``.
     - The fetch unit tests and every top-level run of both builds

Loop-predictor lookup in F1
---------------------------

A plan for build P moved the tag compares of the loop predictor from F2 to
F1 and made the direction the last select of the F2 target and end in
``hf_bpu_pred``. It was read by a reviewer with no part in it, with the
requirements, the prediction and fetch sections of the architecture, the
predictor and fetch RTL and the whole-design report of main, without
simulation. The reviewer worked through an allocation into the victim in the
F1 cycle with and without the F1 block's tag, a free, a count overflow and
an allocation with training of the victim in one update, reset and sweep in
the F1 cycle, a repair or clear and the step of the block ahead in the F1
cycle, an F1 bubble, an override or redirect that discards the F1 block, the
same start in F1 and F2, and every exit kind at either slot, and found the
lookup and the select exact. P2 is fixed in the RTL. P1 is stated in the
synthesis document and the README known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The plan called the part of the worst path from the delivery stage
       to the fetch buffer the stated exception of case U1, which covers
       only the path from the F2 inputs of ``hf_uopc_deliver`` to the queue
       write. The path from ``pop`` and ``fail`` through ``hf_fetch`` and
       ``hf_fetch_issue`` into the issue slot of the fetch buffer is covered
       by no exception, and after the change the worst path of build P
       still passes more than two units.
     - low
     - The remaining path is reported as a violation of the two-unit rule
       (Synthesis, section Loop-predictor lookup in F1), not as an
       exception. Its cut belongs to the fetch files.
     - ``make synth-hf_ifu``
   * - P2
     - The new F1 registers of the loop predictor were loaded in every
       cycle, against the rule that idle pipeline registers are held.
     - low
     - They load only with a valid F1 block. An F2 lookup always follows
       such a cycle.
     - ``make test-pred-units`` (``tb_hf_tage_loop``, which announces
       every lookup at F1 and counts hits of an entry allocated in the
       cycle before), ``test-tage-loop-e`` and both top-level suites

Capture rules of the loop buffer formed ahead
---------------------------------------------

A plan for build E formed the capture rules of ``hf_lbuf_capture`` from flops
for a cycle with and a cycle without an issue from the loop buffer, so that
``lk_issue_lb`` selects only at the registers, and took the candidate clear
and the issued pointer from a register of the issue one cycle later. It was
read by a reviewer with no part in it, with the requirements, the timing
budget, the Loop buffer section of the Build E document, the loop-buffer and
fetch RTL and the whole-design report, without simulation. The reviewer
worked through a trigger refused by the issue of its cycle in either block of
a group, an overlap trigger in the issue cycle, the issued pointer with a
redirect, ``rd_all`` or ``fence_hold`` in the next cycle, a block issued
again from the fetch buffer and a discard in the issue cycle, and found the
split exact. A later step, which also split the rules by the redirect of the
C cycle, was read by a second reviewer, who found F1 and showed it in a unit
probe against the unit model.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The plan formed the event outputs in the next cycle from copies of
       the cycle's values. After one cycle of reset in a cycle that ends a
       supply or completes a body, an event output would be high in the
       first cycle after reset, and counter 16 or 24 to 27 would read 1.
     - medium
     - The event registers stay flops, reset as before, and take the case
       split at their inputs like every other register.
     - ``make test-lbuf`` and ``make test-top-e`` (every event figure equal
       to the run before the change)
   * - E2
     - The select still puts ``lk_issue_lb`` in front of about 1,800
       register bits, so its buffer tree stays on the worst path, and the
       redirect and discard inputs still enter the rules.
     - low
     - Records 2 to 15 take no select, because only records 0 and 1 can
       differ between the cases. The residual path is stated in the
       Synthesis document, and the redirect was given cases of its own
       (F1).
     - ``make synth-e-hf_ifu`` (commit 783fdf4)
   * - F1
     - The redirect case assumed that a redirect naming any lane of the C
       group names lane 0. A redirect can name the group's second block
       and keep it without naming the first. With 46 micro-ops captured
       and the second block overflowing at its lane 2, the overflow tail
       was set where the Cycle rules set none, and the loop was barred.
     - medium
     - A fourth case for a redirect that names only the second block,
       selected ahead of the issue select.
     - ``make test-lbuf`` (``named_second``, which fails on the step
       before the fix)
   * - F2
     - The comments and the Timing section stated the false assumption of
       F1.
     - low
     - Rewritten with the fix.
     - Reading

Changes between the loop-buffer and icache paths
------------------------------------------------

A plan for build E let a loop-buffer block that passes the delivery stage's
checks leave the stage into a three-entry write queue instead of holding
fetch while older blocks drain from the decoders, released the icache block
behind it from its IF1 hold, made the FTQ head wait during a supply for its
F2 cycle instead of its final prediction, turned a loop-buffer block that
an override reshapes in IF1 into an icache block, and kept the open-block
condition across a redirect that keeps its block. It was read by a reviewer
with no part in it, with the requirements, the plan and the Build E, Fetch
units and architecture documents, without the RTL and without simulation
(R rows). A trace of nine nested-loop runs on the RTL before the change
added the wait in every supply to be measured and the order of the issue
and the clear of the open-block record. The RTL of the write queue and of
the fetch side was then read by two more reviewers with no part in it, with
the plan, its amendments and the change, who ran the unit tests and
temporary probes (W and C rows). The wait in every supply was measured and
left more pairs slower than the armed wait, so the armed wait was kept.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The D0 gate compared only with the oldest write-queue entry and
       opened in its write cycle, so a younger icache block could reach the
       micro-op queue between two write-queue blocks.
     - high
     - D0 issues a block only when it is older than every entry left after
       the cycle's write.
     - ``make test-uopc-e``; ``a_lanes_behind_queue``, ``a_queue_order``
   * - R2
     - D0's room test left out the block written by the write queue in the
       same cycle, which could put 36 micro-ops into the 32-entry queue.
     - high
     - The room test takes the written block's micro-ops in place of D1's.
     - ``a_queue_room``; ``make test-uopc-e`` (rename stopped)
   * - R3
     - A loop-buffer block could enter the write queue while an older icache
       block that still needed its window for a straddle waited in the
       output queue, and each would wait for the other.
     - high
     - A block leaves the stage only with the fetch output queue empty, so
       predecode's straddle wait decides as before.
     - ``a_push_with_queue_empty``; ``make test-top-e``
   * - R4, R12
     - The write-back of branch positions and the early redirect of a
       written block could meet predecode's in one cycle.
     - high
     - Follows from R3: the stage's write-back and redirect come in the
       cycle after the block leaves, when predecode takes no block.
     - ``a_one_position_writer``
   * - R5
     - Moving the straddle record and straddle write to the queue write
       would overwrite the next block's write-back.
     - medium
     - Both stay tied to the block leaving the stage.
     - ``make test-top-e`` (straddle runs)
   * - R6, W2
     - The icache block behind a loop-buffer block is not the head of the
       fetch buffer in the stage's check cycle by the registered flags, and
       fails in IF2 when the stage keeps its block.
     - medium
     - A forecast from registers in the hand-over cycle (``take_open``)
       lets it pass; where the forecast cannot be made it waits in IF1 as
       before. It still fails when the stage keeps a block the forecast let
       go (listed).
     - ``make test-fetch-lb-e``
   * - R7
     - The conversion put the late redirect broadcast on the ITLB and
       icache enables and could meet a prefetch probe.
     - medium
     - Decided from the override registers of ``hf_bpu`` and the IF1
       registers; no probe is issued in a conversion cycle.
     - ``hf_convert_checker``; ``make test-fetch-lb-e``
   * - R8
     - An override of history bits alone would convert a block that
       matches its record, and the open-block record was not loaded.
     - low
     - Only a change of end, direction or target converts; the record is
       loaded from the final shape.
     - ``make test-fetch-lb-e``
   * - R9
     - A converted exit block of more than four instructions takes D0's
       lanes from the block after it.
     - low
     - None found; listed in the Build E document.
     - ``lb_nest_late_4`` pair
   * - R10, R11
     - The plan's latencies were one cycle long, and the change of the
       open-block record and the conversion would have reached build P.
     - low
     - Figures corrected; both are built in E only.
     - ``make test-top`` (P figures unchanged)
   * - W1
     - The write queue waited for any block in predecode's hold register,
       also a younger one.
     - medium
     - It waits only for an older held block.
     - ``make test-uopc-e``
   * - W3, W4, W5
     - The late pop and the queue's write decision reached entry enables,
       the wait flag and the record-read select.
     - low
     - Entries load from the stage's registered state; the wait flag comes
       from flops.
     - ``make synth-e-hf_ifu``
   * - C1
     - A block taken from the FTQ in its F2 cycle and issued after the
       override kept the micro-BTB's shape in the fetch buffer.
     - medium
     - The override rewrites the block's shape in the buffer.
     - ``make test-fetch-lb-e``
   * - C2
     - Overrides of blocks far ahead of fetch ended the supply, so blocks
       of the next pass went through the icache.
     - medium
     - A redirect that keeps a block fetch has not taken does not end the
       supply.
     - ``lb_nest_open_1`` pair
   * - C3
     - The open-block record was cleared by an override that dropped the
       blocks after the open block, and an override of it did not reload
       it.
     - low
     - The record is kept for each issued block and cleared only by a
       redirect that drops that block.
     - ``make test-fetch-lb-e``

Write queue, enclosing-loop bar and micro-op cache sets
-------------------------------------------------------

Four changes were read by a reviewer with no part in them:

* whole-block writes of the write queue behind D1's lanes, two entries a
  cycle;
* no bar for an enclosing loop whose body the miss count empties;
* in build P, the clear of both ways of a replaced two-way line;
* in build P, the fold of a block's start parcel pair into its micro-op
  cache set.

The reviewer had the requirements, the Build E, Interface, Fetch units and
Design review documents and the descriptions of the changes, and read the
RTL only where those left a fact open. The cases were worked by hand.
Verilator lint of both builds, the Yosys structural checks of build E and a
Yosys gate-depth count of the write queue alone were run, and nothing was
simulated. No case was found that loses, duplicates or reorders a block,
delivers wrong micro-ops or hangs, and every fault found is low (rev rows).
The RTL of the first two changes was then read in full by a second reviewer
with no part in them, who ran the unit testbenches of the micro-op path and
of the control unit, also on other seeds, and added bench cases for the
write cycle of two entries (cr rows). Neither reviewer ran synthesis or a
top-level suite.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - rev-2
     - The write queue's second entry was steered into the queue write by
       its write decision, which follows the room sums and the order
       compares of both entries. Counted alone in two-input gates, the write
       data path of ``hf_uopc_write_queue`` deepened from 26 to 44 levels,
       and the D0 gate from 26 to 31.
     - low
     - The write is decided and placed from registers (Build E document,
       Decode, Write queue). The second entry is placed behind the head's
       micro-ops in every cycle, and its write decision gates only the
       valid bits. Counted the same way with D1's count included, the write
       data fell from 38 to 18 levels and the D0 gate from 34 to 22.
     - ``make test-uopc-e`` (the same micro-op, block and write counts
       before and after); ``make test-top-e`` (unchanged spans)
   * - rev-3
     - The Build E document described the write queue as writing only with
       D1 empty, one block a cycle, and had no event bit for a second
       block.
     - low
     - Decode, Write queue, its assertion table and Events are rewritten.
     - Reading
   * - rev-4
     - Counter 14 can step by two in a cycle, but the control-unit test
       never raised the second event bit, and the top-level runs bounded
       the counter only from below.
     - low
     - ``tb_hf_ctl`` in E raises bits 0 and 7 together in three rounds and
       requires counter 14 to read 19. The ``lb_lanes`` runs require
       counter 18 to be N times counter 14 where every block holds N
       micro-ops, so a lost second count fails them.
     - ``make test-ctl-e``; ``make test-top-e`` (``+lb_block_uops``)
   * - rev-5
     - The reference model was changed to bar only at a watch emptying,
       while the Build E document still barred the loop at a miss-count
       emptying.
     - low
     - The Enclosing loops rule is rewritten, with the bar kept when the
       watch and the miss count empty a body in the same cycle, and the
       model follows it.
     - ``make test-lbuf`` (nest case)
   * - rev-6
     - ``lb_nest_turns_on`` met the supply rule after the capture change
       but stayed in ``TOP_E_XFAIL``, and the reasons of the
       ``lb_nest_vary``, ``lb_nest_shared`` and ``lb_nest_exit`` runs still
       say that the outer body is emptied and barred. A later slowdown of
       the run would fail nothing.
     - low
     - The run and the other runs that now pass left the list, and the
       reasons were rewritten from the figures of ``make test-top-e``.
     - ``make test-top-e`` summary
   * - rev-7
     - ``lb_nest_tiny_3_on`` met the supply rule with the set fold but
       stayed in ``TOP_XFAIL`` with a reason that no longer held. The fold
       also moved ``refill_calls`` off its case (a wait of 7 cycles against
       13), and the change widened its stalls instead of keeping the run.
     - low
     - ``lb_nest_tiny_3_on`` leaves ``TOP_XFAIL``. ``refill_calls`` keeps
       its stalls of 20 to 120 cycles and is listed as a cover failure, and
       ``refill_calls_long`` runs with stalls of 20 to 160 cycles and
       reaches the case.
     - ``make test-top`` (``lb_nest_tiny_3`` pair, ``refill_calls_long``)
   * - rev-8
     - The Interface document gave the micro-op cache set as ``VA[9:5]``,
       while the RTL and the unit testbenches form the folded set.
     - low
     - The set rule of the Interface document is rewritten.
     - ``make test-uopc``; reading
   * - cr-1
     - The head's write decision waited on a count of D1's valid bits, two
       adds and a compare, and it drives the stage's open flag, so the
       chain reached ``pop`` and ``pop_known`` of the delivery stage and the
       fetch-buffer pop. D0's room test selected among sums behind the
       write decisions, and ``uc_delivered`` added two counts behind the
       late drop compares.
     - medium
     - As rev-2. The limits are read from thermometer codes of D1's valid
       bits and the entry counts, D0's room test compares the three outcomes
       in parallel, and the supplied count selects a pair sum formed from
       registers. The path to ``open`` fell from 21 to 18 levels.
     - ``make test-uopc-e``; ``a_d1_prefix``, ``a_write_whole``
   * - cr-2
     - A redirect that keeps the head, in the cycle of a write of two
       entries, drops the second entry's lanes in the micro-op queue.
       ``a_soft_redirect_spares_queue`` required that no lane written in
       such a redirect's cycle be cleared and stopped the unit testbench,
       although the data were right. No such redirect names a write-queue
       entry at the top level.
     - low
     - The assertion covers the entries already in the queue, and
       ``a_soft_redirect_clears_behind_named`` allows cleared lanes in a
       write only beside a live lane of the named block.
     - ``make test-uopc-e`` (a keeping redirect of the head in a
       two-entry write)
   * - cr-3
     - The shared micro-op testbench left ``uc_lk_keep`` and ``uc_lk_drop``
       unconnected, so under random initial state the loop-buffer checker
       failed in the first cycles on seeds other than that of the target.
     - medium
     - Both inputs are tied low. ``tb_uopc_e`` passes with seeds 1 to 10.
     - ``make test-uopc-e``, ``make test-uopc-p``
   * - cr-4
     - ``around_reg``, ``hold_count_reg`` and ``hold_left_reg`` of
       ``hf_lbuf_capture`` are not reset. The capture change reads the
       around flag at one more place.
     - low
     - The three registers reset with the capture state.
     - ``make test-lbuf``; the top-level runs from random initial state

Supply-wait arming and rejoin at an override's target
-----------------------------------------------------

Two further changes of build E were read by a reviewer with no part in
them: the arming of the supply wait by a redirect that drops the block
whose IF0 miss ended a supply, and the rejoin of F0's new block at the
target of an override of an issued icache block. The reviewer had the
requirements, the Build E, Fetch units and Design review documents and the
descriptions of the changes, read the RTL where they left a fact open, ran
the fetch and loop-buffer unit testbenches on copies, and traced the input
cone of the loop buffer's record select in Yosys. An earlier form of the
rejoin, which used the drop broadcast, was read in the first review of the
section above (rev-1, rev-9 and rev-10).

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - rev-1, rv2-3
     - The rejoin flag was formed with the drop broadcast and the rewound
       fetch pointer, so the record that the IF0 lookup compares waited for
       the redirect merge, against the Timing section.
     - low
     - The flag is formed from the override registers, the fetch-buffer
       flags of the named block, a register of a backend redirect in the
       previous cycle and a compare of pointer registers.
     - ``make test-fetch-lb-e`` (``a_rejoin_after_override``);
       ``make test-top-e``
   * - rv2-1
     - With the wait disarmed and IF0 issuing each block in F0's cycle, the
       block after the exit block misses and ends the supply, and F2's
       override of the exit block reaches fetch two cycles later. No supply
       runs then, so the wait stays disarmed and the exit block fails in
       the delivery stage in every pass.
     - medium
     - None yet. The arming covers an override in the cycle right after
       the miss, the case of ``lb_nest_sibling_on_4``. Keeping the miss
       flag for two cycles was proposed and not built.
     - Not covered; the known issues list it
   * - rv2-2
     - The commit that first armed the wait described a wider rule than
       the one built, and a comment read as if that redirect disarmed it.
     - low
     - The Build E and Fetch units documents and the comment state the
       rule as built.
     - Reading
   * - rv2-4
     - A compare of record ``e``'s start with the override target sat on
       the path into the record select although it changed no result.
     - low
     - Removed, in the RTL and in the loop-buffer model.
     - ``make test-lbuf``
   * - rev-10, rv2-5
     - No assertion or cover checked when fetch raises the rejoin, the
       fetch testbench left it unconnected, and no loop-buffer case had
       several records at the target.
     - low
     - ``a_rejoin_after_override``, ``c_rejoin`` and ``c_rejoin_hit`` in
       the conversion checker, the flag connected and counted in
       ``tb_fetch_lb``, and two ``lbuf.rejoin`` cases with three records at
       the target. The terms for an older buffered block and a restart in
       the previous cycle are still reached by no unit case.
     - ``make test-fetch-lb-e``, ``make test-lbuf``
   * - rv2-6
     - When no block issues in the override's cycle, the rejoin is lost and
       a block at a target other than the head misses.
     - low
     - None. It costs a supply and is not slower than with CTRL[0] clear.
     - Not covered
   * - rev-9, rv2-7
     - The Fetch units and Build E documents lacked the read of the block
       behind a record that ends with a first half, the rejoin port and
       ``if1_final_reg``, and ``lb_nest_cross_on_1`` stayed listed with a
       stale reason.
     - low
     - Documents amended, the run taken off ``TOP_E_XFAIL``.
     - Reading; ``make test-top-e``

Port-timing plans for the unit budget
-------------------------------------

Six plans moved the cycle in which unit ports are driven or used, so that no
path runs from a unit input to a unit output (Architecture, section Timing
budget). They cover the prediction units, the delivery stage and its
neighbours, the fetch units, predecode with the loop buffer, the micro-op
cache and the FTQ. A reviewer with no part in the plans read them against the
requirements, the Architecture, the Interface specification and the earlier
sections of this document, and read the RTL of the units concerned, the
synthesis constraints and the logs of the latency runs where a claim needed
checking. The reviewer ran no simulation and no synthesis, rechecked timing
by arithmetic on the budget only, and did not measure the plans' synthesis
figures again. None of the plans is built.

The arithmetic took late inputs at 1,000 ps and other unit inputs at 625 ps,
with unit outputs settled by 625 ps. An output that depends in its cycle on
any input of its unit breaks the rule whatever its depth, also when that
input leaves a flop of another unit (``pe_final``, ``pd_ready``,
``lk_final``, ``fence_hold``, ``uc_pop``). Several plans counted such inputs
as flops and so kept the path they set out to remove. A change was not
accepted when it needs a new timing exception on a real path, softens a check
or changes the specified behaviour at the ports.

The cycle counts below are those logged for the current RTL. In
``make test-top``, lat_uc_hit, lat_uc_straddle and lat_uc_cold_ubtb reach
rename in 5 cycles (limit 5), lat_ic_straddle, lat_ic_full and lat_ic_refill
in 8 (limit 8), and rate_jchain128 shows at most 2 bubbles (limit 2). In
``make test-top-e``, lat_lb reaches rename in 5 cycles (limit 5).

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - Plan
     - Case
     - Verdict
   * - Prediction units
     - Backend redirect sent straight to the FTQ hold, drop and allocation
       outputs
     - Unsound as written, sound with pt-R1 and pt-R2
   * -
     - Early redirect taken from a register
     - Unsound (pt-R3 to pt-R5)
   * -
     - Micro-BTB lookup into the FTQ allocation
     - Unsound (pt-R6)
   * -
     - F2 prediction written to the FTQ and the delivery stage at F3
     - Unsound (pt-R7, pt-R8)
   * -
     - Loop fields of ``hf_tage`` from the BTB slot offsets
     - Sound with pt-R9
   * -
     - Translation mode registered for ``alloc_va_bad``
     - Unsound (pt-R10)
   * - Delivery stage and neighbours
     - Leave decision, the drop
     - Unsound as written, sound with pt-R11 and pt-R12
   * -
     - Leave decision, F2 of the next block (case U1), registered next
       prediction
     - A miss of the 5-cycle target, acceptable only when listed (pt-R13)
   * -
     - Leave decision, F2 of the next block, the straddling micro-op
       written a cycle later
     - Unsound (pt-R14)
   * -
     - Leave decision, terms of build E
     - Unsound (pt-R15, pt-R16)
   * -
     - Write queue of build E
     - Unsound (pt-R17)
   * -
     - Events, micro-op counts and wires through ``hf_uopc``
     - Events unsound (pt-R18), the ``ue_ptr`` wire sound
   * - Fetch units
     - IF0 selection and lookup
     - Unsound (pt-F1 to pt-F5)
   * -
     - Hand-over to the delivery stage
     - Sound with pt-F6
   * -
     - Build E, override of the IF1 loop-buffer block
     - Registered compare unsound (pt-F7), read of every block rejected
       (pt-F8)
   * -
     - Sub-units alone
     - Sound as text, with ``new_way`` depending on the IF0 case
   * - Predecode and loop buffer
     - ``fp_ready`` and ``pe_ptr`` of ``hf_pdec``
     - Unsound (pt-D1 to pt-D4)
   * -
     - IF0 lookup outputs of ``hf_lbuf``
     - Unsound as a cure (pt-D5)
   * - Micro-op cache
     - IF0 lookup, address sent a cycle ahead
     - Unsound as written (pt-U1, pt-U2)
   * -
     - IF0 lookup, result registered
     - Misses the 5-cycle target, as the plan says
   * -
     - IF2 full-tag check
     - Sound with pt-U3
   * -
     - Fill event
     - Sound with pt-U4
   * - FTQ
     - Reads by an input pointer from registered views
     - Unsound as written (pt-Q1 to pt-Q3)
   * -
     - Allocation bypass and rewind into IF0
     - Unsound (pt-Q4)
   * -
     - Commit outputs from registers
     - Unsound (pt-Q5)
   * -
     - ``tr_valid`` without ``pred_flush``
     - Sound with pt-Q6
   * -
     - Hold at the macro pins of ``hf_ftq_train``
     - Unsound (pt-Q7)

The reviewer found no fault in these cases:

* the micro-BTB rate of one block a cycle and the two-bubble main-BTB rate
  with the micro-BTB, IF0 and allocation changes, because every block moves
  by the same cycle;
* a full FTQ with its reserve under the micro-BTB and IF0 changes;
* a backend redirect one cycle before or after an early redirect taken from
  a register, which keeps today's arbitration;
* the fill event of the micro-op cache apart from pt-U4;
* the fetch sub-units against the stated ``cmp_tag`` exception.

.. list-table::
   :header-rows: 1
   :widths: 4 38 7 30 21

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - pt-R1
     - The commit hold moves to ``hf_ftq`` with only ``be_rd_valid`` and
       ``be_rd_ptr``, so the straddle remap and ``be_keep`` are lost. A
       mispredicted 32-bit transfer at parcel 15 of A, with B allocated at
       parcel 0: A's commit arrives with the redirect in cycle 0 and is held
       naming A, and B's commit arrives in cycle 1. ``commit_fire`` takes one
       commit in cycle 1, so B's commit is lost and ``commit_reg`` lags from
       then on.
     - high
     - Not built; ``hf_ftq`` forms the hold from the port with the terms
       ``hf_bpu_redirect`` uses now (kind, first, offset, rvc and its own
       next-entry allocation test), so the held pointer is B in the remap
       case.
     - Not covered
   * - pt-R2
     - The plan does not say that the F0 issue inside ``hf_bpu``
       (``alloc_fire`` with the checkpoint row, table reads, return-stack
       stages and ``pc_load``) still excludes ``be_take``, nor that
       ``hf_ftq`` must not fold ``be_rd_valid`` into ``alloc_ready``, which
       would be a new path from a 1,000 ps input to an output.
     - low
     - Not built; the plan states both. ``hf_bpu`` keeps ``be_take`` on its
       own issue, and ``hf_ftq`` gates only its own enqueue with the port
       valid.
     - Not covered
   * - pt-R3
     - Taking the early redirect from ``er_wait_reg`` still uses
       ``lk_final``, an input of ``hf_bpu``, in the take cycle, and
       ``er_hcnt``, ``er_hbits``, ``rec_pathbit``, ``er_target_ovf`` and
       ``er_ret_addr`` are formed from ``lk_start_pc`` and ``lk_slot_*`` of
       that cycle. ``rd_*``, ``drop_*``, ``alloc_valid`` and ``f1_live``
       stay paths from input to output. One more register in
       ``hf_uopc_deliver`` changes nothing at the ports of ``hf_bpu``.
     - medium
     - Not built; everything the broadcast uses is registered. ``hf_ftq``
       loads an lk view from ``er_ptr``, taken from the source, in the
       arrival cycle, and ``hf_bpu`` registers the final flag and the
       derived fields in the next cycle and broadcasts from its own flops.
       That costs two cycles per early redirect, which the plan must state.
     - Not covered
   * - pt-R4
     - A delayed early redirect lets wrong-path micro-ops reach rename. The
       delivery stage pops X, a line cut at a jump, in cycle p, and
       ``er_valid_reg`` is seen in p+1, where ``er_take`` now drops the
       fall-through block Y. With the broadcast in p+2 (p+3 with pt-R3), Y
       pops in p+1, is written to the micro-op queue and is shown to rename
       in p+2, because ``hf_uopc_queue`` shows its group from ``valid_reg``
       without a drop mask.
     - high
     - Not built; the delivery stage holds every younger block from its own
       flop while an early redirect is raised and not yet broadcast, or the
       queue masks the shown group with the pending early redirect.
       Redirects raised by predecode have two cycles of slack and must be
       checked again for a delay of two cycles.
     - Not covered
   * - pt-R5
     - The added cycles move the figure of a backend redirect to a line
       that ends at a jump (Fetch units, section Lines that end at a jump,
       and case Q3), and the plan does not restate it.
     - low
     - Not built; the figure is restated. No target of the requirements
       covers it.
     - Not covered
   * - pt-R6
     - Both options for the micro-BTB lookup fail. A stated exception is
       not accepted, and the extra cycle takes the micro-op cache hit from
       today's 5 cycles to 6 (limit 5, the plan counted 4 to 5), lat_lb to
       6 (limit 5) and lat_ic_straddle to 9 (limit 8). A redirect path that
       skips the bypass is the registered fetch head (T8, Q1 to Q4), which
       the plan does not describe and which has open faults (pt-F1 to
       pt-F4).
     - medium
     - Not built; no fix inside this case. ``alloc_*`` is listed as a
       miss, or is taken up with the registered fetch head once pt-F1 to
       pt-F4 are resolved.
     - ``make test-top`` (lat_uc_hit, lat_ic_straddle) and
       ``make test-top-e`` (lat_lb) measure the added cycle
   * - pt-R7
     - Writing the F2 result at F3 delays every first block. On a micro-op
       cache hit, N's final prediction arrives from F3 in cycle 4 and the
       stage can only register it (using it at once is the U1 path again),
       so rename sees N in cycle 6 (limit 5). Through the icache, predecode
       accepts N at IF3 only when its entry is final, at the end of cycle
       4, so 7 cycles become 8, and the straddle case waits for N+1's F3
       write in cycle 5 and takes 9 (limit 8). The U1 case with the
       registered next prediction (pt-R13) becomes 7.
     - medium
     - Not built; no fix keeps both the rule and the targets. The ``f2_*``
       paths are listed as a miss.
     - lat_uc_hit and lat_ic_straddle of ``make test-top`` measure the
       added cycle
   * - pt-R8
     - ``f2_meta`` and the F2 slots become bare flop outputs of ``hf_bpu``
       written straight into the macros of ``hf_ftq_train``. Such a pin
       misses the 50 ps macro hold at BC and a register does not help
       (Architecture, sections Fetch target queue and Global history and
       TAGE), so the whole design loses the hold margin it has today.
     - medium
     - Not built; one gate between flop and macro pin in ``hf_ftq_train``
       (the write select, as the BTB arrays have), with the BC hold figure
       from ``make synth-hf_ifu``.
     - Not covered
   * - pt-R9
     - The loop tag formed at training from the block start and the slot
       offset must use the F2 slot offsets held in the FTQ
       (``tr_slot_off``) and the window of ``tr_start_pc``. The predecoded
       offsets (``tr_pd_off``) differ after a BTB miss or a cut and would
       train another entry, against the rule that every commit update uses
       the tags of its prediction. ``hf_tage`` also still needs the F2 slot
       offsets, into registers only, to step the speculative counts of the
       entries it used.
     - low
     - Not built; the plan states both, and the ``hf_tage`` interface
       table, its monitor and the loop-predictor model change together.
     - Not covered
   * - pt-R10
     - Registering ``priv`` and ``satp`` drops the port rule that they may
       change while no fetch block is outstanding. A predictor sweep ends in
       cycle t with no block in the FTQ, ``satp`` changes from Bare to Sv39
       in t+1 and F0 allocates the saved target in t+1. Today the block is
       checked under Sv39. With the registered mode it is checked under
       Bare, so a start that is invalid only under Sv39 is fetched as valid.
     - medium
     - Not built; the port rule is kept. Without a change that keeps it,
       ``alloc_va_bad`` (-573.6 ps in ``make synth-hf_bpu``) is listed as a
       miss.
     - Not covered
   * - pt-R11
     - The claim that the write queue of build E already clears every lane
       against the drop is false for the block being pushed. With ``pop``
       no longer gated by ``quiet`` and the decoders busy (``pass_open``
       low), an override in cycle t names an older block and drops X in the
       stage. X is pushed in t, the drop is gone in t+1, and X stays alive
       and is later written to the queue and shown to rename. Its FTQ
       pointer is handed out again, so no later drop by pointer is certain
       to remove it.
     - high
     - Not built; the push and the pass in ``hf_uopc_write_queue`` are
       qualified with ``!dropped(stage_ptr)``, a late input clearing a valid
       bit, or the write queue keeps a pop gated by ``quiet``. The P write
       is already covered by ``in_live`` of ``hf_uopc_queue``.
     - Not covered
   * - pt-R12
     - ``quiet`` also holds ``fence_hold``, and the plan masks ``pop`` and
       ``fail`` in ``hf_fetch`` only with its own view of the drop. The
       stage's own registers behind ``pop`` (``er_valid_reg``,
       ``sw_valid_reg``, ``uw_valid_reg``, ``head_skip_reg``) must keep the
       pop gated by ``quiet``, or a dropped block writes the FTQ entry that
       is handed out again. ``hf_uopc_deliver`` is also missing from the
       constraints' list of units whose ``rd_*`` ports arrive at 1,000 ps,
       although its ``rd_all`` is the port valid, so its figure of
       -709.2 ps in ``make synth-e-hf_uopc_deliver`` is optimistic.
     - low
     - Not built; the plan states the ``fence_hold`` mask and the internal
       pop. Adding ``hf_uopc_deliver`` to that list tightens a check and is
       allowed.
     - Not covered
   * - pt-R13
     - With the registered next prediction only, a backend redirect to a
       block whose line keeps a first half reaches rename in cycle 6 (limit
       5). lat_uc_straddle samples no such redirect (``straddle_samples=0``)
       and case U1 notes that its redirects were not checked for this case,
       so neither today's 5 cycles nor the 6 is measured.
     - medium
     - Not built; acceptable only as a listed miss, with a test that
       samples the case, kept and listed if it fails.
     - Not covered (lat_uc_straddle samples no such redirect)
   * - pt-R14
     - Delivering the block without its straddling micro-op, and that
       micro-op alone a cycle later, fails twice. A redirect to the 32-bit
       instruction at parcel 15 itself starts a block whose line holds only
       that micro-op, so nothing is delivered in cycle 4 and it reaches
       rename in cycle 6. When the straddle check of the second write fails
       (B's parcel-0 prediction disagrees), the block goes through the
       icache, which delivers its earlier micro-ops a second time, so rename
       sees them twice.
     - high
     - Not built; rejected. A partial refetch would be a new feature.
     - Not covered
   * - pt-R15
     - ``head_forbid`` is named as a cause into ``pop_known`` and not
       treated. In build E the forbid is an input and reaches ``pop``,
       ``fail`` and ``pop_known`` in its cycle. Registering it as build P
       does is unsafe in E: predecode can start holding a first half that
       needs the stage block's window in the cycle the stale forbid lets
       that block leave from the loop buffer, and predecode then waits for a
       window that the icache never fetches.
     - medium
     - Not built; the forbid is formed a cycle ahead from predecode's
       next-state hold (a new output of ``hf_pdec`` from its registers), so
       the stage reads a flop equal to today's value, or the path is
       listed.
     - Not covered
   * - pt-R16
     - ``leave_open`` (``count_reg != FULL || head_write``) registered as a
       plain copy loses a block. With one free entry in cycle t, the stage
       pushes X in t and the copy says open in t+1, while the queue is full
       and ``head_write`` is low because D0 holds an older block. Y then pops
       into the full queue. ``tail_load`` uses the real flag and does not
       load Y, while the count steps past FULL, so Y is lost and the count
       no longer matches the entries.
     - high
     - Not built; the flag is formed as build P forms ``room_reg``, from the
       count after this cycle's push and leaves, and resets closed.
     - Not covered
   * - pt-R17
     - Judging the write queue only inside ``hf_uopc`` changes the budget's
       definition of a unit as a module with its own file (Architecture,
       section Timing budget), which needs a review of that text. Both
       options leave ``stage_pop`` through ``pass`` to ``write``,
       ``write_valid`` and ``write_live`` in the cycle of the pop, across
       the delivery stage, the write queue and the micro-op queue, and the
       drop case does not register ``pop``.
     - medium
     - Not built; the stage's pass write reaches ``hf_uopc_queue`` as in
       build P, selected there with a registered ``pass_open``, the drop is
       applied in the queue (``in_live``), and the write queue forms its
       own outputs from registers.
     - Not covered
   * - pt-R18
     - Registering the events in ``hf_uopc`` in front of the register of
       ``hf_ctl`` moves them at the APB port. Counters 14, 17 and 18 count
       two cycles after the event instead of one, and an event of the cycle
       of a CMD[1] write reaches ``hf_ctl`` a cycle after the clear and
       survives it (Interface specification, section APB slave).
     - medium
     - Not built; ``hf_ctl`` adds the registered bits without a second
       register and masks them with its own registered copy of the clear,
       as for the fill event (pt-U4, pt-X2).
     - Not covered
   * - pt-F1
     - The plan kills a presented block in IF1 with ``if1_kill =
       dropped(if1_ptr_reg) || fence_hold``, which tests the drop of the IF1
       cycle, while a backend drop exists only in its arrival cycle. A
       backend redirect in cycle 0 while the head register presents an old
       block issues that block in cycle 0. It enters IF1 in cycle 1 with no
       drop active and is fetched and delivered ahead of N.
     - high
     - Not built; the IF1 valid bit is cleared at the end of the presenting
       cycle with that cycle's drop (a late input clearing a valid bit), and
       the buffer's issue step does not count the block.
     - Not covered
   * - pt-F2
     - Case Q1 has the two restart blocks read the ITLB and the icache on a
       micro-op cache hit and changes the power checker. That contradicts
       the requirement that the icache and decoders are clock-enabled off
       on a hit, and softens a check. The lookup plans of the micro-op cache
       and the loop buffer rest on the same rule.
     - medium
     - Not built; a restart lookup that meets the rule without the icache
       read, or the ``lk_*`` paths listed as a miss.
     - Not covered
   * - pt-F3
     - Case Q2 lets no restart block hit the loop buffer. lat_lb samples
       only redirects whose first block the loop buffer supplies and
       requires 250 of them, so it loses every sample and fails, and the
       5-cycle loop-buffer target is no longer met.
     - medium
     - Not built; Q2 is rejected as it stands. The first block must be able
       to hit the loop buffer within 5 cycles.
     - ``make test-top-e`` (lat_lb) measures the case
   * - pt-F4
     - Outputs are still reached from inputs. ``fq_ready`` follows
       ``fence_hold`` and, in build E, the lookup answer (``uc_lk_hit``,
       ``uc_lk_start`` through ``f2_hit`` and ``lb_try`` into ``lb_wait``),
       which stays an input even when ``hf_lbuf`` registers it, and the
       override fields of ``hf_bpu`` through ``try_keep``. ``uc_lk_issue``
       follows ``fence_hold``, and ``uc_pop`` and ``uc_fail`` through
       ``turn``, ``turn_fail`` or ``behind_wait``, ``way_replay``,
       ``replay_now`` and ``can_issue`` (the path of case P1).
     - medium
     - Not built; each AND moves into the capturing unit. ``hf_ftq`` gates
       its fetch pointer with ``fence_hold`` and the hit terms, the micro-op
       cache or loop buffer gates its own index registers, and ``hf_fetch``
       keeps internal copies for its registers. The cut of P1 for
       ``uc_pop`` and ``uc_fail`` must be planned here.
     - Not covered
   * - pt-F5
     - The IF0 case relies on the lookup address a cycle ahead from the
       micro-op cache plan, which does not exist for N (pt-U1).
     - medium
     - Not built; as pt-U1.
     - Not covered
   * - pt-F6
     - The first option for the hand-over, in which the delivery stage
       returns the take, puts ``uc_cmp_ok`` and the stage's pop on a take
       output of ``hf_uopc_deliver``, again a path from input to output.
       Only the second option, a copy of the decision in ``hf_fetch``,
       holds, and two copies of one decision can diverge (``slot_no_uc``,
       fence, drop).
     - low
     - Not built; the second option only, with an assertion that the take
       in ``hf_fetch`` equals the stage's take in every cycle.
     - Not covered
   * - pt-F7
     - ``if1_ptr_next`` and the try shape for the next cycle are next-state
       values of IF0's issue, which depends in its cycle on ``fq_*``,
       ``uc_lk_hit``, ``uc_lk_rec_*``, ``rd_*``, ``uc_wait`` and
       ``replay_now``. They become new outputs reached from inputs, and the
       path from ``hf_ftq`` or ``hf_lbuf`` through ``hf_fetch`` to
       ``hf_bpu`` crosses three units.
     - medium
     - Not built; ``hf_bpu`` compares F2's block with the candidates known
       from flops at the start of the cycle (the IF1 block and the block IF0
       presents from its register) and registers both results, and
       ``hf_fetch`` picks with its own registered issue flag. The try shape
       then comes from a registered loop-buffer lookup.
     - Not covered
   * - pt-F8
     - Reading the loop buffer for a block whose data are discarded needs a
       stated exception to the power rule, which softens a requirement and
       its checker.
     - medium
     - Not built; rejected.
     - Not covered
   * - pt-D1
     - ``head_ptr_next`` of ``hf_fetch_outq`` follows its pop, which takes
       ``fp_accept`` from ``hf_pdec``, the drop broadcast (``rd_*`` at
       1,000 ps) and ``fence_hold``, and ``pe_ptr_next`` of ``hf_pdec``
       takes ``head_ptr_next`` and the next state of the hold. Two new
       paths from input to output replace the one removed, the path from
       ``hf_fetch_outq`` through ``hf_pdec`` to ``hf_ftq`` crosses three
       units, and a late input selects an FTQ row in its arrival cycle.
     - medium
     - Not built; ``hf_ftq`` keeps views for the pointers known from flops
       at the start of the cycle (hold pointer, output-queue head, the entry
       after it, the IF2 block), each with the F2 write bypass, and
       ``hf_pdec`` selects among them with its own registered state.
     - Not covered
   * - pt-D2
     - ``fp_accept`` formed from flops only still uses ``pe_final``, a
       register of ``hf_ftq``, and ``pd_ready``, a register of
       ``hf_uopc_ibuf``. Both are inputs of ``hf_pdec``, so ``fp_accept``
       still runs from input to output.
     - medium
     - Not built; ``hf_pdec`` sends only its own register terms.
       ``hf_fetch_outq`` ANDs ``pe_final``, ``pd_ready``, the drop and
       ``fence_hold`` into its own pop, and ``hf_pdec`` forms the same
       accept for its registers.
     - Not covered
   * - pt-D3
     - The next pointer is taken as the hold's next state or the
       output-queue head after this cycle's pop, which leaves out a push
       into an empty queue. That is N after every backend redirect, pushed
       at IF2 in cycle 3 and checked at IF3 in cycle 4. The view is loaded
       for the stale pointer in the head slot, so N is checked against
       another entry's end, direction and target, or it waits a cycle
       (icache hit 8, straddle 9).
     - high
     - Not built; the IF2 block is a candidate, as in pt-D1.
     - Not covered
   * - pt-D4
     - The plan says that a redirect cycle pops nothing, as now, but a
       redirect that spares both blocks (``rd_hold`` low) pops today. If
       ``hf_fetch_outq`` stops its pop on any ``rd_valid``, keeping
       redirects gain a cycle. If the view is cleared on any drop rather
       than a drop of its own pointer, a surviving block loses a cycle.
     - low
     - Not built; today's ``rd_hold`` is applied exactly (it needs the hold
       pointer of ``hf_pdec`` as a register output), and the view is
       cleared only when its pointer is dropped.
     - Not covered
   * - pt-D5
     - The cure proposed for the IF0 lookup outputs of ``hf_lbuf`` is the
       registered fetch head. Its restart rule loses lat_lb (pt-F3), and the
       address a cycle ahead exists for N only as the late port target
       (pt-U1).
     - medium
     - Not built; as pt-F3 and pt-U1, or the ``lk_*`` outputs of
       ``hf_lbuf`` are listed as a miss.
     - Not covered
   * - pt-U1
     - ``lk_next_va``, said to be formed from the FTQ read and issue
       registers one stage earlier, exists nowhere as a value formed from
       flops. For N after a backend redirect the only earlier source is
       ``s_redirect_target`` in cycle 0, a late input that may address a
       macro but not select the 32-to-1 partial-tag flops. For a block
       bypassed from allocation while fetch has caught up, the start in the
       cycle before is F0's next-address select inside ``hf_bpu``. In
       general the next IF0 block follows this cycle's issue decision
       (``rd_*``, ``replay_now``, ``uc_wait``, ``fq_valid``), so
       ``lk_next_va`` is a path from input to output of ``hf_fetch`` and
       ``lk_*`` cannot stay the same cycle for cycle. With the registered
       fetch head only N remains: its select and compare in cycle 1 miss
       (``ptag_reg`` to ``lk_way`` alone is -115.9 ps in
       ``make synth-hf_uopc_cache``), and a cycle later rename sees it in
       cycle 6 (limit 5).
     - medium
     - Not built; N gets a path that meets the rule (for example partial
       tags for the lookup in a macro addressed by the port target in cycle
       0, as the late-input rule allows, with figures), or ``lk_*`` is
       listed as a miss.
     - Not covered
   * - pt-U2
     - The registered copy of the set must also follow ``uc_inv_all``
       (``fence.i``, ``sfence.vma``) and reset. Only fills are named.
     - low
     - Not built; the copy reloads or clears on an invalidation and resets
       invalid.
     - Not covered
   * - pt-U3
     - The premise that ``satp`` and ``priv`` change only behind a fence
       that squashes fetch and invalidates the cache is wrong, because the
       interface also allows a change with a flush or restart redirect or
       with no block outstanding. The conclusion holds, because a flush or
       restart drops every IF1 and IF2 block in the change cycle and
       otherwise none is outstanding. ``rd_va`` adds 48 outputs to the
       ``uc_wait`` paths, which already end 19.3 ps past the output budget
       (UD2).
     - low
     - Not built; the reason is restated and the ``rd_va`` figure is given
       under the existing ``uc_wait`` input delay.
     - Not covered
   * - pt-U4
     - The rule that ``hf_ctl`` masks the registered event in the clear
       cycle is ambiguous, because the event of the clear cycle arrives one
       cycle after the clear.
     - low
     - Not built; the event is masked with the registered copy of the clear
       in ``hf_ctl``, as in pt-R18, with one rule for every event registered
       at its source.
     - Not covered
   * - pt-Q1
     - Reading the backend repair fields (bl) a cycle later delays B's
       corrected history bits (``hcnt`` and ``hbits`` from the F2 slots) and
       the straddle remap (``bl_next_alloc``) to cycle 2. N issues its table
       reads in cycle 1 from folds that already hold B's bits
       (Architecture, section Redirect timing and history restore), so N
       moves to cycle 2: micro-op cache hit 6, icache 8 and straddle 9
       (limits 5 and 8).
     - medium
     - Not built; bl stays a listed miss, or the repair fields are read from
       a macro copy addressed by the port pointer (allowed for a late
       input), with figures.
     - lat_uc_hit and lat_ic_straddle of ``make test-top`` measure the
       added cycle
   * - pt-Q2
     - A reader that sends the pointer it will present in t+1 sends a
       next-state value formed from inputs: the take pointer (IF1 advance
       by ``ic_rd_ready``, reread, ``uc_wait``), pe (pt-D1) and lk
       (``er_valid`` of the cycle). Each is a new path from input to output
       in ``hf_fetch``, ``hf_pdec`` or ``hf_bpu``.
     - medium
     - Not built; views are loaded for candidate pointers known from flops
       (the IF1 and IF2 blocks for ue and un, the list of pt-D1 for pe,
       ``er_ptr`` straight from the source for lk), and the reader selects
       with its own registers or into them.
     - Not covered
   * - pt-Q3
     - ``hf_ifu`` ties ``de_ptr`` to zero, so ``de_*`` has no reader in the
       whole design and fails only in the unit run.
     - low
     - Not built; the port is removed instead of given a view.
     - Not covered
   * - pt-Q4
     - Both options for the allocation bypass and the rewind into IF0 fail.
       A stated exception is not accepted, and the extra cycle misses the
       5- and 8-cycle targets and lat_lb. The registered fetch head (T8, Q1
       to Q4), the only candidate, is not mentioned.
     - medium
     - Not built; listed as a miss, or planned with the IF0 case of the
       fetch units once pt-F1 to pt-F4 are resolved.
     - ``make test-top`` (lat_uc_hit, lat_ic_straddle) and
       ``make test-top-e`` (lat_lb) measure the added cycle
   * - pt-Q5
     - With ``cm_*`` a cycle late, the commit of the block before the
       flushed one, arriving in cycle -1, reaches ``hf_ghist`` in cycle 0,
       the flush's arrival cycle. ``hf_ghist`` takes a commit in that cycle
       as the flushed block's own (``next_rec_none``), so cycle 1 shifts in
       none of the flushed block's bits. The evict bits registered in cycle
       0 also come from a commit copy without that commit, while cycle 1
       restores the copy with it. The speculative history breaks the fold
       invariant and the branch-for-branch match with the model.
     - high
     - Not built; the pending registered commit is forwarded into the
       cycle-0 capture of ``hf_ghist`` and told apart from the flushed
       block's own commit, and the sweep start (STATUS[0] moves a cycle)
       and the committed copy of the return stack are reviewed again.
     - Not covered
   * - pt-Q6
     - ``tr_valid`` offered in the ``pred_flush`` cycle is safe only if
       every training consumer (BTB, tagged, bimodal, corrector and loop
       tables, ITTAGE) refuses it in that cycle. ``hf_ftq`` already lets
       ``pred_flush`` win its train pointer.
     - low
     - Not built; the refusal is stated and asserted for each consumer.
     - Not covered
   * - pt-Q7
     - The macros of ``hf_ftq_train`` are written straight from ``f2_meta``
       and ``pw_slot_*`` and miss the 50 ps hold at the 30 ps minimum input
       delay of the constraints (by 14.9 ps at WC and 22.8 ps at BC in
       ``make synth-hf_ftq``). Leaving this to hold repair in layout or to
       a later ruling leaves ``make synth`` failing or softens the check.
       The Architecture already gives the cure, and the F2 change of the
       prediction units takes the margin of the whole design too (pt-R8).
     - medium
     - Not built; the macro pins of ``hf_ftq_train`` are driven through a
       write select, one gate, and hold is met at BC in the unit run.
     - Not covered
   * - pt-X1
     - The IF0 case of the fetch units, the IF0 lookup of the micro-op
       cache, the lookup of the loop buffer, the micro-BTB case of the
       prediction units and the allocation case of the FTQ all rest on the
       registered fetch head, and none shows how N meets both the rule and
       the 5- and 8-cycle counts. The corrected plan (Q1, Q2) answers with a
       power exception and a loop-buffer miss, which are not accepted
       (pt-F2, pt-F3).
     - medium
     - Not built; one plan for IF0 that covers N and N+1 in both builds,
       reviewed before any of these cases is built. Until then the IF0 and
       allocation paths are a listed miss.
     - Not covered
   * - pt-X2
     - The delivery-stage plan and the micro-op cache plan change the event
       path of ``hf_ctl`` for the ``events_dec`` bits in two different
       ways.
     - low
     - Not built; one rule. Events registered at their source enter the
       adder without the register of ``hf_ctl`` and are masked by its
       registered clear.
     - Not covered
   * - pt-X3
     - No plan gives reset values for its new registers (views, copies,
       registered flags), while the requirements ask that the synthesized
       netlist, started from X in Icarus, leaves reset with every control
       output known.
     - low
     - Not built; every new valid bit or flag resets (views not final,
       copies invalid, the leave flag of build E closed and its busy flag
       set, as ``g_drain`` does).
     - Not covered
   * - pt-X4
     - The exception of case U1, on which the delivery-stage and F2 plans
       lean, appears neither in the Timing budget of the Architecture nor
       in the synthesis constraints, and no run samples a redirect to a
       parcel-15 straddle, so the case is neither excepted nor measured.
     - low
     - Not built; the text of the exception is settled, and a test that
       samples the case is added and listed if it fails.
     - Not covered (lat_uc_straddle samples no such redirect,
       ``straddle_samples=0``)
