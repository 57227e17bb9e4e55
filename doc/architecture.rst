Husum-IFU microarchitecture
===========================

Husum-IFU is the instruction-fetch front end of an RV64GC core. A prediction
pipeline writes fetch blocks into a fetch target queue (FTQ). A fetch
pipeline takes blocks from the FTQ, translates them, reads them from the
micro-op cache or from the instruction cache, predecodes and decodes them,
and hands up to eight
micro-ops per cycle to rename in program order. The backend returns
redirects and block commits, and the predictors train from the FTQ after
commit. Everything runs on one clock at 400 MHz with one synchronous reset.

The port-level behaviour is specified in the interface specification
(``doc/interface.rst``). This document describes how the units implement it.

Units
-----

=================  ==============================================================
Unit               Contents
=================  ==============================================================
hf_ifu             Top level of build P
hf_bpu             Prediction pipeline top; instantiates the four parts below,
                   the micro-BTB, the history and the return stack
hf_bpu_f0          Next-address selection, F0 allocation and the predictor read
                   request
hf_bpu_pred        F1 and F2: the BTB and TAGE, final block prediction, override
                   decision, FTQ write and training requests
hf_bpu_redirect    Redirect arbitration, the registered backend redirect,
                   rewritten block end and history bits, history, return-stack
                   and loop repair requests
hf_bpu_sweep       Initialization sweep and predictor flush sequencing
hf_ubtb            64-entry fully associative micro-BTB in flops
hf_btb             4,096-entry, 4-way BTB with partial tags and two slots an entry
hf_tage            8K-entry bimodal base and eight tagged tables
hf_ghist           1,024-bit circular global history, path history, speculative and
                   commit folded histories, 48-entry checkpoint store
hf_ras             32-entry committed return stack with a speculative overlay
hf_ftq             48-entry FTQ with enqueue, fetch, prefetch, commit and train
                   pointers, the commit view and the prefetch offer;
                   instantiates hf_ftq_train
hf_ftq_train       Training view of the FTQ: the prediction metadata and the
                   predecoded transfers in macros, the straddle transfers in
                   flops, and the registered entry presented for training
hf_fetch           Fetch pipeline IF0 to IF2; instantiates IF0 selection and
                   IF1 (hf_fetch_issue), hf_fetch_track, hf_itlb, hf_icache
                   and hf_prefetch
hf_fetch_track     The fetch buffer (hf_fetch_buffer), the way predictor
                   (hf_fetch_waypred), IF2 (hf_fetch_if2) and the output
                   queue (hf_fetch_outq)
hf_prefetch        Fetch-directed prefetch probes of blocks ahead of fetch
hf_itlb            48-entry fully associative ITLB, Sv39 and Sv48
hf_icache          64 KiB, 4-way VIPT instruction cache with pseudo-LRU
                   replacement and an AXI4 read master; eight miss buffers in
                   hf_icache_mshr
hf_pdec            Predecode (IF3): parcel boundaries, straddle stitching, early
                   redirect, branch write-back to the FTQ
hf_uopc            Instruction buffer, eight decoders, micro-op cache and the
                   micro-op queue
hf_ctl             APB registers, event counters, fence sequencing
hf_ram_sp,         RAM wrappers: single-port and one-read-one-write
hf_ram_1r1w
=================  ==============================================================

Timing budget
-------------

The clock is 2,500 ps. Synthesis holds 250 ps of it as setup uncertainty,
50 ps for skew and jitter and 200 ps for the wire delay that synthesis does
not see, so 2,250 ps remain for clock-to-output, logic and setup. The rules
below divide that time between units. A unit here is a module with its own
file, so ``hf_fetch_outq`` and ``hf_pdec`` are two units.

=============================  =================================================
Signal                         Budget at the slow corner (WC)
=============================  =================================================
Output of a unit               A flop, or a shallow function of flops of the
                               same unit, settled 625 ps after the clock edge
Input of a unit                Arrives at 625 ps; 1,625 ps remain to the
                               capturing flop or macro pin
Unit input to unit output      None
Backend port of ``hf_ifu``     Arrives at 1,000 ps (late input, see below)
Output port of ``hf_ifu``      A flop, settled by 1,250 ps
Macro read data                Used in the cycle after the address; the macro's
                               clock-to-output counts against the reading stage
=============================  =================================================

No combinational path passes through more than two units, the unit that
drives a shallow output and the unit that captures it. A path that needs
a third unit is cut by a register, and the stage count of every cycle
target below must still hold.

The physical tag compare of IF2 is the one exception. ``hf_itlb`` drives
``lk_ppn`` from its answer register, ``hf_fetch`` connects it to
``cmp_tag`` of ``hf_icache`` with no logic, and the cache compares it with
the tags that its arrays return in IF2, and with the lines of its miss
buffers (``hf_icache_mshr``). The compare outputs (``cmp_hit``,
``cmp_way``, ``cmp_way_read``, ``cmp_data``, ``cmp_reread``, ``cmp_wait``,
``cmp_id``) are used by ``hf_fetch`` in the same cycle: captured by the IF2
outcome, and through the reread, which ``hf_fetch_track`` forms from
``cmp_reread``, ``cmp_valid`` and ``cmp_reread_ok``, as the enables of the
IF1 registers and of the ITLB answer registers and as the enable of the
probe's read. The compare needs the translation, known at the end of IF1, and
the tags, returned in IF2, and IF2 acts on the result at once. A register
after the compare would add a cycle to the icache-hit redirect path, whose
eight cycles the straddle case uses in full. Unit runs of ``hf_icache``
therefore time ``cmp_tag`` as the output of a register (see the synthesis
document, Constraints), and the compare outputs must still settle by
625 ps. The reread paths behind them end at register enables and array
enables inside ``hf_fetch`` and are timed from register to register by
``make synth-hf_fetch``, which contains both units.

