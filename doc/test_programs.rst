Top-level test programs
=======================

Every top-level test replays one program's Spike commit log in the backend
model of the testbench. The programs are built by ``dv/progs.mk`` from
``dv/tests/cases`` (hand-written C and assembly) and from the constrained-random
generator in ``dv/progen``. ``dv/scripts/commit_trace.py`` turns the Spike
log into the trace the backend replays, together with a file of committed
stores, and fails when a program retires more instructions than its limit
or a branch kernel runs fewer than 100,000 conditional branches.

Verdicts
--------

The testbench prints every failure on a line that starts with ``FAILURE`` and
its class, at least the first 20 of each class, and ends the run with one
verdict line: ``PASS``, ``XFAIL`` or ``FAIL`` with the count of each class.
A checker assertion stops the run with the simulator's own error line, which
names the assertion.

===============  ==============================================================
Class            Failure
===============  ==============================================================
scoreboard       A micro-op or the delivery order differs from the Spike trace,
                 or a fault or quiet period at rename is wrong
port             A port or register rule, or a counter against the backend's
                 count of the same events
watchdog         No retirement for 20,000 cycles, the cycle limit, or a fence
                 that never completes
predictor_model  A predictor monitor or the training check differs from the
                 transaction-level model
lbuf_model       The loop buffer or counters 16, 17 and 24 to 27 differ from the
                 loop-buffer model (build E)
cover            A required cover point or lower bound on a count not reached
rate             Block rate over the rate window above its bound
share            Micro-ops from the micro-op cache or loop buffer below the bound
latency          Redirect to rename above its bound
mispredict       Mispredicts, overrides, early redirects or way rereads above
                 the bound of the test
cycles           A run slower than its base run
idle             An icache access, data-way read or walk that a rename hold
                 does not allow
setup            The test was given wrong or missing arguments or files
checker          Errors counted by the simulator in a run that was allowed to go
                 on past them
===============  ==============================================================

``TOP_XFAIL`` and ``TOP_E_XFAIL`` list known failures as ``run:class``, with
several classes separated by commas and a checker assertion given by its
label (``a_...``). A listed run gets its classes as ``+known``, and a listed
assertion raises the simulator's error limit so that the run goes on to its
end. The label ``report`` does the same for the assertions of the predictor
monitors, which stop a run at their first mismatch otherwise. The testbench prints ``XFAIL`` only when every failure is of a listed
class. The summary counts a run as XFAIL only when it is listed, its log holds
that verdict and ``EXIT 0``, and every failure class and assertion label in
the log is listed. A scoreboard mismatch, another assertion, a hang, a
missing verdict or EXIT line and the time-out therefore fail the run. The
summary prints the classes it found beside every run that did not pass.
``TOP_PLUSARGS`` adds plusargs to every run: ``+watchdog=N`` shortens the
watchdog and ``+corrupt_uop=N`` makes the expected value of the Nth checked
micro-op wrong, which shows that a listed run still fails on another class.

Measured spans
--------------

Every run that completes its trace prints a ``span`` line with the cycles
from the first correct-path micro-op at rename to the last trace entry.
``+span_from=N`` and ``+span_count=M`` move the span to the cycles in which
trace entries N and N + M (counted from 1) reach rename. Such a run also
reads counters 14, 15, 16, 18 and 19, and in build E counter 24, at both ends
of the span and prints their differences in the same line. The counters are
read over APB once each end is reached, so their differences cover the span
shifted by the few cycles of the reads. A run whose trace ends before entry
N + M fails as ``setup``.

``+base_span=C`` gives the span cycles of a base run on the same seed, taken
from its ``span`` line, and the run fails as ``cycles`` when its own span
takes more. A missing or zero count fails as ``setup``. In build E,
``+min_span_lb_pct=P`` or ``+min_span_lb_file=F`` (a file holding P) bounds
the loop-buffer share of the span, counter 18 against counters 18 and 19
together, and a run below the bound fails as ``share``.

============  ========================================================
Field         Value
============  ========================================================
cycles        Cycles from the first end of the span to the second
first, last   Backend cycles of the two ends
base          ``+base_span``, when given
uc_blocks     Counter 14 over the span
ic_blocks     Counter 15
fills         Counter 16
uc_uops       Counter 18
decoded       Counter 19
end_mismatch  Counter 24 (build E)
share_bound   The share bound, when given (build E)
============  ========================================================

Generator
---------

``tb_progen`` is a Verilator top that runs the classes of
``hf_progen_pkg`` once and writes one assembly file. Each construct of a
function body is an ``hf_progen_item`` whose kind, condition, bias, history
distance, trip count and straddle choice are randomized; everything else is
drawn with ``$urandom``. The writer knows the size of every instruction it
emits (16-bit forms are explicit, 32-bit forms are assembled under
``.option norvc`` and ``norelax``), so it can pad with compressed work until
the next 32-bit instruction crosses a window, line or page end.

==========================  ================================================
Register                    Use in generated code
==========================  ================================================
s2                          Linear congruential generator state
s3                          Outcomes of the biased branches, newest in bit 0
s4                          Generator multiplier
s5                          Outer pass count
s6, s7                      Loop counters of nesting levels 0 and 1
s8                          Recursion depth
s9                          Base of a 256-byte scratch buffer
s0, s1, a0 to a5, t3 to t6  Random data
t0 to t2, a5                Branch conditions and jump-table addresses
==========================  ================================================

Besides calls through ``ra``, a function calls short leaves through ``t0``
(``jal t0`` and a return by ``jr t0``) and through ``jalr ra, 0(ra)``, the
form that the specification counts as an indirect call. The recursion
function and a third of the other functions start a few parcels before a
page end, so that a prologue instruction crosses it, and
``commit_trace.py --min-page-straddles 1`` fails a generated program that
executes no instruction across a page end.

Calls go only from a function to a higher-numbered one, loops have a
constant or a data-dependent trip count of at most 9, and the main loop ends
once ``minstret`` reaches ``GEN_INSNS`` (20,000), so every program
terminates. Functions are generated from the last to the first, and a call
is left out when its callee's cost, multiplied by the trip counts of the
enclosing loops, passes 1,500 instructions.

Directed synthetic programs
---------------------------

The micro-op cache tests and ``decay_rows`` run synthetic programs that the
testbench writes itself (``dv/top/hf_tb_directed.sv``, in the ``+test=gen``
run that also writes the block-rate and latency programs). Code is placed by address and
the trace is walked by hand, so a branch can take any direction in any
round. Every step of a trace is checked against the encoded fall-through or
target before the files are written. Addresses outside the program window
are backed by pages inside it through the alias pages of the memory model,
which exist only in Bare mode.

==================  =========================================================
Program             Construction
==================  =========================================================
uc_bogus_exit       Two windows end in an indirect jump at parcels 3 and 5.
                    Their aliases, at the same address with bits 15 and 27
                    flipped, share the BTB set and tag but not the micro-BTB
                    tag and hold a compressed addi ending at parcel 3, and a
                    32-bit addi across parcels 5 and 6. The four blocks run
                    in turn for 300 rounds.
uc_loop_exit        A loop window with its back edge at parcel 10 and five
                    instructions after it runs 5 trips per round for 300
                    rounds. Every second round eight jumps at a 1 KiB stride
                    fill its micro-op cache set, so the short block is
                    cached again before the next exit iteration.
uc_ftq_reuse        Sixty windows are chained by jumps, each with a branch
                    and a jump at positions that differ between windows, and
                    the branch is taken in one of seven rounds; 120 rounds.
uc_straddle         A 32-bit addi at parcel 15 of a window in set 0 ends in
                    the next window (set 1). Each of 400 rounds thrashes
                    neither set, set 0, set 1 or both, so the two blocks
                    take all four combinations of the two paths. Every
                    eighth round from round 31 also runs a straddle across
                    the end of page 0x80005.
uc_alias            A two-window loop at 0x8000_0000 and the same loop at
                    0xC000_0400, which has the same partial tag and set,
                    alternate in 80 visits of 12 trips. Their bodies use
                    different registers.
overlap_pair        Two windows 1 KiB apart, in one micro-op cache set, are
                    each called at parcel 0 and also reached through a
                    32-bit addi at parcel 15 of the window before, whose
                    upper half is the c.addi at parcel 0. The called block
                    holds nine micro-ops in two ways, and the block behind
                    the addi skips parcel 0 and holds eight in one way, so
                    the two fills of each block replace each other; 200
                    rounds.
uc_cold_ubtb        72 windows in a ring, each with a branch at parcel 7 to
                    the next window, for 60 rounds; the first two rounds
                    run every branch not taken, so the cached lines reach
                    parcel 15. The ring is longer than the micro-BTB, so
                    every redirect of ``lat_uc_cold_ubtb`` meets a cold
                    micro-BTB entry.
decay_rows          Twenty single-branch windows set history bits 320 to
                    339, a loop of 160 iterations with two branches each
                    follows, then a target branch T. Rounds pick one of four
                    contexts at random: none, bits 323 and 332, bit 334, or
                    all three, and T is taken exactly when bits 323 and 332
                    are set. The contexts share T's entries in T1 to T7, and
                    the pair nine apart keeps the T8 row and changes the T8
                    tag, so two contexts of opposite outcome contend for one
                    T8 row; 3,300 rounds.
stale_way           Twenty-four pairs of windows 16 KiB apart share an icache
                    set in two ways and run in a ring that alternates
                    between the two lines of each set, 60 rounds. Even
                    windows of the first line end in a jal, odd ones in a
                    32-bit addi across the window end and a jal after it.
ras_overflow        Calls nested 36 deep, each function in a line of its own
                    with its call and its return in separate blocks, so no
                    return shares a BTB entry with another transfer; 60
                    rounds.
way_cost            Six lines of one icache set, 16 KiB apart, are each
                    entered at eight parcels by a compressed addi and a jal.
                    Pass p visits the lines in an order of its own at entry
                    p, so the lines keep moving between the four ways and
                    each entry is reached from the way its micro-BTB entry
                    learned a round earlier; 120 rounds of eight passes.
override_lag        A ring of 192 blocks that end in a jal, more than the
                    micro-BTB holds, so every block is predicted by an F2
                    override. Every other block lies in one of six icache
                    sets that sixteen lines share and misses, and the others
                    hit in sets of their own; 12 rounds.
ras_empty           A call from M to a leaf returns through the stack and
                    leaves it empty. M then jumps to a second function G
                    without a call, so the return of G always pops an empty
                    stack and always goes to the same address, which no
                    stack entry ever holds; 300 rounds.
ras_alternate       A leaf is called from two call sites in turn and returns
                    from the block two jumps after its entry, so neither of
                    the two blocks ahead of the return calls or returns.
                    Every block ends in a taken transfer; 400 rounds.
ras_alternate_near  As ``ras_alternate``, with the return in the leaf's
                    first block, right after the call; 800 rounds.
straddle_jal6       Six windows 0x80 apart, each fifteen compressed addi
                    and a jal at parcel 15 to the next window, the last to
                    the first; 300 rounds.
straddle_chain      As ``straddle_jal6`` with five windows, of which the
                    third ends with a 32-bit addi across its window end and
                    a c.j after it. The fifth jumps to a window of seven
                    addi and a c.j back to the first; 300 rounds.
