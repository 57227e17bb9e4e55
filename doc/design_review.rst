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
     - Not built: the micro-op cache is not part of this release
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
       (bare_rvc_edge, sv39_rvc_edge, decerr_rvc_edge); the micro-op cache
       combinations are not built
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
     - Not built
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
     - ``test-dec`` (early redirect for a bogus exit); the micro-op cache
       path is not built
   * - B3
     - The second half of a taken 32-bit branch in the last parcel of its
       window lies in no fetch block.
     - high
     - Such a branch is never stored in the BTB nor predicted taken; when
       taken it is repaired by a mispredict redirect.
     - ``test-top`` (bare_rvc_edge); the cost is listed as a known issue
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
     - Not built; the rule is in the specification