``rd_protect`` of ``hf_icache`` is the second exception. It is high while
IF1 reads the first block of a backend redirect or the block after it, and
it holds a refill completion in that cycle, so it reaches ``rd_ready``,
``fl_valid``, ``fl_install``, ``fl_error``, ``cmp_reread``, ``cmp_wait`` and
``cmp_id`` in the cycle it is high. A register in the cache would need the
IF1 load enable, which depends on ``rd_ready``. ``hf_fetch`` therefore
drives the input straight from a register, and unit runs of ``hf_icache``
time it as a register output, as ``cmp_tag``. No other input of
``hf_icache`` or ``hf_itlb`` reaches an output of its unit.

The hold of blocks behind a waiting head of the delivery stage is the
second exception (Fetch units, sections Fetch pipeline and Micro-op cache).
Its flag is formed from flops of ``hf_uopc_deliver`` (the wait flag) and of
``hf_fetch`` (the IF2 block, or the IF1 block right after the head), and
``hf_fetch_issue`` uses it in the same cycle for the IF1 and IF2 register
enables, for IF0's issue (``fq_ready`` and the micro-op cache lookup), for
the micro-op cache read port, whose set, ways and enable it selects between
the IF1 block and the IF2 copies, and for the icache read enable of the IF1
block, which a held block raises only in the cycle the flag is low. The
wait flag leaves ``hf_uopc_deliver`` two gates after its registers, and unit
runs of ``hf_fetch`` time it with the input delay of such an output (see the
synthesis document, Constraints) rather than the 625 ps of the budget.

The wait of fetch for the final prediction while the loop buffer of E
supplies is another exception (Build E document, Loop buffer, Supply).
``uc_supply`` leaves the supply register of ``hf_lbuf`` and ``fq_final`` a
register of ``hf_ftq``, and ``hf_fetch_issue`` uses both in the same cycle
for ``fq_ready``, two gates on. Unit runs of ``hf_fetch`` time them as register
outputs, with the figure of ``cmp_tag``.

A late input is used in its arrival cycle only to clear valid bits, to
enable the registers that capture the input's own fields and to address an
array, whose macro latches the address like a register. It passes at most
one gate before that flop or macro pin. It never selects, aligns or
compares data in its arrival cycle. The backend redirect is therefore seen
by fetch, predecode, decode, the delivery stage and the micro-op queue only
as a clear of every valid bit, and by the prediction side only through its
register in the next cycle.

``hf_ctl`` counts events that leave a flop of the unit that raises them, so
an event is counted one cycle after the cycle it describes. No event is
formed in one unit and counted in another in the same cycle.

Unit runs of ``make synth`` apply this budget at the unit's ports: 625 ps
of input delay on every input, 1,000 ps on the ports that come from the
backend, and 1,625 ps of output delay on every output, so that an output
must settle by 625 ps. A unit that meets these figures alone meets them in
``hf_ifu``, up to wire delay.

Prediction pipeline
-------------------

========  ====================================================================
Stage     Work
========  ====================================================================
F0        Micro-BTB lookup and next-address select in one cycle; FTQ
          allocation; array addresses for the BTB and the tagged and bimodal
          tables from the history as it stands; the micro-BTB's history bits
          registered in hf_ghist
F1        Array reads; the same-row bypass of the training write; the
          history shifted by the bits registered at F0; TAGE tag compares,
          provider and alternate, corrector threshold compares; loop
          predictor tag compares
F2        BTB tag compares, final block prediction, RAS,
          FTQ write of the prediction and its metadata, override decision
========  ====================================================================

A micro-BTB hit sustains one block per cycle. When F2 disagrees with F0 on the
end, direction, target, history bits or return-stack operation, the override
is registered and
broadcast in the next cycle as a redirect that keeps the F2 block. The blocks
allocated in the two cycles after it are discarded and the new block is
allocated in the broadcast cycle, so a taken branch known only to the main BTB
costs two bubbles. The micro-BTB is written at F2 on an override or when the
kinds of branch in the block change, so that F0 shifts the same history bits
as F2 whenever the two agree.

The history unit shifts once a cycle by at most two bits, taking exactly one
of: the corrected bits in the cycle after a backend or predecode redirect,
the override bits in an override broadcast, or the bits of the block issued
in the cycle before, which it registered with the evict bits tapped at that
block's head. A block issued in the cycle before a recovery or override is
younger than the block they keep, so its bits are dropped. The folds read by
a block issued in cycle ``t + 1`` are this shift of the registered folds, so
they include the bits of the block issued in ``t``, and the micro-BTB's bits
reach only registers of ``hf_ghist``.