straddle_ring       A window of fifteen addi ends with a jal at parcel 15
                    into a chain of 48 windows in micro-op cache sets 2 and
                    3, each fourteen addi and a jump to the next. A branch
                    in set 2 runs the chain twice and returns; 10 rounds. A
                    set keeps three chain blocks of 15 micro-ops, so no
                    chain block hits, and the micro-BTB holds every block.
straddle_fall_ring  As ``straddle_ring`` with the head's window ending in a
                    bne at parcel 15 that is never taken, so the block
                    after it starts one parcel in and holds thirteen addi
                    and a jal to the chain. That block, the chain and the
                    branch that turns lie in sets 1 and 2, so none of them
                    hits; 10 rounds.
loop_two_window     Twelve 32-bit addi from 0x8000_0000 and a bne back to
                    the start, taken 299 times in 300, then a jal back;
                    3 rounds.
loop_three_window   A loop of 29 instructions over three windows (13, 14 and
                    2 micro-ops) closed by a c.bnez, taken 157 times in
                    158, then four instructions and a jal back; 2 rounds.
                    The instructions are a fixed random mix.
straddle_windows    A loop of 60 compressed and 32-bit addi closed by an
                    always-taken c.bnez, in which every 32-byte window ends
                    with a 32-bit addi at parcel 15 across the window end;
                    400 trips.
refill_windows      64 KiB of windows as in ``straddle_windows`` from
                    0x8000_0000, run once, so that every line is refilled
                    while fetch runs through it.
refill_calls        Six functions 32 KiB apart, in one BTB set and one
                    icache set, are called in turn from a loop at
                    0x8000_0820. Each runs from the second window of a line
                    into the next line and returns there, every other one
                    after a jal over part of it. The first windows and the
                    loop's first block overfill one micro-op cache set and
                    the second windows fill another; 400 rounds.
cbr_loop1, 3, 7     A one-block loop at 0x8000_0000 of one, three or seven
                    compressed addi and a ``c.bnez`` always taken back to
                    its start; 4,000 blocks.
bne_chain2, 4, 8    Two, four or eight blocks 64 bytes apart, each a
                    compressed addi and a 32-bit ``bne`` always taken to the
                    next block, the last back to the first; 4,000 blocks.
ind_loop6, 30, 60   The head block at 0x8000_0000 holds a compressed addi,
                    the ``c.bnez`` back edge of an inner loop of 6, 30 or 60
                    iterations and ``jalr x0, 0(x7)``. The jump goes to one
                    of two targets, which return to the head through a block
                    whose branch takes a pseudo-random direction, and the
                    next jump goes to the first target after a taken one, so
                    the target follows that branch 6, 30 or 60 branches
                    back; 500 passes.
ind_own6, 30, 60    As ``ind_loopN``, with a ``jal`` after the back edge to
                    the jump in a block of its own at 0x8000_0100.
exit_pair           A compressed addi at 0x8000_0000 starts an outer loop,
                    and an inner loop of a compressed addi and a ``c.bnez``
                    follows it, with the outer ``c.bnez`` right after the
                    inner one. The inner loop runs 5 trips a pass; 300
                    passes.
==================  =========================================================

The tests read counters 7, 14 and 15 at the end and require lower bounds
given per test in ``dv/top/tests.mk``, which ensure that the case was
reached:

* ``uc_bogus_exit``: at least 300 early redirects, because a block without
  control transfers writes nothing into the BTB, so each alias meets the
  jump of its partner in every round; at least 300 blocks from the micro-op
  cache.
* ``uc_loop_exit``: at least 75 exit iterations predicted past the back
  edge, and at least 300 blocks from the micro-op cache.
* ``uc_ftq_reuse``: at least half of the 7,200 blocks from the micro-op
  cache.
* ``uc_straddle``: at least 100 blocks from the micro-op cache and 100
  through the icache.
* ``uc_alias``: at least 79 blocks through the icache, because the loop
  filled first keeps its lines, the other loop's fills are dropped as fills
  of the same partial tag and start, and its blocks fail the full-tag
  compare, and at least 80 from the micro-op cache.
* ``uc_overlap_pair``: at least 100 fills that replace a two-way line of
  their own block from another head way, counted by the pair checker of the
  micro-op cache (Fetch units document, Micro-op cache, Fill).
  ``make build/top/logs/uc_overlap_pair.log`` counts 188.

``refill_calls_long`` runs ``refill_calls`` with rename ready in 90% of
cycles and stalls of 20 to 160 cycles started in 3 cycles in 1,000, and with
AXI latencies of 4 to 60 cycles. A second window then follows a first window
fetched through the icache, misses, and after its refill hits in the
micro-op cache and waits in the delivery stage for the older blocks that
rename holds. The refill delivery bound does not count that wait, and the
test requires a block whose delivery, with the wait, came at least 13 cycles
after the last beat. ``refill_calls`` runs the same with stalls of 20 to 120
cycles. Since the micro-op cache set folds in the start parcel pair, the
loop's blocks, which start after its calls in one window, fall into
different sets and hit, and those stalls no longer reach the case, so
``refill_calls`` is listed as a known failure of class cover. In single runs
(``make build/top/logs/<run>.log``) the longest wait was 7 cycles in
``refill_calls`` and 42 in ``refill_calls_long``.

``lat_way_stale`` replays a block start or the window-end addi of
``stale_way`` after the other line of its set has reached rename, so the
first block after the redirect meets a stale entry of the set way table, and
requires at most 8 cycles to rename and, per redirect, one way replay
(counter 13) or one read of four data ways (counter 11 less counter 9, over
three). ``lat_way_off`` runs the same redirects with way prediction off and
requires no replay, and ``lat_way_stale_uc`` runs them with the micro-op
cache on. ``way_cost`` runs ``way_cost`` with rename always ready, fixed retirement
and AXI latencies, way prediction on, and the micro-op cache and prefetch
off. ``way_cost_off`` runs it first with way prediction off, and its cycle
of the last micro-op at rename is the base. ``way_cost`` requires at least
300 way replays (counter 13) and may reach its last micro-op later than the
base by at most one cycle per replay, plus one more for each replay up to the
number of icache misses (counter 10), because a reread is not possible in a
cycle that installs a line. Which block replayed is not visible at the ports,
so the cost is checked over the run, not per block. The two runs also
differ in the blocks fetched and in the misses, so the check bounds the net
cost of the replays and does not isolate the cost of one. In ``make
build/top/logs/way_cost.log`` the run with 514 replays reached its last
micro-op 2,295 cycles before the base (82,727 against 85,022), with 21,425
blocks started at IF0 against 19,394 and 3,841 misses against 3,891.

``override_lag`` runs ``override_lag`` with AXI latencies of 20 to 40
cycles, so that blocks wait in the FTQ behind a miss while F2 overrides
younger ones, the case of the design review's section on way prediction
after a redirect. It requires at least 1,000 overrides (counter 6) and 500
icache misses (counter 10), checks the micro-op stream, and requires counter
11 to lie between one and four reads per access (counter 9), plus at most one
per way replay. Which block read four data ways is not visible at the ports,
so the four-way rule after an override is not checked.

``lat_ic_full`` runs the redirects of ``lat_ic_straddle`` after holding
retirement until delivery has stopped for 20 cycles, so that the FTQ holds
the 46 blocks of ordinary allocation when the redirect arrives, and requires
at most 8 cycles and at least 20 such redirects. ``ind_loop_6``,
``ind_loop_30`` and ``ind_loop_60`` run the program ``ind_loop`` with an inner
loop of 6, 30 or 60 trips. The loop's head block holds a filler, the backward
branch and a ``jalr`` whose target, one of two, follows a random branch run
before the inner loop. Each test requires at most 25 mispredicts of the
``jalr`` in its 500 passes. ``rasovf_exact`` runs ``ras_overflow`` and requires that no return
in the second half of the trace mispredicts unless the 32-entry stack model
predicts it wrong. Every ``rasovf`` test also requires that a return past an
overflow whose target none of its earlier instances had is mispredicted,
because neither the stack nor its BTB slot can hold that target.

``exit_pair`` runs with ``+test=run`` in both builds. The block that leaves
the inner loop starts at the inner addi and takes the outer ``c.bnez``, and
the inner ``c.bnez`` is its slot 0, not taken, ending one parcel before the
exit. The predictor monitors fail the run when that slot is trained taken.

``ras_empty`` runs ``ras_empty``, and ``ras_empty_overflow`` runs
``ras_overflow``, whose last four returns of each round find the stack empty
once the four entries lost to overflow are counted. Both model the stack with
its count of live entries. A return that pops an empty stack in the last
three quarters of the trace must not mispredict when every instance of it
has gone to the same target for at least 64 taken transfers, because its BTB
slot then holds that target. At least one such return, and at least one F2
pop of an empty stack seen by the return-stack monitor, are required.
``rate_ret`` and ``rate_ret_near`` run ``ras_alternate`` and
``ras_alternate_near`` with rename always ready and require, over the rate
window of the jump chains (trace entries two fifths to four fifths), at most
one cycle per block delivered and no F2 override (counter 6).

Every block-rate test runs with rename always ready and retirement one or two
cycles after delivery, measures the cycles and first micro-ops of blocks at
rename over the rate window, and fails above the bound it is given as
``+max_bubbles``: one cycle per block (no bubble) for blocks that hit the
micro-BTB, three (two bubbles) for ``rate_jchain128``, whose 128 blocks only
the main BTB holds. ``rate_jchain8`` and ``rate_jchain128`` run chains of
``j``, ``rate_ret`` and ``rate_ret_near`` returns from two call sites, and
``rate_cbrN`` and ``rate_bchainN`` taken conditional branches in
``cbr_loopN`` and ``bne_chainN`` with the micro-op cache off (CTRL 0x6). The
summary lists every block rate under its target.

``ind_loop_d6``, ``ind_loop_d30`` and ``ind_loop_d60`` count the mispredicts
of the indirect jump of ``ind_loopN`` over its 500 passes
(``+mispredict_pc``) and fail above 25, because the jump's target follows a
branch well inside ITTAGE's histories. ``ind_own_d6`` to ``ind_own_d60`` run
the same jump in a block of its own under the same bound. Counter 4 is read
beside the count; these programs hold no other indirect jump.

``lat_uc_straddle`` requires at most 5 cycles for every sampled redirect, as
``lat_uc_hit`` does.

``lat_ic_full_straddle`` (both builds) runs ``straddle_windows`` with the
micro-op cache off. Before each latency redirect the backend holds
retirement for 300 cycles, so the FTQ fills, and then replays a later
instruction of the youngest block delivered. That block is the
second-youngest in the FTQ, because the youngest waits in predecode for the
second half of its last instruction. Retirement resumes in the redirect
cycle, so the oldest block commits in the cycle after it and the next one a
cycle later. The test requires at most 8 cycles to the first micro-op at
rename, and at least 20 redirects each after delivery stopped on a full FTQ,
to a later instruction of the youngest block, and with the first commits in
cycles 1 and 2.

``lat_ic_refill`` runs ``refill_windows`` with the micro-op cache off and
prefetch on, and sends a latency redirect every 48 cycles, as
``lat_ic_straddle`` does. A redirect is an icache hit when the first two
demand tag compares after it (those of N and N+1) both hit. The test
requires at most 8 cycles for every icache-hit redirect, and at least 20
icache-hit redirects with the last R beat of a refill in cycle 1 or 2, at
least 5 of them in each of the two cycles. Every ``lat_ic`` run prints the
samples and the largest latency of each class (``latency_class``).