A micro-BTB entry whose return flag is set ends in a ``RET``, and F0 takes
the next start from a speculative stack top instead of the entry's target.
The return-stack top register is the one F2 uses in the same cycle, so it
lacks the pushes and pops of the blocks in F1 and F2. F0 therefore keeps the
stack operations of the blocks it issued in the two cycles before, as push
and pop flags and, for a push, the return address, which it forms from the
block start and the entry's end parcel as F2 does. F1 and F2 advance every
cycle, so these two stages are exactly the blocks in F1 and F2. A cycle
without an issue shifts in an empty stage, an override broadcast treats both
stages as empty because it discards their blocks, and a backend or predecode
redirect clears them. The top is chosen from registers:

==================  ==================  ===================================
Block issued in     Block issued two    Next start of a micro-BTB return
the cycle before    cycles before
==================  ==================  ===================================
push                any                 its return address
none                push                its return address
pop                 push                stack top register, if live
none                none                stack top register, if live
pop                 pop or none         entry's target
none                pop                 entry's target
==================  ==================  ===================================

The last two rows need the entry below the top, which F0 does not hold. The
stack top register is also not used in the two cycles after a backend or
predecode redirect, while it is repaired and searched again, but the stage
addresses are, because they come from blocks issued after the redirect.
Where neither is usable, or the stack holds no live entry, the entry's own
target is used, which F2 wrote with the return address it predicted last
time. The icache way stored with the entry belongs to that target, so a
return that takes a stage or the stack top sends no way and fetch takes the
way from its set way table. The choice is a select of registers controlled by registers, and the
loop gains one 2:1 select behind the micro-BTB read. A micro-BTB return
thus runs at one block per cycle when its function is called from several
places and when it follows its call closely. Two returns within two blocks
of each other with no call between them still take the entry's target.

A block that the micro-BTB marks as free of conditional branches reads no
bimodal or tagged table.

Addresses are 48 bits wide. A next start formed by an adder (next window,
fall-through, direct target) has overflowed 48 bits when bit 47 of its base
differs from its own bit 47 and its bits 47:46 differ, which needs no carry
out of the adder. F0 forms this flag from the micro-BTB target or the next
window and registers it with the address, so the start check of the next
block reads a flop and adds nothing to the one-cycle loop. F2 forms the same
flag for its target and overrides when it differs from F0's. The redirect
unit forms it for an early-redirect target from the start address of the
named block, and for a backend target from bits 63 and 47. The FTQ keeps one
flag per block, and each decoder reads it by the micro-op's FTQ index to
place address bits 63:48 in the immediate of a fetch-fault micro-op.

Block formation
---------------

A BTB entry belongs to a block start, parcel included, and holds the block's
first two control transfers. Once the block has been seen to exit at a
transfer after its second, the entry is marked cut, and a block that does
not take either slot ends after slot 1 instead of at parcel 15. The next block starts at the
fall-through inside the same window and has its own BTB entry, micro-BTB
entry and micro-op cache line. A window with seven conditional branches is
therefore predicted as four blocks of at most two branches each, and each
block still shifts at most two history bits and uses the two slots of a TAGE
row.

======================  ==========================================================
Block (br_interp)       BTB entry
======================  ==========================================================
0x800000a0, parcel 0    branches at parcels 4 and 6, cut; fall-through 0x800000b0
0x800000b0, parcel 8    branches at parcels 8 and 10, cut; fall-through 0x800000b8
0x800000b8, parcel 12   branches at parcels 12 and 14; fall-through 0x800000c0
======================  ==========================================================

The set index XORs the start parcel into set bits 9:6, so the blocks of one
window fall into different sets. The predictor tables index with the start
parcel XORed into address bits 16:13 for the same reason, and the micro-op
cache folds the start parcel pair into the low bits of its set. The micro-BTB
stores a not-taken block's fall-through as its target, so F0 follows a cut
with no adder in its one-cycle loop, and F2 compares the target of not-taken
blocks too, so a micro-BTB alias with a stale fall-through is overridden.

Predecode does not cut blocks. A block predicted from a missing or uncut
entry runs to parcel 15, which is correct, and a taken branch past the
second transfer is repaired by the backend. Training then marks the entry
cut, and the block after the cut learns the later branches from its own
mispredicts. A window whose later branches are never taken is never cut and
stays one block. The cut is learnt only from the block's own end and the
transfers before it, so the entry is the same whether the block came through
predecode or the micro-op cache. A cut that does not end at an instruction
(an alias or changed code) raises an early redirect that runs the block to
parcel 15, and training then drops the cut or, with no transfer left, the
entry.

Redirects
---------

hf_bpu takes redirects from three sources: the backend, the early redirect
and the F2 override, in that order of priority. The early redirect comes
from predecode or, for a micro-op cache line that ends at a jump inside the
predicted block, from the delivery stage (Fetch units, section Micro-op
cache). Early and override redirects
come from flops of the front end and are arbitrated and broadcast in the
cycle they are raised. The broadcast carries the FTQ pointer of the block it
names, whether that block is kept and rewritten, and whether the fetch and
decode stages must drop what they hold of it. Stages compare their blocks'
pointers with the named pointer, using the wrap bit, and drop every younger
block. The FTQ orders its own pointers by their distance from the train
pointer instead, because a full queue holds pointers 48 apart, where the
wrap-bit compare fails (a restart after a fence that held retirement meets
this case).