``uc_stale_straddle_ctrl`` runs ``straddle_chain`` and clears and sets
CTRL[0] in turn every 600 cycles from the first micro-op.
``uc_stale_straddle_ring`` runs ``straddle_fall_ring`` with the micro-op
cache on. In both, a block delivered from the micro-op cache ends with the
first half of a 32-bit instruction, and more than 96 blocks go through the icache
before the next micro-op cache delivery, so the FTQ pointer of the block
after it is taken again by a later block. The testbench watches the delivery
stage's pops, the FTQ allocations and the blocks accepted by predecode in
``hf_ifu``, and counts a reuse when a block with that next pointer reaches
predecode at least 48 allocations after the straddle reached rename, with no
micro-op cache delivery in between. The tests require at least one reuse
(three in ``uc_stale_straddle_ring``) and check the micro-op stream.
``uc_stale_straddle_empty`` runs ``straddle_ring`` with the same bound of
three. There the block after the head's jal holds no micro-op and is
delivered from the micro-op cache once it has been filled, so the run
reaches no reuse and is a known failure. The
scoreboard requires every block to start at the predicted successor of the
micro-op before it, which is its fall-through, or the target of a direct
transfer with ``pred_taken`` set, so a parcel skipped at the start of a block
fails the run even where the backend model would repair the path.

``uc_straddle_commit`` runs ``straddle_jal6`` with the micro-op cache on,
rename always ready and every micro-op retired in the cycle after it reaches
rename. With ``+prompt_empty_commit`` the backend model commits the empty
block after a straddling jal with ``pred_taken`` right after the jal's block,
as the Block commit section of the interface specification describes,
instead of when the next block's first micro-op arrives. The model does so
only for a direct transfer that the trace takes, because the block of a
mispredicted transfer must not commit before the mispredict names it. The FTQ checker
then requires that no predecode write reaches the empty block after its
commit.

``rate_jchain1``, ``rate_jchain2`` and ``rate_jchain4`` run chains of one,
two and four jal blocks 64 bytes apart (one is ``jal x0, 0`` alone) with
CTRL 0x7 and require at most one cycle per block in the rate window.
``uc_loop_share`` runs ``loop_two_window`` and requires at least 85% of
micro-ops from the micro-op cache (counters 18 and 19). ``uc_cost_off`` runs
``loop_three_window`` with CTRL 0x6, rename always ready, retirement 8 cycles
after delivery and AXI latencies of 16 cycles, and ``uc_cost`` runs it the
same way with CTRL 0x7. ``uc_cost`` fails when its cycles from the first to
the last micro-op at rename exceed those of ``uc_cost_off``.

Which path each block took is not visible at the ports, so the path
combinations of ``uc_straddle`` and the alias replay of ``uc_alias`` are
reached by construction and checked through the micro-op stream, the FTQ
order checker and the training monitors, not observed one by one.
``uc_straddle_axierr`` and ``uc_straddle_ptwpf_sv39`` run the straddle
program with an AXI error or a page fault on page 0x80006, so the first
straddle across the page end ends the pass with a fault micro-op at the
addi with ``tval_next`` set. The block holding that addi can never come
from the micro-op cache, because a block with a fault micro-op is not
filled; the blocks before it do.

Straddling back edges and rename holds
--------------------------------------

The programs of these tests are written by ``dv/top/hf_tb_straddle.sv`` in
the ``+test=gen`` run of each build, so the random loops follow the window of
the build.

==================  =========================================================
Program             Construction
==================  =========================================================
edge_loop           53 parcels from 0x8000_0000 (below). The loop runs from
                    0x8000_000e to a ``bne`` at 0x8000_005e, taken 262
                    times a pass, and a ``jal`` at 0x8000_0066 goes back to
                    the start. In P the last instruction of every window of
                    the loop, the ``bne`` included, starts at parcel 15, so
                    an iteration is four blocks, the last of them the empty
                    block after the ``bne``. 6,000 trace entries.
edge_random_N       A random loop of seed N (1 to 30). Up to six fillers
                    lead into a body of one to four windows, whose back edge
                    starts at the last parcel of its window: a ``bne`` that
                    runs 20 to 300 iterations a pass, or in about a quarter
                    of the seeds a ``jal`` that never exits. Up to four fillers and
                    a ``jal`` back to the start follow the ``bne``. Fillers
                    are compressed ``addi`` or 32-bit ``addi`` and ``addw``,
                    so window ends inside the body are crossed at random.
                    The generator prints each loop's start, back edge,
                    windows and trip count. 6,000 trace entries.
fault_call_35, 41   35 or 41 32-bit ``addi`` from 0x8000_0000 and a call to
                    the last window of page 0x8000_4000. The trace ends at
                    the call's target.
==================  =========================================================

The parcels of ``edge_loop``, from 0x8000_0000::

   159c 2a6a eeba 16c5 6d15 a036 028e 0793 f295 4893 a084 722a 33c6 a6d3 1918 eab7
   80a2 019b d2a9 ba97 813d cfd3 0300 1770 a597 4288 e983 6ea7 769d ae83 3d34 2593
   419d 1d0a f5c8 5e03 40ce d8b0 6b37 de1d 77cd 01de 4539 bae0 ea37 1d9a 8c2e 98e3
   fa62 3d17 6785 f06f f9bf

Every run below has rename always ready, retires each micro-op in the cycle
after it reaches rename, commits the empty block after a taken straddling
transfer right after the transfer's block (``+prompt_empty_commit``), and
resolves each mispredict in the cycle after its first wrong-path micro-op
reaches rename. All of them run in both builds except ``hold_walk_sv48_F``,
which runs in P only.

========================  ===============  ==========================================
Test                      Program          Stimulus and requirement
========================  ===============  ==========================================
edge_loop_off             edge_loop        CTRL 0x6; the cycles from trace entry
                                           1,500 at rename to entry 5,500 are the base
edge_loop_on              edge_loop        CTRL 0x7, same seed; at most the base cycles
edge_random_off_N         edge_random_N    As ``edge_loop_off`` (seed 47N)
edge_random_on_N          edge_random_N    As ``edge_loop_on``
hold_idle_H               edge_loop        CTRL 0x7; rename held for 1,400 cycles from
                                           trace entry H (3,000 to 3,025 in steps of
                                           5, points spread over one iteration).
                                           Counters 9 and 11 must not rise between
                                           reads 400 cycles into the hold and at its end
hold_walk_sv48_F          fault_call_F     Sv48, the walker answers page 0x80004 with
                                           a page fault; three passes, each ended by
                                           the fault micro-op and a restart. Rename is
                                           held for 1,700 cycles from the second
                                           fault. From the restart in the hold, once a
                                           walk of the page has faulted, no further
                                           walk of it may be accepted before the hold
                                           ends
========================  ===============  ==========================================

The span runs measure trace entries 1,500 to 5,500, and each on run takes
the cycles of its off run as ``+base_span``. The hold runs read
counters 6, 7, 9 and 11 at both points and print them with the walks of the
faulting page (``hold`` line). A faulting walk installs nothing, so a later
walk of the page is allowed only for a block that a redirect brings. A hold
test that sees such a walk together with an override or early redirect
(counters 6 and 7, read also in the first cycles of the hold) fails as
``setup`` instead of judging it. Every hold test
also requires a group waiting at rename at the end of the hold. With 41
``addi`` the call's block follows a waiting micro-op cache block and the
block at the call's target is fetched behind both, while with 35 the call's
block is the waiting block and the target follows it right away. Whether the
target block is walked in the hold at all is not required and is printed as
a cover point.

Hunt runs under rename stalls
-----------------------------

The hunt runs (``hunt_*``, both builds) hold rename in stalls of the
backend's stall stream while walks, page faults, refills and fences reach
the block that waits behind a micro-op cache or loop-buffer head.
``+stall_min`` and ``+stall_max`` give the stall lengths, and ``+ready_pct``
sets how often stalls start. Two model options time their answers to the
stalls. With ``+ptw_align`` the walker answers a walk accepted during a
stall within two cycles of the first cycle in which rename is ready again.
With ``+axi_align`` the memory model delays the first beat of a burst
accepted during a stall so that, with no other burst on the R channel, its
last beat comes within two cycles of that cycle. The backend publishes the
end of each stall for both models (``rename_release_edge`` in
``hf_tb_pkg``). A translated run with ``+ptw_align`` requires one walk
answer in that window (cover point ``walk_answer_at_stall_end``), a run with
``+axi_align`` one last beat (``last_beat_at_stall_end``), and a fence run
with stalls one fence raised while rename is not ready
(``fence_in_rename_stall``). In the fence runs ``+fence_count`` sets the
number of fences and ``+fence_period`` the largest gap after the flush of a
fence, and ``+fence_mix`` draws ``fence.i`` or ``sfence.vma`` for each.

The program ``page_calls_N`` is written by ``dv/top/hf_tb_straddle.sv`` in
the ``+test=gen`` run, for seeds 1 and 2. It holds 64 sections from
0x8000_0000, each an inner loop of one to five fillers closed by a
``c.bnez`` taken one to eleven times (left out in about a quarter of the
sections) and a call of function k in page 0x80001 + k. A function starts
at offset 0x100 and returns after one to four fillers. When k mod 4 is 1 it
first jumps to a second block at offset 0x180. When k mod 4 is 3 it is
instead a loop from offset 0xff0 of fillers and a 32-bit ``bne`` at the last
parcel of the page, taken 2 to 19 times, so the empty block after the back
edge and the return lie in the next page. A ``jal`` goes back to the start,
and the trace holds three passes (2,721 and 2,455 entries a pass). The 65
pages exceed the 48 ITLB entries, and the functions at offset 0x100 share one
micro-op cache set in P and fall into four icache sets in P and two in E, so
most calls are walked, miss in the icache and are fetched through it behind
a micro-op cache or loop-buffer block. The page-end loops have the shape of
``edge_loop`` with the block after the back edge in another page. The fault
pages below are late in a pass, so the pages of a pass still exceed the
ITLB.

=================================  ==============  ==============================================
Test                               Program         Stimulus
=================================  ==============  ==============================================
hunt_calls_sv39                    page_calls_1    Sv39, stalls of 5 to 60 cycles started so that
                                                   rename is ready in 70% of cycles, walks and
                                                   bursts aligned, AXI latency 8 to 40
hunt_calls_sv48                    page_calls_2    Sv48, stalls of 20 to 120 cycles (85%),
                                                   aligned as above
hunt_calls_off_sv39                page_calls_1    ``hunt_calls_sv39`` on its seed with CTRL 0x6
hunt_calls_toggle_sv48             page_calls_2    ``hunt_calls_sv48`` with CTRL[0] cleared and
                                                   set in turn every 500 cycles
hunt_calls_random_sv39             page_calls_2    Sv39, stalls of 5 to 60, walk latency 0 to 80
                                                   and AXI latency 20 to 60, not aligned
hunt_calls_pf_sv39                 page_calls_1    As ``hunt_calls_sv39``, page fault on page
                                                   0x80039 (function 56), five passes to it
hunt_calls_pf_next_sv48            page_calls_2    As ``hunt_calls_sv48``, page fault on page
                                                   0x8003d, the second half of function 59's
                                                   ``bne``, five passes