A backend redirect is used in its arrival cycle only to drop blocks and to
address arrays. Fetch, predecode, decode, the delivery stage and the
micro-op queue hold no block older than the one the backend names, so they
drop everything on the port valid alone, through a second broadcast with no
pointer compare, and fetch takes no block from the FTQ in that cycle. F0
allocates nothing and loads the target into its address register ahead of
any early redirect or override, and the history checkpoint store is read at
the named block. At the end of the cycle hf_bpu_redirect registers the
redirect with the fields it needs from the named FTQ entry (start address
and F2 slots), read through a port of its own that the other redirect
sources do not use. In the next cycle the registered redirect is broadcast
to the FTQ and the prediction pipeline in place of any other source. The
FTQ's full test takes its rewind and the reserve of two entries (section
Fetch target queue), so the first block is allocated in that cycle and the
block after it in the next cycle even when the queue was full. An early
redirect or override of the arrival cycle names a younger block. It still
acts on the prediction side in that cycle and is replaced in the next, and
one raised in the next cycle is dropped. A second backend redirect in the next cycle is registered in turn
and applied one cycle after the first.

A stage whose blocks are all kept goes on in the redirect cycle, unless the
redirect names a block it holds for a later check (the block predecode holds
for the second half of a 32-bit instruction). A backend redirect drops every block from
fetch and decode, and an early redirect names a block older than any
that predecode takes or the delivery stage holds, so the only redirect that
keeps a block there while naming it is an override. Its end, direction and
target are the F2 result written to the FTQ in the cycle before, so the
stage uses the FTQ values. An override of the first block after a redirect
therefore costs no micro-op latency.

Predecode passes every block to the instruction buffer from a record
register, with its final end and direction, which are its own early-redirect
result or the FTQ values it read for its checks. No later redirect rewrites the end of a block that has
left predecode without dropping it: an early redirect carries the end that
predecode already passed, an override names a block whose F2 values
predecode read, and a backend redirect drops everything. The instruction
record register, the instruction buffer, the D1 lanes and the micro-op
queue therefore act on every redirect only by clearing the valid bits of the
blocks it drops. The one exception is a redirect that keeps and names the
head block of D0 (the oldest buffer entry, or the record when the buffer is
empty), which holds issue for that cycle from a pointer compare that gates
the lane valid bits, so the block issues a cycle later, as it did when its
end came from the FTQ. A block loaded into the record or written into the
buffer in a redirect cycle is cleared only when the redirect drops its
pointer.

The history bits of a repaired block are computed from the branch slots that
F2 recorded in its FTQ entry. The return stack and the loop predictor repair
in the cycle after a backend or predecode redirect, from registered fields.
The stack restores its pointer, count and live nodes in that cycle and
searches the top from them in the next, so the overlay search starts at
flops and never at the checkpoint read. No block reaches F2 in the search
cycle, because the arrival cycle of a redirect issues none. The first block
after the redirect does its stack operation at F2 in cycle 3 and finds the
repaired top.

The straddle remap of a mispredict (the block after ``A`` rewritten in
place of ``A``) is decided from the port fields and whether the entry after
``A`` is allocated, with no FTQ read, because a block that holds parcel 15
and falls through is always followed by a block at parcel 0. A commit of the
block that a backend redirect of the same cycle rewrites is held in the FTQ
for one cycle and applied with the registered rewrite, so it sees the
rewritten end, direction and history bits. No other commit can arrive in
the next cycle, because the next block is discarded, and a commit of an older
block is not held, so a flush still loads the commit copy of the history as
it stood before the rewritten block.

Redirect timing and history restore
-----------------------------------

A block is issued in the cycle its table reads are addressed, normally the
cycle it is allocated. At issue it writes one row of the checkpoint store
(a one-read-one-write macro indexed by FTQ entry) and one entry of a head
copy in flops:

==============  ===============================================================
Stored          Content
==============  ===============================================================
Checkpoint row  Every speculative fold (TAGE and ITTAGE) and the path history
                before the block's bits, and two evict bits per table (the
                buffer bits at ``head - L`` and ``head - L + 1``)
Head copy       The head pointer before the block's bits
==============  ===============================================================

The buffer holds 1,024 bits, more than the longest history plus two bits
for every block in flight, so the stored evict bits stay equal to the
buffer while the block is live.

==========  ===================================================================
Cycle       Work after a backend or predecode redirect naming block B
==========  ===================================================================
0           Checkpoint read addressed at B, head register loaded from the
            head copy, B's corrected bits registered; no allocation and no
            table read. A predecode redirect is arbitrated and rewrites B in
            the FTQ. A backend redirect drops fetch and decode, reads B's FTQ
            entry and is registered
1           A backend redirect rewrites B in the FTQ from its register.
            Return-stack repair of the pointer, count and live nodes; loop
            repair. Hash folds = checkpoint folds with B's corrected bits
            shifted in using the stored evict bits; first block N allocated
            and issued; N's bits and evict bits registered; N's row and head
            written
2           Return-stack top searched. N's bits shifted in; block N+1
            allocated and issued from these folds
3           N at F2 finds the repaired top
==========  ===================================================================

A flush registers the commit copy's evict bits in cycle 0, which are the ones
B's corrected bits remove, and in cycle 1 takes the commit copy and these
bits in place of the macro row. A clear takes a cleared state in cycle 1 and
clears the commit copy then, so a commit in cycle 1 lands on the cleared
copy. The redirect thus reaches no history register but those of its own
fields, and what cycle 0 stores is replaced in cycle 1. A commit in the
arrival cycle of a flush can only be that of the flushed block with the
flush's bits, which the commit copy then already holds, so cycle 1 shifts
nothing in.

An F2 override restores in its broadcast cycle in the same way. hf_ghist
registers the override decision and the F2 block's history bits at the end
of F2, as the FTQ registers the F2 result, so its folds in the broadcast
cycle leave its own flops and the checkpoint macro. The F2 block's row is
read while it is at F2, and its head is read from the head copy with it.
The choice of base and shift for the folds is registered a cycle ahead, one
copy per table. An override that a redirect of its broadcast cycle or of the
cycle before beats is still stored in hf_ghist, but the restore of the next
cycle takes its base from the checkpoint row, the head copy or the commit
copy and never from those registers, and the buffer bits it wrote lie at or
above the restored head. No recovery input and no macro output reaches a 1,024-to-1
tap multiplexer, which sees only registered heads plus a two-bit count.

A training update is offered in every cycle in which a committed block
waits for training and no sweep runs, and the BTB, the TAGE tables and
ITTAGE each accept it in that cycle. No training write needs a cycle free of
prediction reads (Global history and TAGE, below), so no prediction read is
ever held and every block issues its reads in its allocation cycle.

Predecode accepts a block at IF3 only after F2 or a redirect has written its
FTQ entry, so the early-redirect rules are always applied to the final
prediction. After a redirect the first block's F2 is in cycle 3 and its IF3
in cycle 4, so this costs nothing. hf_bpu also
takes an early redirect only when the named block is final and otherwise
keeps it in a one-entry register, which a backend redirect or override that
discards the block empties.

Straddling exits
----------------

A control transfer is predicted by the window that holds its last parcel. A
32-bit transfer starting at parcel 15 of window W is a slot of window W+1
at parcel 0, stored in the BTB as a compressed slot at parcel 0. The block
holding parcel 15 of W runs to its end not taken, and its sequential
successor B at W+1 parcel 0 predicts the slot like any other and, when it is
taken, ends at parcel 0. B shifts the history bit, updates the return stack
and trains the tables. The instruction still belongs to the earlier block,
which delivers its micro-op stitched with B's parcel 0 and predicted taken
when B ends at parcel 0 taken. B then delivers no micro-op and is committed
after the block before it.

On the icache path predecode holds the earlier block until B arrives, as for
any straddle. In the stitch cycle it decodes the stitched word as B's
instruction ending at parcel 0, so B's early-redirect checks and its first
write-back slot see the transfer, and it passes the instruction buffer a
flag with the earlier block that marks the parcel-15 instruction taken when
B's final prediction, or B's own early redirect, ends at parcel 0 taken. B
starts one parcel in and, when it ends at parcel 0, gives the instruction
buffer an empty record, which leaves it without issuing a lane.

A micro-op cache line that ends with a first half holds the straddling
instruction's micro-op, whose kind, compressed flag and immediate give the
kind, length and direct target, so the line needs no other field. The
delivery stage adds the target when it takes the line. A block that keeps
that micro-op (its final end is parcel 15) waits in the delivery stage until
the next FTQ entry is allocated and final, read from a second FTQ port or
forwarded from F2. It then checks B's parcel-0 prediction as predecode
would. A taken end at parcel 0 needs a control transfer with the predicted
target, and a jump needs B to end there. A failed check sends the block
through the icache, where predecode stitches it and redirects B. Otherwise
the micro-op is delivered with ``pred_taken`` from B, and the kind and target
are kept for B with B's FTQ pointer. When B reaches predecode from the
icache, predecode starts it one parcel in and uses them in place of the
stitched word. The record is matched by pointer, besides ``fp_skip``,
because ``hf_fetch`` takes the direction of the delivered block from F0,
which an override can change. When B is delivered from
the micro-op cache (its line starts one parcel in), the delivery stage
writes the transfer as B's first slot and does not check a taken end at
parcel 0 again. The delivery stage also writes the transfer alone into B's
FTQ entry in the cycle after it delivers the earlier block, through a port
of its own, because a mispredict of the instruction can rewrite B before
predecode sees it. Predecode's or the delivery stage's later write-back of
B replaces it.

A mispredict of the instruction names the earlier block at parcel 15.
hf_bpu applies it to B at parcel 0 when the FTQ entry after the named one is
allocated and starts at parcel 0, so that B is rewritten and trains the
outcome. The history bits, return address and path bit are those of B's
parcel 0, and the history restore starts from B's checkpoint. Otherwise the
named block is rewritten to end at parcel 15 as before.