hunt_calls_af_next_off_sv39        page_calls_1    As ``hunt_calls_sv39`` with CTRL 0x6, access
                                                   fault on page 0x80035 (the second half of
                                                   function 51's ``bne``), five passes
hunt_calls_axierr_bare             page_calls_2    Bare, SLVERR on page 0x80021, five passes,
                                                   bursts aligned
hunt_calls_sfence_sv39             page_calls_1    24 ``sfence.vma``, retirement 20 to 80 cycles
                                                   after delivery, otherwise as
                                                   ``hunt_calls_sv39``
hunt_calls_fence_mix_sv48          page_calls_2    24 fences of both kinds, otherwise as
                                                   ``hunt_calls_sv48``
hunt_calls_fencei_toggle_bare      page_calls_1    Bare, 24 ``fence.i``, CTRL[0] toggled every
                                                   700 cycles, bursts aligned
hunt_calls_hold_H_sv39, _sv48      page_calls_1    Rename held for 1,400 cycles from trace entry
                                                   H (1,037 and 1,074 under Sv39, 1,185 and 1,222
                                                   under Sv48) as in ``hold_idle_H``; counters 9
                                                   and 11 must not rise in the last 1,000
hunt_fault_call_41_sv48            fault_call_41   Sv48, page fault on page 0x80004, 60 passes,
                                                   stalls of 5 to 60, walks aligned
hunt_edge_loop_sfence_sv39         edge_loop       Sv39, eight ``sfence.vma``, CTRL[0] toggled
                                                   every 900 cycles, stalls of 5 to 60 with
                                                   rename ready in 50% of cycles, walks aligned
hunt_pages_pf_sv48                 pages           Sv48, page fault on the page chosen as in
                                                   ``ptwpf_sv39_pages``, 30 passes, stalls of 20
                                                   to 120, walks aligned
hunt_gen_7_pf_sv39                 gen_7           Sv39, the same choice of fault page, 20
                                                   passes, stalls of 5 to 60, walks aligned
hunt_gen_3_sfence_sv39             gen_3           Sv39, 16 ``sfence.vma``, stalls of 5 to 60,
                                                   walks and bursts aligned
hunt_lp_matrix_fence_mix_sv39      lp_matrix       Sv39, 30 fences of both kinds, stalls of 5 to
                                                   60, walks aligned
hunt_big_code_sv39                 big_code        Sv39, stalls of 5 to 60, AXI latency 40 to 60
                                                   with bursts aligned, prefetch on
hunt_lb_call_sfence_sv39 (E only)  lb_call         Sv39, 24 ``sfence.vma``, stalls of 5 to 60,
                                                   walks and bursts aligned
=================================  ==============  ==============================================

Every hunt run checks the micro-op stream and runs every checker of its
build, and the fault runs end each pass at the expected fault micro-op.
Only the hold runs judge array reads. Their hold points 1,037, 1,185 and
1,222 lie in page-end loops (functions 27 and 31) and 1,074 in the calling
code. Every hunt run of both builds passes. The 47 runs (``make
build/top/logs/hunt_<name>.log`` and ``build/top_e/logs/hunt_<name>.log``)
take 40 to 50 s of wall-clock time per build, two or three at a time, on the
shared 8-core machine.

Address-space switches
----------------------

``asid_sv39_branchy`` (both builds) and ``lb_asid_sv39`` (build E) start at
ASID 5 and step the ASID four times. The walker maps the program window of
ASID 5 + n (n from 0 to 4) into a physical region of its own, with the
scrambled page numbers of ASID 5 raised by n x 0x80_0000, and the memory
model returns zeros for every burst into a region other than that of the
current ASID. A refill through a translation of an earlier ASID therefore
returns zeros, which reach rename as illegal instructions. Both tests
require a refill in the region of the last ASID (cover point
``refill_in_last_space``), which holds only when the walker and the memory
model agree on that region. ``asid_sv39_branchy`` also requires a switch
with a walk in flight and a walk after every switch before the next
delivery.

Self-modifying code
-------------------

``smc_btb`` (``dv/tests/cases/smc_btb.S``) trains a window with two
branches that are never taken and a third that is, so the BTB entry of the
window's start is cut after the second branch. It then rewrites the window
with stores and ``fence.i`` three times, 24 passes each: into code without a
control transfer, with a 32-bit instruction across the old cut and a 32-bit
addi where the taken branch was; into compressed code with a loop, a
never-taken branch and a jump; and back to the original. ``smc_btb_bare``
and ``smc_btb_sv39`` require that a trained taken branch is overwritten by
another instruction and that the last 16 passes over the first rewrite raise
at most 8 early redirects (counter 7), read at the ninth pass and at the
start of the next round. A stale entry that training does not clear raises
one in every pass.

``smc_call`` (``dv/tests/cases/smc_call.S``) runs a site 40 times whose
block sets ``ra`` by hand and ends at a plain jump to a leaf, which returns
past the jump. It then sets the jump's ``rd`` to ``ra`` with a store and
``fence.i``, which turns it into a call of the same offset and target, and
runs the site 600 times more. The return-stack monitor checks the push and
pop of every committed block, so the first runs of the patched call pass
only when the stale jump in the BTB and micro-BTB is redirected from
predecode or failed by the delivery stage. ``+quiet_window`` requires that
no F2 override happens in the rate window, once the micro-BTB holds the
call. The backend holds a program's ``fence.i`` at retirement for up to
300 cycles until a burst is outstanding, and the smc tests require one fence
that meets one (cover point ``program_fence_with_misses``). The code after
the fence is a cold line, so ``smc_call`` runs with an L2 latency of 40 to
60 cycles, which keeps its refill outstanding when the fence retires. At
the default latency of 0 to 16 cycles the line is filled first in both
builds. The run is part of both suites.

Build E
-------

``make test-top-e`` runs the same testbench on ``rtl/hf_ifu_e.f`` in
``build/top_e``, with four rename lanes and 16-byte windows. It runs the
hand-written, kernel and generated programs in machine mode, the translated,
backpressure, random-redirect, reset, fence, fault and invalid-address runs
of ``make test-top``, the block-rate and icache latency programs and the
loop-buffer programs below. The micro-op cache tests (``uc_*``,
``lat_uc_*``), the way-prediction cost and stale-way tests, the decay tests
and the indirect-jump tests of build P are not run in E, because their
programs are built around the sets and tags of the micro-op cache, the 64 KiB
icache or the eight tagged tables, or need ITTAGE. The block-rate tests of P,
the return rates included, run in E as well, and the conditional-branch ones
also with the loop buffer on (CTRL 0x7, ``rate_cbrN_lb`` and
``rate_bchainN_lb``). ``bare_gen_115`` runs the generated program of seed 115
(simulation seed 1115) beside ``fast_gen_126``. The ITTAGE monitor and
checker are left out of the E build,
and the read-during-write checker binds every array but those of the
micro-op cache. The micro-op cache power checker is bound in E as in P: a
loop-buffer block is issued as a micro-op cache block, so the checker
requires the icache tag and data arrays, the ITLB lookup, predecode and the
decoder input registers to stay idle for it.

Every E run binds ``dv/top/hf_tb_lbuf_mon.sv`` to ``hf_lbuf``. It runs the
loop-buffer reference model of ``dv/lbuf`` on the unit's own inputs in every
cycle, compares the lookup, the record read and the six event outputs with
it, and sums the events the model expects. At the end of the run the
testbench reads counters 14 to 19 and 24 to 27 over APB and requires
counters 16, 17 and 24 to 27 to equal those sums. It also requires at most
eight micro-ops from the loop buffer per loop-buffer block (counters 18 and
14), a capture before any loop-buffer block, no more discards (counter 17)
than fences and context switches sent, no more ends by predictor flush
(counter 26) than flushes, and counters 14, 16 and 18 at zero in a run with
CTRL[0] clear. Because fetch goes on until the FTQ fills after the last
commit, each counter is compared with the model's sums taken at the start and
at the end of its own APB read. The monitor prints the head, tail, records
and micro-ops of the first 16 bodies captured, at the end of the run how
often each body was captured, and how many triggers the model refused under
each rule. With ``+lb_trace=A:B`` the monitor prints the
unit's inputs and the model's state in every cycle from A to B ns.

The loop programs are written by ``dv/top/hf_tb_loops.sv`` in the
``+test=gen`` run. Each leaves its loop into 1 KiB of compressed addi, so
fetch past the end of the trace meets no backward transfer.

======================  =============================================================
Program                 Construction
======================  =============================================================
lb_call                 1,500 iterations of six blocks and 13 micro-ops: two calls,
                        each to a leaf of its own with a compressed return, and a
                        compressed back edge in the window after the first
lb_mismatch             1,000 iterations of two windows; a forward branch in the
                        second skips two addi in every fifth iteration
lb_max_uops             200 iterations of 48 compressed instructions in six windows,
                        the last a jump back to the head
lb_over_uops            As ``lb_max_uops`` with 49 instructions
lb_max_blocks           200 iterations of 16 windows, each an addi and a jump to the
                        next window, the last jump back to the head
lb_over_blocks          As ``lb_max_blocks`` with 17 windows
lb_straddle             300 iterations of four windows with a 32-bit addi across each
                        of the first three window ends and a jal back
lb_stale_straddle       A dispatch at 0x8000_0000 enters loop A and loop B in turn,
                        8 rounds. Loop A runs 30 times over four blocks at
                        0x8001_0046 to 0x8001_010e, and the third ends with a jal
                        at the last parcel of its 16-byte window. Loop B runs 25
                        times over four blocks at 0x8001_0342 to 0x8001_03d2 with a
                        call to a leaf at 0x8001_0400. The code is a fixed random
                        instruction mix
lb_exit_overflow        A loop of 12 micro-ops in two windows, run for 40 rounds of
                        two iterations that leave through the tail not taken into 56
                        addi and an indirect jump back to the head, then for 300
                        iterations. The branch at the head is taken in the first
                        iteration of each round only, so no body of the second
                        iteration is supplied there. A loop of four micro-ops runs
                        16 times before the 300 iterations
lb_wrong_path_overflow  A loop of 19 micro-ops in three windows whose exit branch is
                        its second or third instruction, run for 200 rounds of two
                        iterations, then for 300. The exit leads to an indirect jump,
                        which goes to the next round in even rounds and to 60 addi
                        and a jump back in odd ones, so it is always mispredicted and
                        the capture of the second iteration appends the code at the
                        predicted target as its wrong path. Branches before and after
                        the exit skip addi at random, so the capture holds four to
                        seven micro-ops when its wrong path starts. All but the last
                        40 rounds start with two iterations of a loop of 50
                        micro-ops, whose capture overflows and so replaces the
                        overflow tail, and the last 40 with four iterations of a
                        loop of four micro-ops, whose capture replaces any body that
                        a wrong path completed. That loop runs 16 times before the
                        300 iterations
lb_edge_straddle        20,000 instructions of a fixed sequence of 16-bit and 32-bit
                        instructions: an inner loop of nine instructions whose 32-bit
                        ``bne`` at 0x8000_002E starts at the last parcel of its
                        window and runs 16 times, in a middle loop of 8 closed by a
                        ``bne`` at 0x8000_003C, in an outer loop closed by a ``jal``
                        at 0x8000_004E
lb_stale_body           3,000 instructions of a fixed sequence: a loop of three blocks
                        (six instructions with a forward ``beq`` at 0x8000_000C that
                        is never taken, five to the end of the next window, and the
                        back-edge ``bne`` at 0x8000_0020), 200 iterations, then a
                        ``jal`` at 0x8000_0024 to 0x8000_0030 and one at
                        0x8000_003C back to the head
lb_nest                 5,502 instructions of a fixed sequence: an inner loop of
                        ``c.fldsp``, ``c.fsd`` and a ``bne`` at 0x8000_0016, seven
                        passes, in an outer loop of 36 passes from a ``c.ld`` and an
                        ``fmadd.s`` at 0x8000_000A, closed by a ``bne`` at
                        0x8000_001C, in an endless loop closed by a ``j`` at
                        0x8000_0026
lb_nest_fixed_N         An outer loop around an inner loop drawn from seed N (1 to
                        16): 1 to 4 instructions, the outer head and 1 to 6
                        instructions, the inner loop of 1 to 7 instructions and its
                        back edge, 0 to 5 instructions and the outer back edge, then
                        1 to 4 instructions and a jump to the start. Instructions are
                        16-bit and 32-bit integer, load, store, move and
                        ``fmadd.s``, a back edge is a ``c.bnez`` or a ``bne`` and
                        the jump a ``c.j`` or a ``jal``. The outer loop runs 4 to 40
                        passes and the inner loop 2 to 12 in each. Shapes are drawn
                        until one outer pass fits 48 micro-ops and 16 blocks. The
                        trace ends after the first taken transfer at or past 5,500
                        instructions
lb_nest_vary_N          As ``lb_nest_fixed_N`` from seed 100 + N (1 to 8), with the
                        inner trip count drawn for every outer pass from ``a`` to
                        ``a + d`` (``a`` 2 to 6, ``d`` 2 to 6); the pass with the
                        most inner passes fits
lb_nest_over_N          As ``lb_nest_fixed_N`` from seed 200 + N (1 to 6), with 4 to
                        24 instructions before and after the inner loop and 3 to 12
                        inner passes, drawn until one outer pass exceeds 48
                        micro-ops or 16 blocks
lb_nest_shared_N        Nests drawn from seed 300 + 100 k + N by kind k, built from
                        loops, runs of 1 to 12 instructions and leaf calls, with a
                        prologue and epilogue of 1 to 4 instructions. ``shared``
                        (N 1 to 5): an outer loop of 12 to 40 passes around an
                        inner loop whose head block also ends at the outer back
                        edge, its trip count drawn again every 2 to 4 outer passes
lb_nest_short_N         ``short`` (1 to 6): an outer loop of 2, 3 or 4 passes (N mod
                        3) around an inner loop of fixed trip count, in the endless
                        loop
lb_nest_sibling_N       ``sibling`` (1 to 5): two inner loops in one outer loop
lb_nest_three_N         ``three`` (1 to 5): three levels, one outer pass fits
lb_nest_full_N          ``full`` (1 to 4): one outer pass of exactly 48 micro-ops (1,
                        2) or 16 blocks (3, 4)
lb_nest_past_N          ``past`` (1 to 4): one outer pass of 49 micro-ops (1, 2) or 17
                        blocks (3, 4)
lb_nest_call_N          ``call`` (1 to 5): a call and return of a leaf function in the
                        outer loop, before or after the inner loop
lb_nest_exit_N          ``exit`` (1 to 5): the inner trip count drawn at every entry,
                        so its exit is mispredicted about once an outer pass
lb_nest_cross_N         As ``lb_nest_fixed_N`` from seed 1100 + N (1 to 4) and as
                        ``lb_nest_over_N`` from seed 1100 + N (5 to 8), drawn until a
                        32-bit filler of the inner body starts at the last parcel of
                        its window and a 32-bit instruction of the outer loop's own
                        code (its back edge included) does so too
======================  =============================================================

The nested-loop programs are written in the ``+test=gen`` run of both builds
and are drawn for the 16-byte windows of E in both, so the two builds run the
same files. Twenty-two more nests are kept in ``dv/tests/cases`` as parcel lists
from 0x8000_0000 with a loop plan (``.loops``), and
``dv/scripts/loop_plan.py`` writes their ``.mem`` and ``.trace`` into
``build/progs``. A plan line ``loop HEAD EDGE N...`` makes the conditional
branch at EDGE, whose encoded target must be HEAD, taken N times at each entry
and then not taken, with several counts used in turn from entry to entry
across the rounds. A plan line ``branch AT PATTERN`` makes the forward
conditional branch at AT taken or not taken by the letters of PATTERN (``t``
or ``n``), one letter each time the branch is reached, repeated across the
rounds. Direct jumps are taken, and any other branch or an indirect transfer
stops the script. The trace runs from 0x8000_0000 and is cut after the first
taken transfer at or past 5,500 instructions. The testbench does not execute
these programs or any other. The backend decodes each instruction only to
compare its micro-op and takes every branch direction and target from the next
trace entry, so the operands of the loads, stores and floating-point
instructions are never used.

=============  ================================================================
Program        Construction
=============  ================================================================
lb_nest_long   83 parcels. The outer loop runs from the ``lbu`` at
               0x8000_000C to the ``bne`` at 0x8000_0098, taken 38 times,
               around an inner loop from 0x8000_0058 to the ``bne`` at
               0x8000_0060, taken 7 times. Three instructions and a ``j`` to
               0x8000_0000 follow. One outer pass is 100 instructions, 40 of
               them inner passes
lb_nest_turns  32 parcels. The outer loop runs from 0x8000_0000 to the ``bne``
               at 0x8000_0038, taken 13 times, around an inner loop from
               0x8000_0012 to the ``bne`` at 0x8000_0022, taken 3, 5, 8 and 2
               times at its entries in turn, then a ``j`` to 0x8000_0000. An
               outer pass is 11 instructions and 3 to 9 inner passes of five
lb_nest_ends   27 parcels. The outer loop runs from 0x8000_000E to the ``bne``
               at 0x8000_002E, taken 33 times, around an inner loop from
               0x8000_0016 to the ``bne`` at 0x8000_0024, taken 6 times, then a
               ``j`` to 0x8000_0000. The outer ``bne`` crosses the window end at
               0x8000_0030 and the ``fsqrt.s`` at 0x8000_001E the one at
               0x8000_0020. One outer pass is 55 instructions
lb_nest_late   Four nests whose inner exit is a fixed trip count, which the
               loop predictor of F2 predicts against the micro-BTB's taken
               back edge, and whose outer pass does not fit the loop buffer.
               The inner body has two, three, four and two blocks (``_1`` to
               ``_4``), and is taken 9, 5, 3 and 9 times in outer passes of
               92, 91, 65 and 84 instructions. The exit block of ``_4``
               holds eight instructions
lb_nest_if     Three nests whose inner loop holds a forward branch (``branch``
               plan line) that leaves the body's usual path in every third,
               fourth and fifth inner pass (``_1`` to ``_3``). In ``_1`` a
               ``beq`` skips the rest of the head window and in ``_2`` a
               ``bltu`` skips a whole window. Both rejoin at a window start.
               In ``_3`` a ``bne`` goes to an else arm of its own window, and
               the outer pass of 42 or 45 instructions fits the loop buffer
lb_nest_tiny   Three nests whose inner exit runs into a chain of blocks of
               one or two instructions before the outer back edge. The
               blocks end at a ``c.j`` over one parcel (``_1``, eight
               blocks), at a ``jal`` into another window (``_2``, five blocks
               of 32-bit instructions) or hold only a ``c.j`` (``_3``, nine
               blocks behind a one-block inner loop taken seven times)
lb_nest_open   Three nests whose inner back edge, a ``c.bnez`` at window
               offset 12 (``_1``, ``_2``) or a ``bne`` at offset 10 (``_3``),
               is followed by a 32-bit instruction across the window end. The
               exit is a fixed trip count, so F2 turns the exit block into
               one that ends with half of that instruction, and the next
               block starts one parcel into the next window. The outer pass
               fits the loop buffer in ``_1`` (36 instructions) and ``_3``
               (30) and not in ``_2`` (68)
=============  ================================================================

Six nests are built to reach the cases in which the Build E document (Loop
buffer, Supply) says the design misses the supply rule, and an inner body
with a 32-bit instruction across a window end. Each is an outer loop taken
24 times around one inner loop with a fixed trip count, which F2 predicts
from its loop predictor, and its outer pass does not fit the loop buffer.
Except in ``lb_nest_early``, the outer code enters the inner loop with a
``c.j`` to its head at 0x8000_0020, so the head block can hit its record.

================  =============================================================
Program           Construction
================  =============================================================
lb_nest_first     Two inner blocks, taken three times. The ``beq`` at
                  0x8000_0026 in the head block is taken only in the first
                  inner pass (``branch`` plan line), which F2 predicts and the
                  micro-BTB does not, so F2 overrides the head block that
                  starts the supply at every entry. 56 instructions a pass
lb_nest_unarmed   Two inner blocks, taken four times. The ``beq`` at
                  0x8000_0018 of the outer code is taken by a pattern of 97
                  random letters, so its mispredicts disarm the wait before
                  many entries, and the override of the inner exit then finds
                  a loop-buffer block past IF1. 67 or 68 instructions a pass
lb_nest_mismatch  As ``lb_nest_first`` with the inner loop taken five times
                  and the ``beq`` not taken in 24 inner passes and taken in the
                  next 24. Once the micro-BTB and F2 agree on the new shape of
                  the head block, that block misses its record at IF0 and no
                  redirect follows. 77 or 59 instructions a pass
lb_nest_wide      One inner block of four instructions ending at the
                  ``c.bnez`` at 0x8000_0026, taken nine times. The exit block
                  holds eight instructions, and the override of the exit
                  converts it in IF1. 69 instructions a pass
lb_nest_early     One inner block ending at the ``c.bnez`` at 0x8000_0024,
                  taken nine times, followed by a ``jal`` that leaves through
                  four more ``jal`` blocks at 0x8000_0822, 0x8000_1024,
                  0x8000_1826 and 0x8000_2028. These share the BTB set of the
                  exit block and evict its entry in most outer passes, so F2
                  predicts the exit without the ``jal`` and predecode redirects
                  the exit block to it. 4,118 parcels, 56 instructions a pass
lb_nest_straddle  Two inner blocks, taken four times. The ``fsqrt.s`` at
                  0x8000_002E crosses the window end, and the exit block,
                  which starts one parcel into the next window, goes through
                  the icache behind the loop-buffer block that holds the
                  first half. 73 instructions a pass
================  =============================================================

======================  ======================  ==================================================
Test                    Program                 Stimulus and requirement
======================  ======================  ==================================================
lb_call                 lb_call                 A capture, and at least 85% of micro-ops from the
                                                loop buffer (counters 18 and 19)
lb_call_sv39            lb_call                 As ``lb_call``, under Sv39
lb_mismatch             lb_mismatch             At least 20 ends of supply by mismatch (counter 24)
lb_redirect             lb_call                 A replay or flush every 40 cycles on average; at
                                                least 10 ends by redirect (counter 25)
lb_fencei               lb_call                 Four ``fence.i`` from the backend; a discarded body
                                                (counter 17) and an end by discard (counter 27)
lb_sfence_sv39          lb_call                 As ``lb_fencei`` with ``sfence.vma`` under Sv39
lb_asid_sv39            lb_call                 Four ASID switches to new address spaces; a
                                                discarded body
lb_mode_sv39            lb_call                 Four switches between Sv39 and Sv48; a discarded
                                                body
lb_priv                 lb_call                 Four privilege switches (M, S, U) in Bare mode; a
                                                discarded body
lb_pflush               lb_call                 A predictor flush by CMD[0] and one by
                                                ``context_switch``; an end by predictor flush
                                                (counter 26)
lb_max_uops             lb_max_uops             A capture, at least 80% of micro-ops from the loop
                                                buffer
lb_over_uops            lb_over_uops            No capture and no loop-buffer block
lb_max_blocks           lb_max_blocks           As ``lb_max_uops``
lb_over_blocks          lb_over_blocks          As ``lb_over_uops``
lb_off                  lb_call                 CTRL[0] clear; no capture and no loop-buffer block
lb_straddle             lb_straddle             A capture, at least 80% from the loop buffer
lb_stale_straddle       lb_stale_straddle       A block with the pointer after a straddle from the
                                                loop buffer reaches predecode before the next
                                                loop-buffer block, as in ``uc_stale_straddle_ring``
lat_lb                  lb_call                 Replays of the loop head; at least 250 whose first
                                                block the loop buffer supplies, each at most 5
                                                cycles from the redirect to the first micro-op at
                                                rename, and at least half the micro-ops from the
                                                loop buffer
lb_exit_overflow        lb_exit_overflow        A capture and at least 400 loop-buffer blocks from the
                                                ninth iteration of the four micro-op loop on
lb_wrong_path_overflow  lb_wrong_path_overflow  A capture and at least 600 loop-buffer blocks from the
                                                ninth iteration of the four micro-op loop on
reset_lb_supply         lb_call                 Reset in the cycle after the 200th block issued from
                                                the loop buffer; after it, as ``lb_call``
reset_lb_capture        lb_call                 Reset after a cycle in which a capture appended
                                                lanes; after it, as ``lb_call``
lb_edge_straddle        lb_edge_straddle        CTRL 0x7, rename ready in 95% of cycles; at least
                                                85% of micro-ops from the loop buffer, the
                                                requirement for loop kernels
lb_stale_off_N          lb_stale_body           Start N of 40 (seed 70N): CTRL 0x6, rename ready
                                                in 95% of cycles in stalls of 5 to 80 cycles,
                                                retirement 4 cycles after delivery, and each
                                                mispredict resolved 3 cycles after its first
                                                wrong-path micro-op at rename
lb_stale_on_N           lb_stale_body           As ``lb_stale_off_N`` with CTRL 0x7; at most the
                                                cycles of ``lb_stale_off_N`` from the first
                                                micro-op at rename to the last
lb_nest_off             lb_nest                 Seed 661, CTRL 0x6, rename always ready,
                                                retirement in the cycle after delivery, and each
                                                mispredict resolved 2 cycles after its first
                                                wrong-path micro-op at rename
lb_nest_on              lb_nest                 As ``lb_nest_off`` with CTRL 0x7; at most the
                                                cycles of ``lb_nest_off`` over the 4,000
                                                instructions after the first 1,500, and at least
                                                85% of the micro-ops of that span from the loop
                                                buffer
lb_nest_fixed_off_N     lb_nest_fixed_N         As ``lb_nest_off`` with seed 81N
lb_nest_fixed_on_N      lb_nest_fixed_N         As ``lb_nest_on`` with seed 81N, without the
                                                share
lb_nest_vary_off_N      lb_nest_vary_N          As ``lb_nest_off`` with seed 82N
lb_nest_vary_on_N       lb_nest_vary_N          As ``lb_nest_fixed_on_N`` with seed 82N
lb_nest_over_off_N      lb_nest_over_N          As ``lb_nest_off`` with seed 83N
lb_nest_over_on_N       lb_nest_over_N          As ``lb_nest_fixed_on_N`` with seed 83N; the
                                                loop-buffer share of the span at least the
                                                percentage in ``lb_nest_over_N.bound``
lb_nest_K_off_N         lb_nest_K_N             As ``lb_nest_off`` with seed 84N to 91N by kind
                                                (shared, short, sibling, three, full, past, call,
                                                exit)
lb_nest_K_on_N          lb_nest_K_N             As ``lb_nest_fixed_on_N``; the loop-buffer share
                                                of the span at least the percentage in
                                                ``lb_nest_K_N.bound``: 85 where one outer pass (a
                                                round of the endless loop for ``short``) fits 48
                                                micro-ops and 16 blocks, otherwise the bound of
                                                ``lb_nest_over_N``
lb_nest_cross_off_N     lb_nest_cross_N         As ``lb_nest_off`` with seed 92N
lb_nest_cross_on_N      lb_nest_cross_N         As ``lb_nest_fixed_on_N`` with seed 92N, and for N
                                                5 to 8 with the share bound of ``lb_nest_over_N``
lb_nest_P_off           lb_nest_P               As ``lb_nest_off`` with seed 931, 932 and 933 for
                                                ``long``, ``turns`` and ``ends``, 941 to 953
                                                for ``late_1`` to ``open_3`` in the order of
                                                the programs above, and 954 to 959 for
                                                ``first``, ``unarmed``, ``mismatch``,
                                                ``wide``, ``early`` and ``straddle``
lb_nest_P_on            lb_nest_P               As ``lb_nest_fixed_on_N``
======================  ======================  ==================================================

``lat_lb`` samples a replay only when the loop-buffer monitor sees the block
of its first micro-op looked up and issued from the loop buffer after the
replay, with no delivery-stage failure between that issue and the micro-op
at rename. A replay sent while a newly captured body is still watched until
its newest block commits empties the body, and its block is fetched through
the icache. Such replays are counted apart in a ``NOTE`` line with their
largest latency and are not held to the 5 cycles. In ``make test-top-e`` one
of the 288 replays is of that kind and takes 7 cycles.

``lb_stale_on_N`` takes the span cycles of ``lb_stale_off_N`` over the whole
trace as ``+base_span``. The rename stalls of both runs are drawn once a
cycle from a stream of their own, seeded at the start of the run, and
retirement and mispredict resolution take fixed times, so the two runs of a
start differ only in CTRL[0].

The nested-loop runs measure trace entries 1,500 to 5,500
(``+span_from=1500``, ``+span_count=4000``), and ``lb_nest_on_*`` takes the
span cycles of its ``_off`` run as ``+base_span``. The bound of
``lb_nest_over_N`` is half the share of the span's instructions that lie in
inner passes other than the first and the last of their outer pass, which
the generator writes beside the program. The inner loop of these programs
can be held while the outer pass overflows, and those passes can then hit. A trace of these programs ends at a taken transfer,
because the backend commits a block cut short by the end of the trace
without its later instructions, while the front end trains the block with
the branch it delivered, and the TAGE monitor then stops the run with an
update that no committed block explains. The 200 runs take about 40 seconds (not timed again after the last six pairs)
at four at a time (``make -j4``).

Build P runs the programs ``lb_nest_vary_N``, ``lb_nest_over_N``,
``lb_nest_past_N``, ``lb_nest_exit_N``, ``lb_nest_cross_N`` and the twenty-two
nests of ``dv/tests/cases`` in pairs of the same names and seeds, with CTRL
0x6 and then 0x7, so with the micro-op cache off and on. The settings and the
span are those of the E pairs, and the run with CTRL[0] set may take no more
cycles over the span. P has no loop buffer, so no share is required. The
windows of P are 32 bytes, so a nest drawn for E can take other blocks in P,
and every run must still reach the end of its trace with every micro-op
checked. The 106 runs take about 16 seconds at three at a time (not timed again
after the last six pairs). The summary
of ``make test-top`` prints how many of these starts were slower with
CTRL[0] set.

The new pairs gave the figures below in ``make build/top_e/logs/<run>.log``
and ``make build/top/logs/<run>.log`` (cycles over the span, CTRL[0] set
against clear, and the loop-buffer share of the span in E). The runs of E
that take more cycles with CTRL[0] set are listed in ``TOP_E_XFAIL``.

================  ====================  ========  ====================
Program           E, set against clear  E share   P, set against clear
================  ====================  ========  ====================
lb_nest_long      1,173 / 1,184         34.1%     936 / 938
lb_nest_turns     1,821 / 1,822         80.2%     1,604 / 1,619
lb_nest_ends      1,482 / 1,487         61.5%     1,324 / 1,337
lb_nest_cross_1   2,183 / 2,184         68.7%     1,529 / 1,529
lb_nest_cross_2   2,065 / 2,063         94.2%     1,316 / 1,328
lb_nest_cross_3   1,767 / 1,771         96.2%     1,395 / 1,424
lb_nest_cross_4   1,805 / 1,806         95.9%     1,285 / 1,300
lb_nest_cross_5   1,884 / 1,886         40.0%     1,705 / 1,723
lb_nest_cross_6   1,127 / 1,127         48.4%     934 / 941
lb_nest_cross_7   2,978 / 2,979         49.1%     1,742 / 1,750
lb_nest_cross_8   1,234 / 1,235         65.6%     692 / 698
lb_nest_late_1    1,165 / 1,165         71.5%     1,059 / 1,063
lb_nest_late_2    1,233 / 1,235         56.9%     819 / 824
lb_nest_late_3    1,279 / 1,284         52.7%     777 / 783
lb_nest_late_4    1,269 / 1,273         72.7%     1,159 / 1,163
lb_nest_if_1      1,458 / 1,452         61.2%     1,360 / 1,364
lb_nest_if_2      1,418 / 1,414         53.4%     1,159 / 1,180
lb_nest_if_3      1,479 / 1,475         59.2%     1,298 / 1,324
lb_nest_tiny_1    1,530 / 1,524         44.3%     1,437 / 1,443
lb_nest_tiny_2    1,596 / 1,597         68.4%     1,226 / 1,230
lb_nest_tiny_3    1,285 / 1,341         57.9%     1,256 / 1,262
lb_nest_open_1    1,155 / 1,160         97.9%     1,036 / 1,053
lb_nest_open_2    1,210 / 1,211         53.1%     1,074 / 1,084
lb_nest_open_3    1,530 / 1,532         92.0%     1,101 / 1,114
lb_nest_first     1,466 / 1,466         23.9%     959 / 970
lb_nest_unarmed   1,425 / 1,393         53.1%     909 / 978
lb_nest_mismatch  1,561 / 1,562         36.8%     1,099 / 1,179
lb_nest_wide      1,142 / 1,142         38.6%     959 / 966
lb_nest_early     3,364 / 3,223         17.8%     3,180 / 3,233
lb_nest_straddle  1,046 / 1,060         55.7%     635 / 642
================  ====================  ========  ====================

In P every start took as many cycles or fewer with the micro-op cache on,
``lb_nest_exit_on_2`` for example 3,333 against 3,585.

The two overflow tests read counters 14 and 16 when rename reaches the ninth
iteration of the four micro-op loop (the trace entry in the ``.phase`` file
beside the program) and again at the end. That loop's capture replaces any
body that a wrong path of the rounds completed in the shape of the later
loop, so the difference shows whether the later loop was captured and
supplied after the overflows of the rounds. Every E run prints the
overflows that the reference model found, those in a cycle whose redirect
names a lane in C, and the triggers it refused for the overflow tail. Under
the rules before the fix of the design review's cases L2 and L3, both tests
failed: ``lb_exit_overflow`` overflowed once past the tail not taken and then
refused 338 triggers, and ``lb_wrong_path_overflow`` overflowed 38 times on
wrong paths, once in the cycle of the redirect that named the overflowing
lane. Under the fixed rules the model finds no overflow in either test, and
no capture of ``lb_wrong_path_overflow`` has the 49th micro-op or the first
lane of a 17th block as the oldest lane that a redirect names in its cycle,
so that test no longer reaches the case of L2. A trigger in state captured
must now be confirmed by a second trigger with its tail, and a round holds
one trigger of the loop, which keeps the loop from starting a capture in a
round that begins with a body held. The captures of the rounds were not
counted on their own. Every E run prints the count above.

Both reset tests assert reset for six cycles, read ID over APB in the first
cycle after it and restart fetch in that cycle, as the other reset tests do.
The program then runs again from its start, and the counters, which reset
clears, must show a new capture and the share of ``lb_call``.

A context switch comes with a flush redirect that names the oldest
delivered micro-op when every older block is committed. Commits trail a loop
that runs a block a cycle, so most switches come with a restart instead.
Every ``lb_*`` test also runs the scoreboard, so no block may be lost,
duplicated or reordered at any end of supply. The summary of
``make test-top-e`` prints the loop-buffer share of the three loop kernels
(``kernel_lp_*``, target at least 85%), the icache data-way reads per fetch
block over the machine-mode runs (at most 1.2), every block rate under its
target (one block per cycle, or at most two bubbles for ``rate_jchain128``),
the loop-buffer share of ``lb_edge_straddle``, the starts of
``lb_stale_body`` and of the nested-loop programs that were slower with
CTRL[0] set, the loop-buffer share of ``lb_nest`` over its span, and the redirect
latencies of ``lat_ic_straddle`` (at most 8 cycles) and ``lat_lb`` (at most
5).

The required tests of the loop buffer and the runs of ``make test-top-e``
that cover them are listed below. A run covers a cause only where it
requires the counter named, and the scoreboard checks the micro-op stream in
every run. The self-modifying and remap runs show that a captured body was
discarded at a fence, not which loop it held. A backend redirect ends at
most one supply, so the ends by redirect beyond the redirects that the
backend sent were ended by redirects of the front end.

=======================================  ==================================  =====================================
Requirement                              Runs                                Checked by
=======================================  ==================================  =====================================
End of supply by mismatch                ``lb_mismatch``                     Counter 24, at least 20
End by backend redirect                  ``lb_redirect``                     Counter 25, at least 10
End by early redirect                    ``lb_nest_fixed_on_15``             Counter 25 less the backend's
                                                                             redirects, at least 20 (early,
                                                                             delivery-stage and override redirects
                                                                             are not told apart)
End by ``fence.i``                       ``lb_fencei``                       Counters 17 and 27, at least 1
End by ``sfence.vma``                    ``lb_sfence_sv39``                  Counters 17 and 27, at least 1
End by ASID change                       ``lb_asid_sv39``                    Counter 17, at least 1
End by MODE change                       ``lb_mode_sv39``                    Counter 17, at least 1
End by privilege change                  ``lb_priv``                         Counter 17, at least 1
End by predictor flush                   ``lb_pflush``                       Counter 26, at least 1
Self-modifying code, loop captured       ``smc_fencei``,                     A capture, and a captured body
                                         ``smc_sv39_fencei``,                discarded at a fence of the program
                                         ``smc_btb_bare``, ``smc_btb_sv39``  (counters 16 and 17)
Page remap, loop captured                ``smc_remap_sv39``                  As above
Body with a call                         ``lb_call``, ``lb_call_sv39``       A capture, share at least 85%
Body one micro-op or block over          ``lb_over_uops``,                   No capture and no loop-buffer block
                                         ``lb_over_blocks``
Body at the limits                       ``lb_max_uops``, ``lb_max_blocks``  A capture, share at least 80%
Overflow on a path that leaves the loop  ``lb_exit_overflow``,               The later loop captured and supplied
                                         ``lb_wrong_path_overflow``
Reset alone                              every run                           ID read in the first cycle after it
Reset in mid-traffic                     ``reset_bare_pages``,               ID read and a restart in the first
                                         ``reset_sv39_pages``,               cycle after it, then the whole
                                         ``reset_redirect0_bare_pages``,     program
                                         ``reset_redirect1_sv39_pages``
Reset during supply and capture          ``reset_lb_supply``,                As above, then a capture and the
                                         ``reset_lb_capture``                share of ``lb_call``
=======================================  ==================================  =====================================

The last full run of ``make test-top-e``, in ``.ci/run`` on the landed
design, passed 118 of its 121 tests. The other three, ``kernel_lp_matrix``,
``kernel_lp_strscan`` and ``bare_br_sort``, are listed in ``TOP_E_XFAIL``
with their reasons. ``asid_sv39_branchy`` failed in the run before because
the walker and the memory model disagreed on the region of ASIDs 8 and 9
(Address-space switches, above), and passes since that was corrected.
The figures of that run:

==========================================  ============  ========================
Figure (test)                               Target        Measured
==========================================  ============  ========================
Loop-buffer micro-ops (kernel_lp_checksum)  at least 85%  96.5%
Loop-buffer micro-ops (kernel_lp_matrix)    at least 85%  84.8%
Loop-buffer micro-ops (kernel_lp_strscan)   at least 85%  77.8%
Data-way reads per block (bare_*)           at most 1.2   0.905 over 24 programs
Micro-BTB taken branches (rate_jchain8)     1 per cycle   1.000 cycles per block
Main-BTB-only branches (rate_jchain128)     at most 2     2.00 bubbles
Redirect, icache hit (lat_ic_straddle)      at most 8     8 cycles
Redirect, loop-buffer hit (lat_lb)          at most 5     5 cycles
==========================================  ============  ========================

The testbench counts the ends of supply by cause from counters 24 to 27. In
``kernel_lp_matrix`` supply ends 264 times at a mismatch and 615 times at a
redirect, and in ``kernel_lp_strscan`` 291 and 474 times. ``lb_straddle``, whose first three records end
with the first half of a 32-bit instruction, takes 98.6% of its micro-ops
from the loop buffer.

Block-shape programs
--------------------

``dv/scripts/block_plans.py`` writes the parcel list and loop plan of each
program below into the build folder, and ``loop_plan.py`` turns them into a
trace and a memory image, as it does for the nests of ``dv/tests/cases``.
The ``lb_lanes`` programs are built on the 16-byte windows of E and are 6,000
trace entries long. The ``uc_*`` programs are built on the 32-byte windows of
P and are 20,000 entries long. Fillers are compressed ``addi``, so every
parcel of a filler run starts an instruction.

=====================  ===========================================================
Program                Construction
=====================  ===========================================================
lb_lanes_N             Every block holds N micro-ops (N from 1 to 8) and lies in a
                       window of its own, ended by a ``c.j`` to the next block or,
                       for a back edge, by a ``c.bnez`` at parcel 7. The head block
                       of the outer loop is followed by an inner loop of four
                       blocks (three for N of 5 to 8), taken 6 times at every
                       entry, and by two more blocks, the last of which closes the
                       outer loop of 1,000 trips. The block after the inner exit
                       starts at parcel 0 of the next window.
lb_lanes_mix           As above, with blocks of 1 to 8 micro-ops, an inner loop of
                       six blocks taken 4 times and five blocks after it.
lb_lanes_vary_N        Blocks of N micro-ops (N from 1 to 3) and an inner loop of
                       two blocks, taken 2, 3, 4 and 5 times at its entries in
                       turn. An outer pass holds 9 to 15 blocks and at most 45
                       micro-ops, so it fits the loop buffer, and the body
                       captured around the inner loop misses in every pass whose
                       inner trip count differs from that of the captured pass.
lb_lanes_vary_pairs    Blocks of 1 to 3 micro-ops and an inner loop of three
                       blocks, taken 3, 3, 5, 2, 4 and 4 times in turn.
uc_pairs_entries       One window at 0x8000_0400 of fifteen fillers and a ``c.j``
                       at parcel 15 back to a chain of forward ``bne`` at
                       0x8000_0300, which enters the window in turn at the first
                       parcel of each of its eight parcel pairs.
uc_every_entry         As ``uc_pairs_entries``, entered at all sixteen parcels.
uc_short_entries       As ``uc_pairs_entries``, entered at parcels 8 to 13, so the
                       six blocks hold at most eight micro-ops each.
uc_straddle_entries    Four windows from 0x8000_0400. The first three end with a
                       32-bit ``addi`` across the window end, and the fourth with
                       the ``c.j`` back to the chain. The first window is entered
                       at parcels 0, 3, 6, 9, 12, 14 and 15.
uc_set_ring            Eight windows 1 KiB apart from 0x8000_1000, so in one
                       micro-op cache set, each entered at parcel 0 and left by a
                       ``jal`` to the next, the last to the first. Their blocks
                       hold 1 to 15 micro-ops and take 12 ways together. A ``bne``
                       in the third window runs the second and third windows
                       again 0, 1 or 2 times in turn.
uc_set_fit             As ``uc_set_ring`` with three windows, whose blocks of 9 to
                       15 micro-ops take two ways each, six in all.
uc_shapes_fit          Three windows 1 KiB apart, each entered at parcel 0. A
                       forward ``bne`` at parcel 6 leaves by its pattern for a
                       ``jal`` in the next window, so the block ends at parcel 7
                       (seven micro-ops, one way) or at a ``jal`` at parcel 14
                       (fourteen, two ways).
uc_shapes_ring         As ``uc_shapes_fit`` with five windows, which take ten ways
                       when every block is long.
=====================  ===========================================================

``smc_lb`` (``dv/tests/cases/smc_lb.S``) calls a loop of 40 iterations three
times. Its body is three blocks of compressed instructions: two ended by a
``c.j`` to the next parcel, three ended by a ``c.j`` to the third block, and
six ended by the ``c.bnez`` back edge. The
program then rewrites one parcel of the body with a store and ``fence.i``
and calls the loop three times again, in four rounds: a ``c.j`` becomes a
``c.nop`` so that the first two blocks merge, an immediate changes, an
``addi`` becomes a jump over two instructions, and the original body
returns, which takes three stores and fences. The code after each fence
starts a line of its own.

The runs below check the micro-op stream of every run and, in E, the
loop-buffer model. Where every block of a program holds N micro-ops, the run
requires counter 18 to equal N times counter 14 (``+lb_block_uops``). Supply
goes on after the trace ends, so counter 18 is read between two reads of
counter 14 and must lie between N times each. In P, a run whose backend
raises fences (``+fence_count``) requires counter 17 to equal the number of
fences completed, and every such run, in either build, requires all its
fences to complete. In the run names of E, K is the part of the program name
after ``lb_lanes_``, for the programs given.

===============================  ====================  ==============================================
Runs                             Programs (K)          Stimulus and requirement
===============================  ====================  ==============================================
lb_lanes_K_off, _on (E)          All thirteen          Each program with CTRL 0x6 and then 0x7, at
                                                       full rename bandwidth as the nest pairs. The on
                                                       run may take no more cycles over trace entries
                                                       1,500 to 5,500 and needs at least 100 blocks
                                                       from the loop buffer
lb_lanes_stall_K_off, _on (E)    1, 2, 3, mix,         Rename stalls of 5 to 80 cycles as in
                                 vary_2                ``lb_stale_body``. The on run may take no more
                                                       cycles over the whole trace, here and in the
                                                       next two kinds
lb_lanes_press_K_off, _on (E)    1, 2, 3, mix,         Stalls of 1 to 6 cycles that leave rename ready
                                 vary_2, vary_pairs    in 30% of cycles, so the write queue stays full
lb_lanes_half_K_off, _on (E)     1, 2, 3, mix,         Stalls of 1 to 8 cycles with rename ready in
                                 vary_3                half of the cycles, retirement 6 cycles after
                                                       delivery
lb_lanes_inject_K (E)            1, 2, 3, mix,         CTRL 0x7, backend replays and flushes every 7
                                 vary_pairs            cycles on average; at least one capture
lb_lanes_inject_press_K (E)      1, 2, mix             As above under the stalls of the press runs
lb_lanes_fencei_K (E)            2, mix                Twelve ``fence.i`` of the backend under rename
                                                       stalls; at least one body discarded and one
                                                       supply ended by a discard
lb_lanes_fencei_press_K (E)      1, mix                As above under the stalls of the press runs
lb_nest_vary_press_N_off, _on    ``lb_nest_vary_N``    The eight nests of the gen run as pairs under
(E)                                                    stalls of 1 to 6 cycles that leave rename ready
                                                       in 35% of cycles
lb_fence_nest_fixed_6 (E)        ``lb_nest_fixed_6``   Eight ``fence.i`` of the backend under those
                                                       stalls
smc_lb, smc_lb_stall (E)         ``smc_lb``            ``+test=smc``, the second under rename stalls;
                                                       at least one capture and four bodies discarded
                                                       (counter 17)
uc_short_entries (P)             ``uc_short_entries``  At least 1,111 blocks from the micro-op cache,
                                                       half of the 2,222 entry blocks, whose six lines
                                                       fit their set under any set function
uc_set_ring (P)                  ``uc_set_ring``       Eight ``fence.i`` of the backend; at least 228
                                                       blocks through the icache, one in each pass,
                                                       because the ring needs 12 ways of one set
uc_set_fit, uc_shapes_fit (P)    ``uc_set_fit``,       Eight ``fence.i``; at least 833 and 909 blocks
                                 ``uc_shapes_fit``     from the micro-op cache, half of the blocks at
                                                       parcel 0
uc_shapes_ring (P)               ``uc_shapes_ring``    Eight ``fence.i``; the micro-op stream and
                                                       counter 17 only
uc_pairs_entries,                The same names        The micro-op stream only, because which entries
uc_every_entry,                                        hit depends on the set function
uc_straddle_entries (P)
uc_set_ring_stall,               ``uc_set_ring``,      Stalls of 5 to 60 cycles with rename ready in
uc_pairs_entries_stall (P)       ``uc_pairs_entries``  70% of cycles and injected redirects every 40
                                                       cycles on average, with the fences of
                                                       ``uc_set_ring`` in the first
smc_lb (P)                       ``smc_lb``            ``+test=smc`` with the micro-op cache
===============================  ====================  ==============================================

The summary of ``make test-top-e`` prints how many ``lb_lanes`` pairs took
more cycles with CTRL[0] set. The runs of E that fail are listed in
``TOP_E_XFAIL`` with their figures and reasons. Every P run above passes in
single runs (``make build/top/logs/<run>.log``), which read the counters
below.

==================  ============================  =========  ======
Run                 Counter                       Bound      Read
==================  ============================  =========  ======
uc_short_entries    14, micro-op cache blocks     1,111      6,737
uc_set_ring         15, icache blocks             228        1,316
uc_set_fit          14                            833        1,702
uc_shapes_fit       14                            909        2,790
==================  ============================  =========  ======

Counter 17 read 8 for the 8 fences of the backend in each P run that has them.

Runtime
-------

Instructions are those retired by the program and cycles the testbench's
count to the end of the test; both are blank for a test stopped by an
assertion. Seconds are wall-clock times of single runs with
``make build/top/logs/<test>.log``, two at a time, on a shared 8-core machine
that was running other jobs, with the main branch merged. The 79 tests took
1,708 seconds in two streams, about 14 minutes, before the Verilator build
and the unit tests. The three branch kernels take 1.24 of the 2.21 million
cycles. The Result column is that of the last full run of ``.ci/run``.
The other columns come from the single runs and were not measured again
after the changes to block formation, straddling exits and the redirect
latency, which change the cycle counts (the branch kernel ``br_interp``, for
example, fell from about 442,000 to 217,000 cycles).

====================  ============  ==========  =======  =======
Test                  Instructions  Cycles      Seconds  Result
====================  ============  ==========  =======  =======
bare_loops                  18,652      14,305        9  pass
bare_loops_os               22,976      16,328       13  pass
bare_branchy                24,296      36,073       32  pass
bare_branchy_o1             26,987      36,109       27  pass
bare_dispatch                9,986       8,714        3  pass
bare_dispatch_os             9,255       8,182        4  pass
bare_recurse                 8,688       9,664        5  pass
bare_fp_amo                  2,470       2,319        1  pass
bare_rvc_edge                3,614       2,989        1  pass
bare_pages                   2,556       3,496        1  pass
bare_traps                   2,237       6,710        2  pass
sv39_loops                  18,652      14,173        6  pass
sv39_rvc_edge                3,614       3,134        1  pass
sv39_pages                   2,556       3,589        2  pass
sv48_branchy                24,296      36,546       15  pass
sv48_pages                   2,556       3,564        2  pass
sv39_super_dispatch          9,986       8,689        3  pass
stall_recurse                8,688      10,761        4  pass
inject_branchy              24,296      41,198       16  pass
inject_dispatch              9,986      10,042        3  pass
inject_sv39_rvc_edge         3,614       3,907        1  pass
reset_sv39_pages             2,556       4,795        1  pass
reset_bare_pages             2,556       3,501        2  pass
fence_branchy               24,296      36,294       13  pass
sfence_sv39_pages            2,556       3,778        1  pass
pflush_branchy              24,296      39,699       35  pass
axierr_pages                   123       1,504        1  pass
decerr_rvc_edge                285       1,516        1  pass
ptwpf_sv39_pages               123       1,571        1  pass
ptwaf_sv48_pages               127       1,586        1  pass
ptwnox_sv39_loops                1       1,190        1  pass
badpc_bare_loops            18,652      14,643       12  pass
badpc_sv39_loops            18,652      14,775       12  pass
rate_jchain8                 4,000       5,294        4  pass
rate_jchain128               4,096      14,976       12  pass
lat_ic_straddle             12,000       3,997        4  pass
lat_uc_straddle             12,000       3,785        3  pass
lat_uc_hit                  12,000       3,754        2  fail
ooo_branchy                 24,296      43,733       34  pass
ooo_sv39_dispatch            9,986       9,176        8  pass
rasovf_recurse               8,688       9,513        7  pass
decay_branchy_o1            26,987      36,524       28  fail
runoff_bare                    192       3,054        2  pass
runoff_sv39                    192       3,077        2  pass
runoff_sv48                    192       3,071        2  pass
badjump_sv48                                          2  pass
asid_sv39_branchy                                    31  pass
smc_fencei                  15,720       5,433        4  pass
smc_remap_sv39                                        3  pass
topedge_bare                 2,017       1,942        2  pass
topedge_sv39                 2,017       2,023        1  pass
topedge_sv48                 2,017       2,023        2  pass
rasovf_ras_deep             26,381      20,541       20  pass
kernel_lp_checksum          41,540      15,014       13  pass
kernel_lp_matrix            35,942      13,476       11  pass
kernel_lp_strscan           25,588      15,274       12  pass
straddle_loop                                         8  pass
straddle_loop_progs                                   6  pass
prefetch_off                46,267      74,306       34  pass
prefetch_on                 46,267      74,306       35  pass
bare_br_sort               571,041     482,212      413  pass
bare_br_interp             383,326     430,424      319  pass
bare_br_hash               515,653     326,923      300  pass
bare_lp_checksum            41,540      14,991       11  pass
bare_lp_matrix              35,942      13,376       11  pass
bare_lp_strscan             25,588      15,398       10  pass
bare_gen_3                  20,401       9,993        7  pass
bare_gen_7                  20,988      12,537        7  pass
bare_gen_11                 20,461      10,601        6  pass
sv39_gen_7                  20,988      12,651        7  pass
sv48_gen_11                 20,461      10,694        9  pass
inject_gen_3                20,401      12,424        9  pass
stall_sv48_gen_7            20,988      16,817       13  pass
bare_loop_straddle          12,379       8,210        7  pass
bare_ras_deep               26,381      20,548       17  pass
bare_big_code               46,267      29,598       25  pass
bare_top_edge                2,017       2,002        2  pass
sv39_loop_straddle          12,379       8,267        5  pass
smc_sv39_fencei             15,720       5,471        3  pass
Total                    2,525,490   2,212,773     1708
====================  ============  ==========  =======  =======

The tests below were added or changed later and were run the same way,
alone, with the corrector, loop and ITTAGE monitors bound. Seconds are the
simulator's wall-clock times, and for the failing tests from
``redirects_dispatch`` on, those of the whole run.

==========================  ============  ==========  =======  =======
Test                        Instructions  Cycles      Seconds  Result
==========================  ============  ==========  =======  =======
uc_bogus_exit                     12,900       7,858        3  pass
uc_loop_exit                      20,250       9,281        3  pass
uc_ftq_reuse                      57,924      18,239        7  pass
uc_straddle                       14,058      13,254        4  pass
uc_straddle_axierr                 2,149       3,767        2  pass
uc_straddle_ptwpf_sv39             2,157       3,758        2  pass
uc_alias                          15,440       4,260        1  pass
asid_sv39_branchy                 24,296      37,204       17  pass
badjump_sv48                         224       3,902        1  pass
runoff_straddle_bare                  64       1,404        1  pass
runoff_straddle_sv39                  64       1,421        1  pass
decay_rows                     2,660,352   1,139,786      402  fail
lat_uc_cold_ubtb                  35,772      18,357        8  pass
redirects_dispatch                 9,986       8,885        4  pass
redirects_sv39_gen_3              20,401      14,037        3  pass
pflush_restart_dispatch            9,984       8,767        5  pass
rasovf_exact                       6,540      11,284        6  pass
smc_btb_bare                       1,889       2,870        1  pass
smc_btb_sv39                       1,889       2,908        2  pass
wrap_sv48                             64       1,253        1  pass
lat_way_stale                     22,320       9,354        3  fail
lat_way_off                       22,320       8,316        5  pass
lat_way_stale_uc                  22,320       9,691        3  fail
crossjump_up_sv48                     24       3,070        2  pass
crossjump_down_sv48                   24       3,087        1  pass
directjump_sv48                      212       3,254        2  pass
lat_ic_full                       11,517       6,773        1  pass
reset_redirect0_bare_pages         2,556       4,380        2  pass
reset_redirect1_sv39_pages         2,556       4,577        2  pass
badreset_bare_loops               18,652      11,315        3  pass
badreset_sv48_loops               18,652      11,368        7  pass
ind_loop_6                         8,982       9,878        2  pass
ind_loop_30                       32,982      27,476        5  pass
ind_loop_60                       62,982      55,324       10  pass
rate_cbr1                          8,000       9,177        4  fail
rate_cbr3                         16,000       9,183        5  fail
rate_cbr7                         32,000       9,188        5  fail
rate_bchain2                       8,000       5,236        1  pass
rate_bchain4                       8,000       9,258        6  fail
rate_bchain8                       8,000       9,334        5  fail
ind_loop_d6                        9,000      11,490        7  fail
ind_loop_d30                      33,000      28,634       16  fail
ind_loop_d60                      63,000      56,247       22  fail
ind_own_d6                         9,500      10,749        2  pass
ind_own_d30                       33,500      27,803        5  pass
ind_own_d60                       63,500      55,233       10  pass
bare_gen_123                      21,400      15,023        3  pass
==========================  ============  ==========  =======  =======