When B faults, the stitched instruction becomes a second-half fault
(``tval_next``). When B starts at an invalid address (the FTQ's ``va_bad``
bit, read with B's final prediction), predecode accepts B without passing
it to decode, so the only fault micro-op is the instruction's.

Global history and TAGE
-----------------------

Each tagged table keeps three folded histories in hf_ghist: the index fold of
9 bits and tag folds of n and n-1 bits, kept in circular shift registers that
evict the bit leaving the history window and insert the new bit, as described
in FPGA Development Diary, "Reading the BOOM microarchitecture documentation
(13)", section "TAGE global history and circular shift registers". Every block
checkpoints the head pointer, path history and all folds, and a redirect
restores any checkpoint. A commit copy of the folds advances with committed
blocks and is the source for flushes.

The BTB is trained from predecode: predecode writes the first two control
transfers of each block into its FTQ entry, and training writes the entry of
the block's start address from those inside the block and the old slots
after its end. An entry that would not change is not rewritten, which
saves the write.

Every array that training writes (the BTB ways and the tagged, bimodal,
corrector and ITTAGE tables) has a read port and a separate write port
(``hf_ram_1r1w``), so prediction reads and training writes never compete
for an array. This is how ``hf_tage`` keeps prediction reads and commit
updates from colliding. The banks of the arrays are their 128-row macro
groups, of which a read enables one. Each unit accepts at most one update a cycle and has one
write register. An update accepted in cycle ``t`` is computed in ``t``,
loaded into the write register and written to the array in ``t + 1``. A
prediction read in ``t`` therefore finds the old row and every read from
``t + 1`` on the new one. A read in the write cycle of its own row would
return an undefined word, so the F0 read address is compared with the write
register, and on a match the registered row replaces the array data in F1.
The BTB compares set and way. The bimodal table keeps four banks by row
bits 1:0, so that the sweep initializes its 4,096 rows in 1,024 cycles, and
compares the whole 12-bit row. The single compare at F0 takes the place of
the search of a write queue.

A macro write pin driven straight from a flop misses the macros' 50 ps hold
time at BC, and a register alone does not help (Fetch target queue, below).
Every write pin of these arrays is therefore driven from the write register
through the multiplexer that selects the sweep, one gate, as the corrector's
pins were in run 6 of the whole design, which met hold at BC (Synthesis,
section Results). The BTB sweep writes a zero entry into every way of its set for
the same reason, besides clearing the valid bits. In F1 a tagged table
selects among four 128-row macro groups where it selected between two
banks, one multiplexer level more ahead of the tag compare.

The sweep writes through the same port. No update is accepted while it
runs, and a write still in the register when it starts is dropped, because
the sweep rewrites every row.

Updates are computed from the values read at prediction and carried in the
FTQ metadata, so training needs no read. A row written since that read is
taken instead from the table's last eight writes, which are kept in flops,
because in a tight loop several blocks of one row train before any of them
is read again. The corrector tables keep their own last eight writes for the
same reason.

Usefulness decay clears one bit plane of every table in one cycle through
per-row stale flags. The flags are set in the cycle after the decay, and a
read in that cycle takes the pending plane with them, so every read after
the decay sees it. A row's flags clear when the row is written. A decay
triggered by the update in the write register's load cycle clears its plane
in the loaded row, because the decay follows that update's own writes. A
row written in the cycle of a later decay is flagged by that decay at the
end of the next cycle, like every other row. For an update ``U`` of row
``r`` accepted in cycle ``t``:

=========  ===============================================================
Cycle      Tagged table
=========  ===============================================================
``t``      ``U``'s row is formed and loaded into the write register, with
           the plane of a decay triggered in ``t`` cleared. A read of ``r``
           returns the old row: the array row masked by the flags, or the
           write register's row unmasked when the update of ``t - 1``
           wrote ``r``
``t + 1``  The row is written and ``r``'s flags clear, unless the
           pending plane of a decay of ``t`` sets every flag, which the
           row already carries. A read of ``r`` takes the registered row
           unmasked in F1. A decay triggered in ``t + 1`` is not seen by
           this read
``t + 2``  A read of ``r`` takes the array row, masked by the flags and by
           the pending plane of a decay of ``t + 1``, which sets every flag
           at the end of ``t + 2``
=========  ===============================================================

Two updates of one row in consecutive cycles are written in order, in
``t + 1`` and ``t + 2``, and the second is formed from the first's row
through the last eight writes.

The TAGE provider and alternate are selected in F1 from the rows as read and
held for F2, so the TAGE directions leave flops at F2. ITTAGE does the same,
and hf_bpu_pred puts the BTB target in place of a missing provider at F2 and
compares it with the provider's target for the metadata. The loop predictor
forms its result for each of the 16 parcel offsets of the window from its
registers, and the final direction of a slot is the entry of its BTB slot
offset, which arrives late in F2.

The loop predictor compares its 32 tags with the block start in F1 and
registers the results for F2. Only an allocation changes a tag, in at most
one entry a cycle, so the entry allocated at the end of the F1 cycle alone
is compared in F2, with a copy of its new tag. The valid bits, counts and
confidence are read in F2 as they stand, and the lookup gives the result of
a compare made in F2. Whether the speculative count equals the trip count is
kept in a register of its own, loaded with the counts. It is formed for each
outcome of the F2 step, so the late direction selects it as it selects the
count.

hf_bpu_pred forms the target of each BTB slot (return stack, ITTAGE or BTB
target), the return address after it and the override compare against it
ahead of the direction, which then selects one of them or the fall-through.

Fetch target queue
------------------

The FTQ keeps the fields that fetch, predecode, decode, the delivery stage
and redirects read by pointer in flops, one array per field. The prediction
metadata and the predecoded transfers of every entry are read only by
training, so they sit in two one-read-one-write macros of ``hf_ftq_train``,
written in the port cycle. The straddle transfers of the delivery stage
(2,448 bits) are kept in flops, because a macro here would be written
straight from a flop of the delivery stage, whose clock-to-output at the
fast corner is shorter than the macro's hold time of 50 ps. A register in
front of the macro would not help, since its own clock-to-output is the
same.

A predecode or delivery-stage write-back, or an icache hit-way write, that
arrives after its block has been committed is dropped in ``hf_ifu`` before
the FTQ's ports, and so is one in the cycle of that commit. Only a block that
holds no micro-op after a straddling transfer can be committed before its
own write-back, because it is fetched after the micro-op of the transfer
has been delivered from the micro-op cache or the loop buffer, and the
backend commits it right after that micro-op's block. Its one transfer is
already in its entry from the straddle write, which training then reads. A
late write would otherwise mark the training view of a committed entry
stale, or land in the entry of a later block once the entry is freed.

Training and commit see the queue through registered views, loaded at the
end of each cycle with the entry at the next train or commit pointer. The
commit view takes the allocation, redirect and F2 writes of the cycle to its
entry, so the commit outputs leave flops, except that a redirect rewrite of
the committing block in the commit cycle is selected at the output. The
training view is loaded with the metadata. A write to its row in the load
cycle or later, in the flops or in a macro, marks it stale and the row is
read again, which also keeps the undefined read of a row written in the same
cycle from being used. Training is offered only from a loaded view, so a
write that lands on an entry waiting for training delays that training by
two cycles and changes nothing else.

The full test keeps two entries in reserve for the first two blocks, N and
N+1, after a backend redirect. At the broadcast of a registered backend
redirect the FTQ registers the pointer it rewinds to, which N takes, and
sets a reserve flag. In the broadcast cycle the test compares the enqueue
pointer after the rewind with 48 blocks. In later cycles it compares the
enqueue register with 48 blocks when the flag is set and the register equals
the pointer of N or of N+1, and otherwise it reads a flag registered with the
pointers, which is set when the next enqueue pointer lies 46 or more entries
past the next train pointer. The reserve flag is cleared when the train
pointer passes N, at a predictor flush and at reset. Because the pointer and
not the cycle admits the reserve, a block that replaces N+1 after an
override or early redirect of N takes it as well. Those rewinds are left out
of the full test in their own cycle, so with a full queue that block is
allocated in the cycle after the broadcast.

A redirect that keeps the youngest block frees no entry, and the first
micro-op after a redirect needs N+1 when N ends with the first half of a
32-bit instruction, so the reserve holds two entries. Ordinary allocation
stops at 46 blocks, so the reserve refills as training frees entries. A
redirect finds it in use when it names N or N+1 of an earlier backend
redirect before the oldest blocks have trained and freed two entries, as
behind a load miss at the head of the backend. Its first or second block
then waits for training, and that redirect misses every latency figure.

A second backend redirect replaces the registered pointer with its own, and
one in the cycle after the first is broadcast a cycle later. A flush
redirect that starts a predictor flush allocates nothing before the sweep,
and the queue holds no block when the sweep ends.

The prefetch offer is formed from the registered fetch, prefetch and
enqueue pointers and from the takes of the cycle (Fetch units, section
Prefetch).

Fetch pipeline
--------------

========  ====================================================================
Stage     Work
========  ====================================================================
IF0       FTQ head (with a bypass from allocation), micro-op cache partial
          tags; on a miss ITLB lookup, icache tag and data addresses, one data
          way when a way is predicted
IF1       Array reads (micro-op cache data, or ITLB and icache)
IF2       Micro-op cache full tag check; physical tag compare,
          way-mispredict replay, miss handling, faults
IF3       Predecode, straddle stitching, early redirect, FTQ write-back;
          the block is loaded into the record register of predecode with
          its final end and direction
D0        Alignment of up to eight instructions of at most two blocks to
          decoder lanes, final-end gating and exit marks, from
          instruction-buffer registers and the predecode record register
          only
D1        Decode of the eight lanes, micro-op cache fill collection,
          micro-op queue write
U         Micro-op cache delivery stage: final-end gating and checks of a hit
Q         Micro-op queue to rename
========  ====================================================================

A block's micro-ops enter decode only after F2 has written its FTQ entry, and
those past the final end are dropped there. This keeps a block fetched before
its F2 result from delivering instructions past a branch that F2 predicts
taken.

Each block reads one data way when a way is predicted. The way comes from the
micro-BTB entry of the preceding block, from the BTB way returned at F2 for
the first block after an override, from the previous block for a sequential
block in the same line, from a next-line way table for a sequential block in
a new line, and otherwise from a table holding the last hit way of each set.
The first block after a redirect that has no way from the FTQ reads all four
ways, and so does its sequential successor until the first block's way is
found, because that table is often stale at a redirect. A wrong way costs one
cycle: IF2 reads the hit way in its compare cycle and delivers the block in
the next. The rules are given in the fetch units section
(``doc/fetch_units.rst``).

A micro-op cache hit leaves the ITLB, the icache, predecode and the
decoders idle. It waits in the delivery stage U for the block's final end,
for the decoders to empty of older blocks and for room in the queue, and is
written into the queue in U, one cycle after IF2, so that rename sees it five
cycles after a backend redirect rather than in the fourth cycle of the plan's
count: the first block's F2 result is only ready in cycle 4. The rules are
in the fetch units section.

Redirect to rename
~~~~~~~~~~~~~~~~~~

The tables below follow the first block N of a backend redirect, and the
block N+1 after it, through fetch. Cycle 0 is the cycle the port valid is
asserted, and a count ends in the cycle the micro-op is shown to rename. N is
allocated in cycle 1 and N+1 in cycle 2, from the reserve of the FTQ when the
queue is full, so neither waits for a commit or a training. IF0 takes each
block from the FTQ in its allocation cycle, through the bypass from
allocation.

======  ==================================================  ====================
Cycle   Block N, icache hit                                 Block N+1
======  ==================================================  ====================
0       Port valid clears every valid bit of fetch,
        predecode, decode, the delivery stage and the
        micro-op queue. No block is taken from the FTQ.
        F0 loads the target and the redirect is registered
1       Registered redirect broadcast and FTQ rewind. F0
        allocates N and IF0 takes it: micro-op cache
        partial tags (miss), ITLB and icache addresses,
        all four data ways
2       IF1: ITLB lookup, icache tag and data reads. F1     F0 allocates N+1,
        of N                                                which enters IF0
3       IF2: tag compare, window into the output queue.     IF1
        F2 of N writes its FTQ entry, so N is final
4       IF3: predecode of N, record register loaded         IF2; F2 of N+1
5       D0: final-end gating and alignment from the record  IF3: predecode of
        register                                            N+1
6       D1: decode, micro-op queue write
7       First micro-op of N at rename
======  ==================================================  ====================

A first block that ends with the first half of a 32-bit instruction at
parcel 15 waits at IF3 for N+1, so it is loaded into the record register
with N+1 in cycle 5 and its first micro-op reaches rename in cycle 8. A
redirect to that instruction itself is such a case, and it sets the 8-cycle
figure of ``make test-top`` (``lat_ic_straddle``). Because N+1 takes the
reserve, the same count holds when the FTQ is full at the redirect and the
backend commits late or not at all, as long as the reserve is free
(``lat_ic_full``).

An install takes the icache arrays for a cycle and holds the IF1 read in that
cycle. A refill that completed in cycle 2 or 3 would therefore delay N or N+1
and add a cycle to the count. The fetch pipeline marks the IF1 reads of N and
N+1, and the icache keeps a completion waiting while such a read is made, for
at most two cycles, so the counts above hold with refills in flight
(``lat_ic_refill``). Because the wait is limited, a completion can still take
the read of N or N+1 when a second backend redirect follows within three
cycles, or when IF1 holds N for another reason, and the count then grows by
a cycle.

======  ====================================================================
Cycle   Micro-op cache hit
======  ====================================================================
0       As for an icache hit
1       IF0 takes N: the partial tags hit, and the way and the linked way
        are registered. The ITLB and the icache stay idle
2       IF1: micro-op cache data read
3       IF2: full tag check, hand-over to the delivery stage. F2 of N
        writes its FTQ entry and is registered in the delivery stage
4       U: checks from the stage's registers, micro-op queue write
5       First micro-op of N at rename
======  ====================================================================

The delivery stage cannot write the queue before cycle 4, because N's final
end is written at F2 in cycle 3. A block that keeps the first half of a
32-bit instruction at parcel 15 also needs the next block's prediction, which
F2 writes in cycle 4, so the stage takes it from F2 in that cycle.
``make test-top`` measures this path in ``lat_uc_straddle`` and
``lat_uc_hit``.

Every fetched block is held in a four-entry fetch buffer until it is
delivered, so a block that misses, waits for a walk or reads the wrong way is
replayed from the buffer without going back to the FTQ. Younger blocks behind
a waiting block still probe the cache, so their misses start refills early.
A block woken by a refill takes its data from the miss buffer, which is kept
until the block leaves fetch.

Blocks between the fetch and enqueue pointers of the FTQ are translated and
probed in the icache tags in cycles when fetch does not read them, and a
probe that misses starts a refill that installs without a waiting block.

Fences and flushes
------------------

hf_ctl holds and empties the fetch and decode pipelines when it accepts a
fence, invalidates in the next cycle and completes one cycle later. Fetch stays
held until the backend's next redirect. A predictor flush waits for the next
flush redirect, lets the named block commit, then sweeps the predictor arrays
for 1,024 cycles and restarts fetch at the saved target.

hf_bpu_sweep sees a flush request in the cycle it is made, so that a flush
redirect of the same cycle takes it. hf_ctl decodes a CMD[0] write in the
setup phase into a register that is high in the access phase, and the
``context_switch`` port reaches hf_bpu_sweep directly, gated only by
CTRL[3], as a late input that enables the state register. The registered
request of hf_ctl, a cycle later, serves STATUS and the loop buffer. A
request made while a flush is under way joins it, except in the last cycle
of its sweep, when it waits for the next flush redirect.
