Build E
=======

Build E is the front end of the efficiency core: four-wide, with 16-byte
fetch windows, a 32 KiB icache, four tagged tables, no ITTAGE and a 48
micro-op loop buffer in place of the micro-op cache. It is built from the
same RTL as build P, from the file list ``rtl/hf_ifu_e.f``, and is tested
by the unit targets ending in ``-e`` and by ``make test-top-e``. This
document gives the sizes, the index rules and the loop buffer. Its first
version was read by a reviewer with no part in it (design review cases T14
to T17, all applied below).

Build selection
---------------

``rtl/include/hf_defs.vh`` selects every size from one macro,
``HF_BUILD_E``, which ``rtl/hf_ifu_e.f`` defines and ``rtl/hf_ifu_p.f`` does
not. The E file list leaves out ITTAGE, ``hf_uopc_cache`` and
``hf_uopc_fill`` and adds the loop buffer. The definitions also hold the
history lengths and tag widths of both builds (``HF_TAGE_HIST_LIST``,
``HF_TAGE_TAG_LIST``), the CONFIG bit 24 and SIZES values and the loop
buffer sizes (``HF_LB_*``). No unit exists in two copies. Units whose
structure differs between the builds (no ITTAGE, loop buffer in place of the
micro-op cache) are selected by a generate block on a size macro, not by a
second file.

=======================  ==============================  ===================================
Size                     P                               E
=======================  ==============================  ===================================
Rename width, decoders   8                               4
Window                   32 bytes, 16 parcels            16 bytes, 8 parcels
Icache                   64 KiB, 4 ways, 256 sets        32 KiB, 4 ways, 128 sets
Tagged tables            8 x 1,024 entries               4 x 512 entries (256 rows of 2
                                                         slots)
Histories (branches)     4, 8, 17, 35, 72, 150, 310,     4, 13, 40, 128
                         640
Tags (bits)              8, 9, 9, 10, 11, 11, 12, 13     8, 9, 10, 11
Index fold               9 bits                          8 bits
Global history buffer    1,024 bits                      256 bits (128 plus two bits for
                                                         each of 48 blocks in flight, rounded
                                                         up to a power of two)
ITTAGE                   5 tables                        none; indirect jumps take the BTB
                                                         target, returns the return stack
Micro-op store           micro-op cache, 1,536           loop buffer, 48 micro-ops
=======================  ==============================  ===================================

All other sizes (micro-BTB, BTB entries and ways, two slots a block, bimodal,
corrector, loop predictor, return stack, FTQ, ITLB, miss buffers, AXI4
master) are those of P. The index rules of E follow those of P with the
narrower window and folds:

=================  ===============================================================
Index              E
=================  ===============================================================
Block address      ``a`` = start with ``a[15:13] = start[15:13] ^ start[3:1]``,
                   ``b = a[47:4]``
BTB set            ``start[13:4] ^ {start[3:1], 7'b0}``
BTB tag            ``start[25:14] ^ start[37:26]``, with start parcel ``start[3:1]``
Bimodal row        ``b[11:0]``
Row of ``Ti``      ``b[7:0] ^ b[15:8] ^ fold(Li, 8) ^ p8(i)``, where
                   ``p8 = p[7:0] ^ p[15:8]`` of the path history with bits at and
                   above ``min(Li, 16)`` cleared
Tag of ``Ti``      as in P, with E's ``Li`` and ``Wi``
Row of ``S0``      ``b[6:0] ^ b[13:7]``
Row of ``Sj``      ``b[6:0] ^ b[13:7] ^ Fj[6:0] ^ {6'b0, Fj[7]}``, with the 8-bit
                   index folds of ``T1`` to ``T3`` (4, 13 and 40 branches)
Loop tag           ``q[16:1] ^ q[32:17]`` with ``q = {start[47:4], o, 1'b0}`` for
                   the branch at parcel ``o``
=================  ===============================================================

As in P, the BTB and the loop predictor take the start address itself and
only the direction tables and the corrector take ``a``. The BTB tag keeps
the 24 address bits directly above the set index, so no address bit below
bit 38 is left out of both. The path history takes ``addr[1] ^ addr[5]`` of
the last parcel of a taken block, as in P.

A window of E holds at most eight instructions, so a block never needs more than one delivery group of
eight micro-ops and two groups of four at rename.

Fetch, icache and predecode
---------------------------

A block of E is fetched as one 16-byte window, ``VA[47:4]``, and its parcels
are ``VA[3:1]``. The fetch pipeline, the ITLB, the miss buffers, the AXI4
master and prefetch keep the timing and rules of P. The icache of E, with
its port widths and arrays, is described in the Fetch units document
(section hf_icache, Build E). Its sets and the position of a window in its
line come from ``HF_IC_SET_W`` and ``HF_IC_WIN_W`` in the definitions.

A sequential block lies in the line of the block before it unless its window
is the first of a line (``VA[5:4]`` zero in E). Only such a block takes its
way from the next-line way table, and only its delivery writes the table.

Predecode scans eight parcels. A 32-bit instruction that starts at parcel 7
straddles into the next window and is stitched as in P. A not-taken block
whose end falls inside an instruction, or a taken block whose end holds no
control transfer, is redirected early to the next window (``VA[47:4] + 1``)
with end parcel 7. The parcel ranks are formed in two groups of four.

The icache and predecode testbenches build for E with ``HF_BUILD_E``
(``make test-icache-e``, ``make test-pdec-e``). The predecode testbench of E
checks each record at the predecode port against the program, one
instruction for each start up to the block's end, with the word, fault,
cause and predicted-taken flag that the decoders would turn into a micro-op.
``make test-pdec-record`` runs the same check in P. ``make test-fetch-e``
builds the fetch testbench for E.

Decode
------

The decode side of E is ``hf_uopc`` with four decoders. The instruction
buffer holds three blocks of eight parcels and issues up to four
instructions a cycle, from at most two blocks, into the D1 lane registers.
The micro-op queue keeps the 32 entries of P. Its banks are as wide as a
delivered block, so the delivery stage writes a block of up to eight
micro-ops in one cycle, and rename reads four.

=====================  ==============================  ==============================
Part                   P                               E
=====================  ==============================  ==============================
Decoders, D1 lanes     8                               4
Instruction buffer     3 blocks of 16 parcels          3 blocks of 8 parcels
Micro-op queue         32 entries, 16 banks of 2 rows  32 entries, 8 banks of 4 rows
Delivered block        up to 16 micro-ops              up to 8 micro-ops
=====================  ==============================  ==============================

D0 issues a group when the queue count plus the micro-ops in D1 is at most
the queue depth less the lane count (24 in P, 28 in E). In P the delivery
stage writes its block when the queue can hold it, counted at the end of the
cycle before with that cycle's writes and rename reads. E writes the stage's
blocks through a write queue (below). The
queue depth and the width of its position are ``HF_UOPQ_DEPTH`` and
``HF_UOPQ_POS_W``.

``hf_uopc`` selects its micro-op store with a generate block on
``HF_LB_UOPS``, which is 0 in P. Block ``g_cache`` holds ``hf_uopc_fill``
and ``hf_uopc_cache`` of P, and block ``g_loop`` holds ``hf_lbuf`` of E.
The inputs ``uc_lk_taken``, ``uc_lk_target``, ``uc_lk_ptr``,
``uc_lk_issue``, ``uc_lk_issue_lb``, ``uc_lk_convert``,
``uc_lk_convert_target``, ``pred_flush``, ``be_rd_*`` and
``be_commit_*`` exist in both builds and are unused in P, and the output
``uc_supply`` is low in P.

Write queue
~~~~~~~~~~~

In E a loop-buffer block does not wait in the delivery stage for older
blocks to leave the decoders. A block that passes its checks leaves the
stage, and the fetch buffer, in its check cycle. It is written into the
micro-op queue in that cycle when D1, the instruction buffer, predecode and
the fetch output queue are empty, the write queue is empty and the queue
count is at most 24. Otherwise it enters the write queue
(``hf_uopc_write_queue``, three entries, parameter ``DEPTH``). Every block
before the decoders and in the write queue is older than the block in the
stage, because fetch releases blocks in FTQ order. The entry at the tail is
loaded from the stage's outputs in every cycle in which the stage holds a
block and an entry is free, and the stage's pop only steps the count, so
the late pop reaches no entry enable.

The write queue writes whole entries into the micro-op queue behind the
lanes of D1, in the same queue write of up to eight micro-ops. An entry is
ready when no block older than it is left before D1: the head block of D0
is younger than the entry, or, with no block in D0, predecode's hold
register holds no older block. The head is written when it is ready, the
micro-ops of D1 and of the head are at most eight, and the queue count plus
those micro-ops is at most 32. The second entry is written with the head
when it is ready as well and the micro-ops of D1, the head and the second
entry meet the same two limits. The queue write carries D1's valid lanes
first, then the head's micro-ops and then the second entry's, so the
micro-ops enter the queue in FTQ order.

D0 issues no lane of a block that is younger than an entry that stays in
the write queue after the cycle. That entry is the head when nothing is
written, the second entry after a write of the head alone and the third
after a write of two. In a cycle in which the write queue writes, D0's room
test adds the micro-ops of the written entries to those of D1. Redirects
drop entries by pointer, also in their write cycle, and ``fence_hold``
empties the write queue and stops its write. Each block written into the
micro-op queue that no redirect of its cycle drops raises one event bit,
``HF_EVD_UC_HIT`` for a block written at once or for the head and
``HF_EVD_UC_HIT_SECOND`` for the second entry, and its micro-ops are added
to ``uc_delivered``.

A redirect that keeps its named block can name a block that is written in
the redirect's cycle. When it names the head in a write of two entries,
both entries are written, and the micro-op queue clears the second entry's
lanes by their own pointers, as it does for every lane written in a
redirect cycle. The second entry is not counted.

The write decisions and the data of the write are formed from registers.
D1's valid bits are a prefix, so they are the thermometer code of D1's
micro-op count, and the count of every entry is decoded into the same code.
Thermometer codes add without a carry chain. The lane limit is read from
the sum, and the room test compares the queue count with one constant for
each possible sum. Both limits are formed for every slot as the head, with
the slot after it as the second entry, and the head pointer selects the
results. D0's room test and its gate on the oldest unwritten entry are
formed for all three outcomes of the cycle (nothing, the head, or both
entries written), and the write decisions select among them. The second
entry is placed behind the head's micro-ops in every cycle, and both are
shifted behind D1's lanes by D1's count, so the write decisions reach only
the valid bits of the queue write. The write data are taken from the
entries when the write queue holds one and from the stage otherwise, so a
block written at once keeps its own path. The micro-ops supplied are the
head's count, or the sum of both counts, which is also formed from
registers, when the second entry is written and survives its cycle.

The stage keeps its block, with the wait flag raised, while fetch holds a
window in its output queue, because a straddle in that window may need the
block's window from the icache. Predecode's straddle wait then decides
from its registers of the same cycle: a block fails when predecode waits
for a straddle and the output queue is empty, as in P. Since a block leaves
only with the output queue empty, predecode takes no block in that cycle,
so the stage's early redirect and its write-back of the first two transfers,
raised in the cycle after the block leaves, never meet predecode's, and the
straddle record and straddle write keep their timing. No block older than
a write-queue entry is ever in the output queue. The wait flag is also
raised while the block's final prediction is missing. A full write queue
keeps the block in the stage as well, unless its head is written in the
cycle, but it does not raise the flag, which comes from flops. A
loop-buffer block behind the stage's block in IF2 then fails and is issued
again, as behind a head that stays with its flag low in P.

Both write-backs of branch positions share the one port of the FTQ, and
``a_one_position_writer`` asserts that the stage's and predecode's never
meet in a cycle. A block that a redirect drops from the write queue after
its write-back leaves the positions in an FTQ entry that its next
allocation clears.

The write queue also forecasts, in the cycle a loop-buffer block is handed
over to the stage, whether the block can leave in its first stage cycle:
its final prediction is in the FTQ or F2 writes it in that cycle, and the
write queue keeps a free entry even if the stage's current block enters it
(``take_open``). Fetch uses the forecast for the icache block behind it
(Fetch units document, Blocks held behind a waiting head).

======================================  ========================================
Assertion                               Checked
======================================  ========================================
``a_lanes_behind_queue``                No D1 lane is younger than a held entry
``a_nothing_older_at_write``            No block older than a written entry in
                                        the instruction buffer, the predecode
                                        record or its hold register
``a_second_with_head``                  The second entry is written only with
                                        the head and only when it is held
``a_write_whole``                       A write carries every lane of D1 and
                                        every micro-op of each written entry
``a_push_prefix``                       A block enters the write queue with
                                        exactly its first lanes valid, as many
                                        as its micro-op count
``a_no_overflow``, ``a_count_bound``    A block enters only with room
``a_push_in_order``                     Entries in FTQ order, none entered with
                                        a redirect that drops it
``a_push_with_queue_empty``             A block leaves the stage only with the
                                        fetch output queue empty
``a_pass_alone``                        A block written at once has no other
                                        writer
``a_queue_room``                        The micro-op queue never overflows
``a_queue_order``                       Micro-ops enter the queue in FTQ order
``a_known_pop_leaves``                  A stage block with ``pop_known`` leaves
                                        in that cycle unless a redirect or a
                                        fence drops it
``a_next_final_once``                   F2 does not write the block after the
                                        stage's block while the stage holds
                                        that block's final prediction
======================================  ========================================

The checker ``dv/dec/hf_write_queue_checker.sv`` binds itself to every
``hf_uopc`` of E. Three assertions of the decode checkers, which are bound
in both builds, cover the rest of the merged write.

==========================================  ========================================
Assertion                                   Checked
==========================================  ========================================
``a_d1_prefix`` (``hf_uopc_checker``)       D1's valid lanes are a prefix
``a_soft_redirect_spares_queue``            A redirect without ``rd_all`` or
(``hf_uopc_queue_checker``)                 ``rd_flush_self`` (an early redirect or
                                            an override) clears no entry already in
                                            the micro-op queue
``a_soft_redirect_clears_behind_named``     Such a redirect clears lanes written in
(``hf_uopc_queue_checker``)                 its cycle only when a live lane of its
                                            named block is written with them
==========================================  ========================================

``a_one_queue_writer`` of ``hf_uc_power_checker``, which forbids a write of
the delivery stage beside live D1 lanes, holds in P only.

Record check
~~~~~~~~~~~~

In E the delivery stage registers the record's taken flag and target
(``cmp_taken``, ``cmp_target``) with the block. It fails the block when the
final end differs from ``cmp_end``, the final direction from
``cmp_taken``, or, for a taken block, the final target from
``cmp_target``. The line checks of P apply as well. The record check
catches an override after the IF0 lookup that the line checks accept: a
new target of an indirect jump, an exit at the window end that becomes not
taken, or an exit moved to an earlier branch with the same target. In P the
check is not built and ``line_taken`` and ``line_target`` are tied low.

Events
~~~~~~

==========================  ====  ==================================  ==================================
Bit of ``events``           Bit   P                                   E
==========================  ====  ==================================  ==================================
``HF_EVD_UC_HIT``           0     Block written by the delivery       Stage block or write-queue head
                                  stage (``pop``)                     written into the micro-op queue
``HF_EVD_UC_FILL``          1     Line filled                         ``ev_capture`` of ``hf_lbuf``
``HF_EVD_UC_INVAL``         2     Invalidate cycle (``uc_inv_all``)   ``ev_discard`` of ``hf_lbuf``
``HF_EVD_LB_END_MISMATCH``  3     Low                                 ``ev_end_mismatch``
``HF_EVD_LB_END_REDIRECT``  4     Low                                 ``ev_end_redirect``
``HF_EVD_LB_END_FLUSH``     5     Low                                 ``ev_end_flush``
``HF_EVD_LB_END_DISCARD``   6     Low                                 ``ev_end_discard``
``HF_EVD_UC_HIT_SECOND``    7     Low                                 Second write-queue entry written
                                                                      with the head
==========================  ====  ==================================  ==================================

Counter 14 adds bits 0 and 7, so in E it can step by two in a cycle, and
counter 18 adds the micro-ops of both blocks (``uc_delivered``).

Unit tests
~~~~~~~~~~

``make test-uopc-e`` runs ``hf_uopc`` of E with the assertions of the
decode side and of the loop buffer bound in. It sends 200 straight-line
blocks of 16-bit and 32-bit instructions through the decoders under random
rename back-pressure and compares every micro-op at rename. It then
captures a two-block loop, whose first block holds a ``BEQ`` and ends with
an indirect jump, supplies its blocks through the delivery stage and
compares their micro-ops at rename. The record check is driven with a
changed target, direction and end of the first block, each of which the
line checks accept, and with a cut end of the second block. A redirect of
every block drops a loop-buffer block held in the delivery stage. A body of
one block of eight compressed instructions is supplied while rename is
ready in 15% of cycles, which fills the queue. Ends of supply by predictor
flush, redirect and discard are counted from ``events``. With rename
stopped and icache blocks left in the decoders, three supplied blocks
enter the write queue, a younger icache block follows them, and a fourth
block waits in the stage until rename resumes. All reach rename in FTQ
order, and the write-back of each block comes in the cycle after it leaves
the stage. A keeping redirect of the second entry drops the third, a block
in predecode's hold keeps the head back only while it is older, a redirect
of every block in the head's write cycle leaves the block uncounted, and a
fence empties the queue without counting its blocks.

Icache blocks of up to eight compressed instructions and the two-block loop
are then sent in turn, so that the head is written behind D1's last lanes,
and both loop blocks wait behind an older block in predecode's hold register
and are written in one cycle when it leaves. The testbench fails unless it
sees both kinds of write and counts, from event bits 0 and 7, every block
supplied. Writes of two entries are driven at the room, lane and order
limits and against D0's room test. A redirect of every block, a redirect
that names the second entry and drops it, a redirect that keeps the head, a
fence and a reset each meet a write of two entries in its cycle. With the
kept head, the head reaches rename and is counted, and nothing of the second
entry does. A block from predecode follows in the first cycle after the
reset. The micro-ops supplied (``uc_delivered``) are compared in every cycle
with the live lanes of the queue write that do not come from D1. Icache
blocks of one to eight micro-ops and the two loop blocks are also sent in
random turns for 200 rounds under random rename back-pressure, with an
icache block between the loop blocks in half of the rounds. That case fails
unless its rounds write an entry behind D1's lanes and two entries in one
cycle at least once each (98 and 15 times with the seed of the target).
``make test-ctl-e`` raises event bits 0 and 7 together in three rounds and
bit 0 alone in thirteen, and requires counter 14 to read 19.

``make test-dec-e`` runs the decoder testbench of P with the E definitions.
The predecode and decode testbench (``tb_pdec``) runs in P only.

Prediction side
---------------

The predictor units read every size from ``rtl/include/hf_defs.vh`` and
have no build switch of their own. ``hf_tage`` and ``hf_ghist`` take the
history lengths and tag widths from ``HF_TAGE_HIST_LIST`` and
``HF_TAGE_TAG_LIST``. The index rules above are formed from
``HF_WIN_OFF_W``, ``HF_OFF_W`` and ``HF_TAGE_ROW_W``, so the P expressions
are unchanged. The global history buffer is 256 bits with an 8-bit head
(``HF_GHIST_LEN``, ``HF_GHIST_PTR_W``), and the checkpoint rows hold the
folds of the four tagged tables only. Return addresses, fall-through
addresses and the next sequential window are formed on the 16-byte window.

Without ITTAGE
~~~~~~~~~~~~~~

``hf_bpu_pred`` instantiates ``hf_ittage`` in a generate block on
``HF_ITTAGE_TABLES != 0``. In E the block is empty and the ITTAGE responses
are tied off: no read is requested, no table provides and
no training update is offered. A block whose exit is a ``JALR`` or
``ICALL`` then takes the target of its BTB slot, and a ``RET`` takes the
return-stack top, or the target of its BTB slot when the stack holds no
live entry. Training writes the final target of a taken indirect exit into
its BTB slot, as P does for every indirect exit.

The metadata widths are those of P. The ITTAGE field of the predictor
metadata (160 bits above the TAGE and BTB fields) is written as zero, so
its read flag is clear and no update follows. The ITTAGE fold bus of
``hf_ghist`` is ``HF_ITTAGE_FOLDS_BUS_W`` wide, a single bit tied low in E
and 125 bits in P. The request signals that the ITTAGE monitor binds to
(``itt_req_valid``, ``itt_req_pc`` and the responses) exist in both builds
and stay idle in E.

TAGE metadata
~~~~~~~~~~~~~

The field of table ``Ti`` holds a 9-bit index (8 bits used in E, the top
bit zero), the computed tag and the two entries of the row read, each entry
being the tag, ``ctr`` and ``u``. Fields are packed from bit 37, so a field
is ``19 + 3 Wi`` bits and ``T1`` to ``T4`` start at bits 37, 80, 126 and 175
in E. Bits 227 to 437 are zero in E. The slot fields, the bimodal fields,
the corrector and loop fields and their positions are those of P.

Direction rule options
~~~~~~~~~~~~~~~~~~~~~~

Both builds follow the TAGE, corrector and loop rules of the interface
specification, and the bound monitors and the RTL use them with no option
set. The trace testbench of the predictor models (``tb_pred_trace``) also
takes plusargs that change one rule each, so that a rule can be measured on
the branch kernels before the RTL is changed. ``make pred-rules-e`` runs
every option set of ``PRED_RULES_E`` in E and prints the TAGE-SC-L
mispredicts against the same-storage gshare of ``make test-pred-gshare``.
The figures below were printed by ``make pred-rules-e``. None of the options
exists in the RTL.

=========================  ==================================================
Plusarg                    Rule
=========================  ==================================================
``+alloc_rule=1``          Every other allocation, chosen by a 16-bit LFSR,
                           takes the second-lowest candidate whose ``u`` is
                           zero, when there is one
``+alloc_rule=2``          The two lowest candidates whose ``u`` is zero are
                           allocated
``+alloc_throttle=1``      No allocation when the provider's ``ctr`` is 3 or 4
``+alloc_throttle=2``      Half of those allocations are skipped (LFSR)
``+alt_train``             A new provider's alternate (or the bimodal counter)
                           also steps toward the outcome
``+use_alt_by_table``      One ``use_alt`` counter for each provider table
``+no_path``               The path history is left out of the row index
``+bim_shared``            The two slots of a bimodal row share the low
                           (hysteresis) bit, 4,096 bits less storage
``+loop_off``              Loop entries are trained but never used
``+loop_conf=7``           An entry is used after seven confirmations of its
                           trip count instead of three
``+loop_gate``             A 7-bit counter (-1 after reset), stepped toward the
                           loop entry's success when a used entry and the
                           TAGE-SC direction differ, must be 0 or more for the
                           loop direction to be taken
``+sc_tage_weight=W``      The sums include ``W`` times the counter behind the
                           TAGE direction, centred on zero (``2 ctr - 7``, or
                           twice ``2 c - 3`` for a bimodal counter ``c``)
``+sc_weak_only``          No reversal of a direction whose tagged counter is
                           0 or 7
``+sc_theta=N``            ``theta`` starts at ``N`` instead of 32
``+sc_conf_in_bias``       Bit 6 of the ``S0`` row is inverted when the counter
                           behind the TAGE direction of the block's first
                           branch is weak (``ctr`` 2 to 5, bimodal 1 or 2)
``+sc_double_rows``        256 rows a corrector table, 6,144 bits more storage
``+sc_local``              ``S3`` is indexed by a 12-bit history of the
                           block's own branches (64 entries), 768 bits more
                           storage
=========================  ==================================================

Storage added by an option stays below 65,536 bits, so the gshare keeps its
2^14 counters. The gshare is the largest power of two that fits the storage,
which favours options that add storage. The gshare mispredicts 22,832
(``br_sort``), 1,616 (``br_interp``) and 8,750 (``br_hash``) times, 33,198
in total.

========================================================================  =============  =============  =============  ======  ======
Options                                                                   ``br_sort``    ``br_interp``  ``br_hash``    Total   Ratio
========================================================================  =============  =============  =============  ======  ======
none (specified)                                                          17,278         1,503          5,691          24,472  73.7%
``+alloc_rule=1``                                                         17,310         1,229          5,708          24,247  73.0%
``+alloc_rule=2``                                                         17,225         1,240          5,697          24,162  72.8%
``+alloc_throttle=1``                                                     17,361         1,495          5,785          24,641  74.2%
``+alloc_throttle=2``                                                     17,345         1,478          5,763          24,586  74.1%
``+alt_train``                                                            17,393         1,483          5,754          24,630  74.2%
``+use_alt_by_table``                                                     17,313         1,524          5,682          24,519  73.9%
``+no_path``                                                              17,416         1,239          5,943          24,598  74.1%
``+bim_shared``                                                           17,267         1,497          5,730          24,494  73.8%
``+loop_off``                                                             17,780         1,487          5,869          25,136  75.7%
``+loop_conf=7``                                                          17,469         1,498          5,767          24,734  74.5%
``+loop_gate``                                                            17,282         1,487          5,701          24,470  73.7%
``+sc_tage_weight=1``                                                     17,283         1,501          5,715          24,499  73.8%
``+sc_tage_weight=2``                                                     17,300         1,430          5,710          24,440  73.6%
``+sc_tage_weight=4``                                                     17,266         1,460          5,698          24,424  73.6%
``+sc_tage_weight=8``                                                     17,336         1,442          5,672          24,450  73.6%
``+sc_weak_only``                                                         17,277         1,364          5,685          24,326  73.3%
``+sc_theta=8``                                                           17,284         1,588          5,674          24,546  73.9%
``+sc_theta=16``                                                          17,190         1,570          5,653          24,413  73.5%
``+sc_theta=64``                                                          17,402         1,346          5,717          24,465  73.7%
``+sc_conf_in_bias``                                                      17,335         1,460          5,688          24,483  73.7%
``+sc_double_rows``                                                       17,240         1,507          5,713          24,460  73.7%
``+sc_local``                                                             17,204         1,336          5,705          24,245  73.0%
``+alloc_rule=2`` ``+sc_weak_only``                                       17,214         1,237          5,700          24,151  72.7%
``+alloc_rule=2`` ``+sc_theta=16``                                        17,175         1,229          5,651          24,055  72.5%
``+alloc_rule=2`` ``+sc_weak_only`` ``+sc_theta=16``                      17,164         1,228          5,656          24,048  72.4%
``+alloc_rule=2`` ``+sc_weak_only`` ``+sc_theta=16`` ``+loop_gate``       17,167         1,211          5,657          24,035  72.4%
``+alloc_rule=2`` ``+sc_weak_only`` ``+sc_theta=16`` ``+sc_local``        17,233         1,204          5,639          24,076  72.5%
``+alloc_rule=2`` ``+sc_weak_only`` ``+sc_theta=16`` ``+sc_double_rows``  17,158         1,225          5,658          24,041  72.4%
========================================================================  =============  =============  =============  ======  ======

Every option alone lowers the ratio by less than one point. Three options
together (two allocations, no reversal of a saturated direction and
``theta`` starting at 16) give 24,048 mispredicts, 72.4%, and the loop gate
takes 13 more off that. Most of the gain is on ``br_interp``, where the
second allocation relieves the four small tables. The gain is 1.3 points and
the target of at most 60% stays missed, so none of the options is built.

Unit tests of E
~~~~~~~~~~~~~~~

The unit testbenches of the predictor compile with ``+define+HF_BUILD_E``
and check the E units against their own reference models, which state the
E history lengths, tag widths and parcel positions themselves.

=======================  =====================================================
Target                   Unit and checks
=======================  =====================================================
``test-tage-smoke-e``    ``hf_tage``: indices, tags, metadata, provider,
                         alternate, training, allocation and decay, and a
                         one-block loop that reads and trains its rows in
                         every cycle
``test-tage-sc-e``       ``hf_tage_sc``: rows from the 8-bit folds, sums,
                         flips and training
``test-tage-loop-e``     ``hf_tage_loop``: tags on 8-parcel windows, lookup,
                         speculative step, repair and training
``test-ghist-smoke-e``   ``hf_ghist``: every fold against the bit history,
                         and the ITTAGE fold bus at zero
``test-btb-e``           ``hf_btb``: set, tag and start parcel, slot merge,
                         cut on the last parcel 7, reads beside training
                         writes
``test-ubtb-e``          ``hf_ubtb`` with 3-bit ends
``test-ras-e``           ``hf_ras`` compiled in E
``test-bpu-e``           ``hf_bpu`` with timing stubs and with the real E
                         neighbours: redirect timing, sequential windows of
                         16 bytes, 48-bit overflow, returns, training
=======================  =====================================================

The transaction-level testbenches also run in E as ``test-tage-e`` and
``test-ghist-e``. ``test-ftq`` runs in P only, and ``hf_ftq`` has no unit
test in E.

Loop buffer
-----------

The loop buffer ``hf_lbuf`` takes the place of the micro-op cache arrays and
fill path in ``hf_uopc``. It answers the same IF0 lookup, IF1 read and IF2
check as the micro-op cache, and its blocks pass the same delivery stage
``hf_uopc_deliver``, so ``hf_fetch``, the delivery checks, the FTQ write-back
of branch positions and the ordering against the decoders are shared with P.

Storage
~~~~~~~

=============  ==================================================================
Part           Content
=============  ==================================================================
Slots          48 micro-op slots in the micro-op cache slot format (the micro-op
               without ``pc``, ``ftq`` and ``pred_taken``, and its window parcel).
               In E a slot is 84 bits: the window parcel ``pc[3:1]`` in bits 2:0,
               micro-op bits 129:55 (``op`` to ``cfi``) in bits 77:3 and micro-op
               bits 136:131 (``xcpt`` to ``tval_next``) in bits 83:78, the layout
               from which ``hf_uopc_deliver`` rebuilds the micro-op
Slots          The 48 slots are eight banks of ``hf_ram_1r1w`` (6 rows of 84
               bits). Slot ``n`` is row ``n / 8`` of bank ``n mod 8``, so the up to
               eight slots of a record are one row of each bank, and the up to
               four slots appended in a cycle are in different banks. The slots
               form a ring that every lane in C advances by one, appended or not,
               so a body starts at any slot and wraps from 47 to 0. A lane's slot
               never waits for the capture decisions of its cycle
Block records  Up to 16 records in flops: start address (bits 47:1), skip flag,
               end parcel, taken flag, dangle flag, the mask of parcels at which
               a control transfer ends, the end of the first ``JAL`` or ``CALL``,
               first slot and micro-op count. The target of a record is not
               stored. It is the start of the next record, or of record 0 for
               the last. The record after a straddling transfer holds no
               micro-op
Body state     Record count, expected record index, state (empty, capturing,
               captured), head, tail, overflow tail and head and their count of
               barred triggers, candidate tail, fresh flag, the context of the
               capture (privilege, translation mode, ASID), the next slot of the
               ring, the pointer of the last loop-buffer block issued, the
               pointers of the newest block and of the tail's block with the
               watch flag, the miss count, the missed flag and the pass flag of
               supply
Outer loop     The outer candidate (head, tail, FTQ pointer, committed flag),
               the hold (head, tail, count of triggers, left flag) and the
               around flag, described in Enclosing loops
=============  ==================================================================

Capture
~~~~~~~

Blocks leave the decoders in FTQ order. The loop buffer examines the block
that leaves D1 with its last micro-op.

* A trigger is a block that is not a loop-buffer block, whose final exit is
  a predicted-taken conditional branch or ``JAL`` (not a call, return or
  indirect jump) whose target is at or below the exit instruction's
  address. The trigger's target is the loop head and its exit is the loop
  tail. The exit can be a straddling transfer, which the block after it
  predicts: its micro-op is the last of the block, dangles into the next
  window and has ``pred_taken`` set.
* A trigger in state empty or captured starts a capture unless one of the
  rules below decides otherwise, and the old body is then discarded. A trigger
  that a redirect names is not examined (Cycle rules). The loops of a trigger
  and of the body are compared by head and tail. A loop lies within another
  when its head is at or above the other's head and its tail at or below the
  other's tail. The rules are applied in this order, and the first that
  matches decides.

  * Fresh body. The body is fresh and the trigger's tail equals the body's
    tail. A body is fresh from its completion until an IF0 issue in state
    captured of a block that starts at record 0's start, the start of another
    capture, a discard or reset. Without this rule the tail of an iteration
    that was fetched through the icache before the body was usable would
    capture the loop again before supply could start, at every completion.
  * Overflow. The overflow tail is valid and the overflow loop lies within
    the trigger's loop (the overflow loop is the head and tail of the last
    capture that overflowed or of the last loop barred by the enclosing
    rules). Such a trigger is barred, also while the loop buffer is
    supplying. The overflow tail is forgotten at its 16th barred trigger, so a
    loop that was barred on a path that never returned is tried again. A loop
    that contains a loop that does not fit cannot fit either.
  * Around the body. In state captured, the trigger's head is at or below the
    body's head and its tail is above the body's tail, and the hold is clear
    or the trigger's loop lies within the held loop. The trigger is measured,
    held or captured as described in Enclosing loops.
  * Inside the body. In state captured, the trigger's head is at or above the
    body's head and its tail is below the body's tail. While the hold is set,
    the same applies to a trigger whose loop overlaps the body or lies within
    the held loop. Such a trigger starts nothing, so an inner loop that runs
    through the icache after a miss never replaces the body of the loop
    around it. A body whose loop has changed is emptied by the miss count
    (Supply).
  * Supply. The loop buffer is supplying (Cycle rules).
  * Overlap. In state captured, the trigger's loop overlaps the body's and the
    trigger is not confirmed. This covers the body's own loop and loops that
    overlap it in part. The loops overlap when the trigger's head is at or
    below the body's tail and its tail at or above the body's head. A trigger
    is confirmed when the candidate holds its tail, and otherwise it becomes
    the candidate. An issue with ``lk_issue_lb`` clears the candidate. A body
    in use is therefore replaced by such a loop only when that loop runs twice
    through the icache without a loop-buffer block between its triggers. A
    loop elsewhere replaces the body at its first trigger.
* In state capturing, every block that leaves the decoders is appended, the
  first of them only if it starts at the head. A block that is appended and
  whose last micro-op is the tail instruction with ``pred_taken`` set
  completes the body (state captured). Calls and returns inside the body are
  appended like any other block.
* A block whose last micro-op is a straddling transfer with ``pred_taken``
  set is followed in the body by a record of the block after it, which holds
  no micro-op. That record is the block as the FTQ holds it: it starts at
  parcel 0 of the next window with the skip flag set and ends there, taken.
  It counts towards the 16 blocks, and its FTQ pointer is the one after the
  straddling block's.
* A capture is abandoned (state empty) when the next block does not start at
  the head, when the body would exceed 48 micro-ops or 16 blocks (its tail is
  then kept as the overflow tail), when the tail instruction is appended and
  not predicted taken (the loop has left its last iteration), when a block
  contains a fault micro-op, when a redirect names or discards a block of
  the capture before it completes, and on every event that discards the
  body (below).
* After completion the body is watched until its newest block commits. A
  backend redirect in that time that names the newest block or an older one,
  or restarts, empties the body. No other redirect can name a block that
  has left the decoders, so a body never describes a path that a redirect
  has discarded. The one exception is a mispredict of the tail instruction
  in the completing block, the exit of a loop whose last pass completed the
  body: every record still describes its block as executed, and the body is
  kept.

Enclosing loops
~~~~~~~~~~~~~~~

The trigger of a loop around a supplied inner loop reaches C when the inner
loop's blocks of the next pass are already issued from the loop buffer and
still read the body, so it cannot start a capture at once. The loop buffer
first measures one pass of the enclosing loop by the FTQ pointers of two of
its triggers. When the pass fits in 16 blocks, supply is held, so that the
rest of the pass goes through the icache, and the enclosing loop is captured
from its next trigger that no loop-buffer block follows. The held blocks
take the path that they take with CTRL[0] clear.

The outer candidate holds the head, tail and FTQ pointer of one trigger
around the body. The pointer is that of the trigger's last record, which for
a straddling exit is the block after the straddling one. The distance from a
pointer to a younger one is the younger index minus the older index, plus 48
when the wrap bits differ. A trigger whose pointer is older than the
candidate's (its block was fetched again after a redirect) counts as more
than 16 blocks away. A trigger around the body is handled as follows.

1. When the hold is set and its tail is the hold tail, it starts a capture
   unless the loop buffer is supplying or the cycle has ``lk_issue_lb``. Then
   it does nothing.
2. When the outer candidate is valid and holds its tail, the candidate is
   cleared. When the distance from the candidate's pointer to the trigger's
   is more than 16, the pass has more than 16 blocks and the loop is barred:
   the overflow tail and head take its tail and head, and the count of barred
   triggers is cleared. Otherwise, when the loop buffer is supplying or the
   cycle has ``lk_issue_lb``, the hold is set with the trigger's head and
   tail, a count of 0 and the left flag clear (also over a hold that is
   set), and when neither holds, the trigger starts a capture.
3. Otherwise it starts nothing, and it loads the outer candidate when the
   candidate is not valid.

The outer candidate is cleared by reset, a discard event, state empty, the
start of a capture whose loop does not lie within the candidate's loop, its
use in rule 2, a lane in C whose ``pc`` is the candidate's tail with
``pred_taken`` clear (the loop was left), and an IF0 issue (``lk_issue``) of
a block more than 32 entries younger than the candidate's pointer. A
redirect with ``rd_all``, or with ``rd_ptr`` at or older than the
candidate's pointer, clears it until the block of that pointer commits,
which the loop buffer sees as its registered ``be_commit_ptr`` equal to the
pointer (the committed flag, cleared when the candidate is loaded). The
lane, far and redirect clears act at the end of the cycle on the candidate
as it stood at the start of the cycle, using its pointer and committed flag
from then, and a candidate loaded in the cycle is kept. An issue of a block
older than the candidate's pointer does not clear it. Such issues follow a
redirect that dropped the trigger in the cycle that loaded the candidate.
Fetch then gives the candidate's pointer to a new block, and the next
trigger with the candidate's tail is measured from that block. A pass that
fits reaches its next trigger before fetch is 32 blocks past the first, so
every compare with the candidate's pointer is made within one FTQ lap.

The hold has a valid bit, a head, a tail, a count of triggers and a left
flag. While it is set, ``lk_hit`` is low and an issue without a hit is no
miss. Setting it ends a running supply as a discard does (counter 27) and
sets ``e`` to 0, so that fetch does not wait for blocks that cannot hit.
While the hold is set, every trigger that is neither named nor refused as
fresh, starts no capture, does not set the hold and whose tail is not the
hold tail counts one. At the 16th the hold is cleared and, unless the left
flag is set, the held loop is barred as in rule 2, because a pass with 16
other triggers has at least 17 blocks. A lane in C whose ``pc`` is the hold
tail with ``pred_taken`` clear sets the left flag and restarts the count at
0, unless the hold is set in that cycle. The hold is cleared by reset, a
discard event, the start of any capture, any state but captured and its 16th
counted trigger. Leaving the held loop does not clear it, so an enclosing
loop of three passes is captured in its next entry.

The around flag is set at the start of a capture by rule 1 or 2 and cleared
at the start of any other capture. A capture with the around flag that is
abandoned for any reason but an overflow or a discard event, and a body
with the around flag that the watch empties, bar the loop as in rule 2. A
body completed in a cycle whose redirect discards it counts as abandoned.
These bars act at the end of the cycle, after every trigger of the cycle. A
capture abandoned by the lanes of a cycle bars its loop also when a younger
trigger of the same cycle then starts a capture, which clears the around
flag. When both the abandoned capture and the new one bar their loops in
the cycle, the bar of the new one is kept. The inner loop is then captured
at its next trigger, and the enclosing loop is left alone for 16 barred
triggers. A body that the miss count empties bars nothing. Its loop is
captured again by the rules above at a later trigger, and a pass of it that
does not fit is barred by the overflow rule. When the watch and the miss
count empty a body in the same cycle, the bar applies.

Supply
~~~~~~

In state captured the loop buffer expects record ``e``, which is record 0
when the body completes and after an end of supply in a cycle without an
IF0 issue.

* IF0 looks the block up: a hit needs the block's start address, its
  current FTQ end and taken flag, and for a taken record its target, to
  equal those of record ``e``. A hit is a loop-buffer block. It issues into IF1 with the
  ITLB, the icache arrays, predecode and the decoders idle, and ``e``
  advances, wrapping to 0 after the last record. A miss goes through the
  icache, ends supply and sets ``e`` to the first record that starts at the
  block's FTQ target (its fall-through when it is not taken), or to 0 when
  no record starts there. Supply can then resume with the next block, so a
  pass that leaves the body, or enters it other than at the head after a
  redirect, loses only the blocks that miss. The lookup takes the fetch head
  from the registered FTQ read of the fetch pipeline, so it starts from
  flops.
* The fetch-buffer entry of a loop-buffer block keeps its record index. A
  block issued again from the fetch buffer (behind a delivery-stage head
  that waits, or after a replay) reads that record, is not looked up
  against ``e`` and does not move ``e``.
* IF1 reads the record's slots. IF2 has no tag to check, and the read is
  usable when the body is still captured.
* The delivery stage delivers the block as a micro-op cache block once it is
  final, with the same checks. A block whose final end, direction or target
  differs from the record fails, goes through the icache as a failed
  micro-op cache block does, and ends supply.
* The loop head that follows a pass fetched through the icache can reach
  the delivery stage while predecode still waits for the window of the
  pass's last block, which completes a 32-bit instruction of the block
  before it. The head is held while that window is in fetch's output queue
  (Decode, Write queue) and fails only when the straddle needs its own
  window. IF0 does not send
  a block that starts at parcel 0 to the loop buffer behind an icache block
  that is not taken and ends at its last parcel, as in P. In E such a block
  that hit and went through the icache counts as an icache block for the
  next one as well, because fetch does not see whether its record ends with
  the first half of a 32-bit instruction.
* On delivery the record's first two control transfers are written into the
  block's FTQ entry, as predecode would.

During a supply IF0 can follow F0 closely, so a block can hit the record of
the micro-BTB's end and then meet the F2 override that contradicts it.
Fetch therefore holds the FTQ head while a supply runs and the wait is
armed, until the head is in its F2 cycle, or until its entry is final
(written by F2 or by a redirect). An F2 head that hits with the shape that
F0 gave it issues as a loop-buffer block. An F2 head whose shape misses but
whose start address is that of record ``e`` issues on trial, because F2 can
still turn it into the record's shape. It issues as a loop-buffer block of
record ``e``, and ``e`` advances as on a hit. An F2 head whose start differs
waits for its final prediction. IF0 therefore lags F0 by two blocks in a
supply, and a block that F2 overrides is in IF1 or still in the fetch
buffer when the override arrives. The block that starts a
supply is not held, which keeps the redirect latency of a loop-buffer hit.
The wait is armed by a redirect that keeps its named block (an override or
an early redirect) in a cycle in which a supply runs, or in the cycle after
an IF0 issue without a hit ended a supply when the redirect drops the block
of that issue. A backend redirect disarms it. The micro-BTB often runs an
inner loop past its exit, so the block after the exit block misses at IF0
and ends the supply one cycle before F2 overrides the exit block. Without
the second arming such an override would leave the wait off for every
later pass. An override that comes two or more cycles after that miss does
not arm the wait. A wait in every supply, armed or not, was measured on the
nested-loop pairs and left more of them slower than with CTRL[0] clear, so
the arming is kept.

The wait holds while the armed flag (``wait_armed_reg`` of
``hf_fetch_issue``) and the supply register (``supply_running``) are set,
the final flag of the FTQ head (``fq_final``) is low, the head is not an F2
head that hits with no buffered block to issue, and no redirect arrives.
``fq_final`` and ``fq_in_f2`` are registers of ``hf_ftq``, loaded for the
next head after the cycle's writes. ``fq_in_f2`` is set when the next head
is the block that F1 passes to F2. In a cycle with a redirect both still
describe the head from before the rewind, and the redirect ends the wait in
its cycle. The hit of an F2 head comes from the IF0 lookup, which adds a
path from the loop-buffer compare to ``fq_ready``.

A block issued on trial is decided in its first IF1 cycle, from the override
registers and the end, direction and target of record ``e`` that fetch
registers at the issue (``lk_rec_end``, ``lk_rec_taken``, ``lk_rec_target``).

* When the override of that cycle names the block and gives it exactly the
  record's end, direction and target, the block stays a loop-buffer block.
  The override drops nothing that fetch holds, because the block is the
  newest that fetch has taken, so it does not end the supply (``lk_keep``).
  Fetch takes nothing from the FTQ in that cycle, and the block that F0
  allocates at the override's target waits for its F2 cycle as above.
* Otherwise the block becomes an icache block in that cycle, as a converted
  block does (below). When no redirect arrives in that cycle, the final
  shape is the one that F0 gave it, which missed. That ends the supply as a
  mismatch at IF0 does and counts as a miss (``lk_drop``). ``e`` is then 0,
  or the record that an IF0 issue of the same cycle sets, and the wait is off
  in that cycle. The open-block condition is set from the block's own end
  and direction. When an override of another shape names the block, it is
  converted as below.

An override that changes the end, direction or target of a block
(``ovr_shape`` of ``hf_bpu``) acts on fetch from the override registers
(``ovr_pending``, ``ovr_ptr``, ``ovr_end``, ``ovr_taken``, ``ovr_target``)
as follows:

* A loop-buffer block in IF1 that it names becomes an icache block in that
  cycle. It looks up the ITLB and reads the tag and data arrays with its
  predicted way (four ways without one), no prefetch probe takes the port,
  and it reaches IF2 as an icache block. Its fetch-buffer entry no longer
  offers its record, so it is neither looked up again nor read from the loop
  buffer. It counts as an icache block (counter 15). The supply goes on,
  and the block looked up in that cycle (F0's new entry at the override's
  target) is compared with the first record that starts at that target,
  or record 0 when none does, as behind a block that misses. That record
  stays expected when no block issues in the cycle, and a block that misses
  there is not counted as a miss, because the converted block is mostly a
  loop exit. An override that changes only history bits or a return-stack
  operation leaves the block a loop-buffer block.
* When it names an icache block that fetch has issued, the blocks that it
  drops can have moved ``e``. A block behind the micro-BTB's exit that
  missed, for example, set ``e`` to the record at its fall-through. In the
  override's cycle the block looked up is therefore compared with the
  record that starts at the override's target, or record 0 when none does,
  as behind a converted block (``uc_lk_rejoin`` of ``hf_fetch_issue``).
  This rejoin takes place only when at most one record starts at the
  target. With several records at the target (the inner head in each inner
  pass of an enclosing body) the first of them can be in the wrong pass, so
  ``e`` is kept. An override that names a loop-buffer block past IF1 does
  not rejoin, because that block fails in the delivery stage and every
  block behind it is issued again. ``uc_lk_rejoin`` is formed from
  registers only: the override registers, the named entry's flags
  (``ovr_buffered``, ``open_issued_reg``, ``open_icache_reg``), a backend
  redirect in the previous cycle (``restart_reg``) and the absence of a
  buffered block at or before the named block. When the override is the
  broadcast of its cycle, the block looked up is then F0's new block at the
  pointer after the named block. A backend redirect in the override's cycle
  drops every block, and an early redirect that pre-empts the override
  names the overridden block or an older one and stops F0's allocation, so
  no block issues under the flag in either case.
* The end, direction and target of the named block in the fetch buffer are
  rewritten, so a block taken in its F2 cycle and issued later is looked up
  with its final shape.
* The open-block condition (Fetch units document, section Straddles) is set
  from the final end and direction of the named block when that block was
  issued through the icache or is converted by the override.

Supply ends (the body is kept) on a mismatch at IF0 or in the delivery
stage, on a redirect (backend, early, delivery-stage or override, whether
or not it discards a loop-buffer block), and on a predictor flush. A
redirect that keeps a block that fetch has not yet taken from the FTQ drops
nothing that fetch holds, and the block fetch takes next is older than the
named one, so it neither ends the supply nor changes ``e``. Nor does the
override of a converted block.
The next ``e`` is then 0, or the one that an IF0 issue of the same cycle
sets. A block issued in that cycle is looked up against ``e`` like any
other, so it hits only when it matches its record. The body is discarded
(state empty) on acceptance of ``fence.i`` or ``sfence.vma``, on a change of
``satp`` MODE or ASID or of ``priv``, and on clearing CTRL[0]. No block is lost, duplicated or
reordered at an end of supply, because every loop-buffer block is a
micro-op cache block to fetch and to the delivery stage, and those rules
already hold for them.

A body that keeps missing is emptied. A block that issues at IF0 while a
supply runs, without a hit and with no other end of supply in its cycle, is
a miss, unless the hold is set or a block is converted in that cycle. Only the first miss of a pass counts, and a
pass starts at every IF0 issue of a block at record 0's start, hit or not.
Blocks issued again after a delivery-stage failure, and blocks whose
micro-BTB shape F2 corrects after the lookup, would otherwise count several
misses in one pass. The misses are counted, and a clean pass clears the
count: an issue of the last
record from the loop buffer after an issue of record 0 from the loop buffer
with no issue through the icache, delivery-stage failure or predictor flush
between them, so that every block of the pass hit. A redirect between them
does not spoil the pass, because F2 overrides blocks ahead of fetch about
once a pass and a long body would otherwise have no clean pass. The fourth
miss without a clean pass empties the body, so the next trigger of the loop
that runs starts a capture without confirmation. A body
whose loop changed shape, or that was captured on a path that a later pass
leaves, therefore lasts at most four passes that miss, even when the
records after the miss still hit. A loop exit costs one miss, and the next
entry clears the count when its first pass is clean. A limit of two misses
would also empty the body of a loop whose ``if`` goes the other way in two
passes in a row, which is common, and of a loop whose blocks the
predictor has not yet learned.

Setting CTRL[0] must never make a loop take more cycles than with CTRL[0]
clear, so a change between the two paths may cost no cycle that the icache
path alone does not cost. The design misses this rule in the cases below,
and the runs that still miss it are listed in the README:

* An override of a block taken while the wait is disarmed, or of the first
  block of a supply, finds the block past IF1. It fails in the delivery
  stage and is fetched again through the icache.
* A supply that ends by a mismatch at IF0 with no redirect after it leaves
  IF0 two blocks behind F0, which only a later override or a stop of F0
  pays back.
* An exit block that the override of Supply sends through the icache and
  that holds more than four instructions takes D0's lanes in the cycle in
  which the block after it would have been decoded with CTRL[0] clear.
* An exit block whose successor is set by its own predecode early redirect
  (a ``JAL`` that F2 does not predict after the not-taken loop branch)
  carries the lag of the supply into that redirect.

Ports
~~~~~

``hf_lbuf`` has the ports below. Widths are those of E, with ``HF_OFF_W``
3, eight micro-ops a block (``HF_UC_BLOCK_UOPS``), 84-bit slots
(``HF_UC_SLOT_W``) and four decoder lanes. ``rd_*`` other than ``rd_ahead`` is the drop broadcast
that ``hf_uopc`` receives.

================  ===  =======  =====================================================
Port              Dir  Width    Description
================  ===  =======  =====================================================
clk               in   1        Clock
rst_n             in   1        Synchronous reset, active low
enable            in   1        CTRL[0]
priv              in   2        Privilege of fetch
satp              in   64       MODE[63:60], ASID[59:44]; PPN is not used
pred_flush        in   1        A predictor flush starts this cycle
fence_hold        in   1        Fetch and decode are held for a fence
inv_all           in   1        Invalidate cycle of ``fence.i`` or ``sfence.vma``
rd_valid          in   1        Drop broadcast valid
rd_all            in   1        The broadcast drops every block
rd_keep           in   1        The named block is kept
rd_flush_self     in   1        The named block is dropped as well
rd_ptr            in   7        Named block
rd_ahead          in   1        Fetch has not taken the named block from the FTQ
be_rd_valid       in   1        A backend redirect arrives (``s_redirect_valid``)
be_rd_kind        in   2        Its kind (``s_redirect_kind``)
be_rd_ptr         in   7        Its named block (``s_redirect_ptr``)
be_rd_offset      in   3        Its instruction's parcel (``s_redirect_offset``)
be_commit_valid   in   1        A block commits (``s_commit_valid``)
be_commit_ptr     in   7        The committed block (``s_commit_ptr``)
lk_va             in   48       IF0: start address of the FTQ head
lk_end            in   3        IF0: its end parcel from the FTQ
lk_taken          in   1        IF0: its direction from the FTQ
lk_target         in   48       IF0: its target from the FTQ
lk_hit            out  1        IF0: the head matches record ``e`` (Supply)
lk_start          out  1        IF0: the head starts where record ``e`` starts
lk_rec_end        out  3        IF0: end parcel of record ``e``
lk_rec_taken      out  1        IF0: taken flag of record ``e``
lk_rec_target     out  48       IF0: start of the record after ``e``
lk_index          out  4        IF0: the record compared
lk_issue          in   1        IF0: the FTQ head issues into IF1 this cycle
lk_issue_lb       in   1        IF0: it issues as a loop-buffer block (with
                                ``lk_issue`` and ``lk_start`` only)
lk_keep           in   1        IF1: the override keeps the block issued on
                                trial with the record's shape
lk_drop           in   1        IF1: the block issued on trial goes through
                                the icache without a redirect
lk_ptr            in   7        IF0: FTQ pointer of the head
convert_valid     in   1        IF0: an override converts the IF1 block
convert_target    in   48       IF0: the target of the override of
                                ``convert_valid`` or ``rejoin_valid``
rejoin_valid      in   1        IF0: the cycle of an override of an issued
                                icache block that changes its shape, with no
                                block at or before it left to issue
supply_running    out  1        A supply runs (the supply register)
read_valid        in   1        IF1: read a record's slots
read_index        in   4        IF1: record to read
cmp_ok            out  1        IF2: the record read in the previous cycle is usable
cmp_mask          out  8        IF2: micro-op ``j`` present
cmp_uops          out  8 x 84   IF2: slot ``j`` at ``[84*j +: 84]``, in program order
cmp_end           out  3        IF2: record end parcel
cmp_skip          out  1        IF2: record skip flag
cmp_dangle        out  1        IF2: record dangle flag
cmp_cfi_end       out  8        IF2: parcels at which a control transfer ends
cmp_jal_valid     out  1        IF2: the record has a ``JAL`` or ``CALL``
cmp_jal_end       out  3        IF2: end parcel of the first of them
cmp_taken         out  1        IF2: record taken flag
cmp_target        out  48       IF2: record target
dl_fail           in   1        The delivery stage fails its block this cycle
lane_valid        in   4        D1: lane holds a live micro-op; valid lanes run
                                from lane 0
lane_uop          in   4 x 137  D1: decoded micro-op of lane ``i`` at ``[137*i +: 137]``
lane_last         in   4        D1: the lane holds the last micro-op of its block
lane_start        in   4 x 3    D1: start parcel of the lane's block
ev_capture        out  1        Counter 16: a capture completed in the previous cycle
ev_discard        out  1        Counter 17: a body was discarded in the previous cycle
ev_end_mismatch   out  1        Counter 24
ev_end_redirect   out  1        Counter 25
ev_end_flush      out  1        Counter 26
ev_end_discard    out  1        Counter 27
================  ===  =======  =====================================================

The ``lk_*`` outputs are a compare of the ``lk_*`` inputs with record
``e``, selected by the registered ``e``. Without ``enable``, in any state
but captured, while the registered context differs from the body's, or in a
cycle that empties the body, ``lk_hit`` is low. Reset is not part of the
compare. It empties the body at the end of its first cycle, so ``lk_hit``
and ``cmp_ok`` are low from the second cycle of a reset on, and in the first
they reach only state that is reset in the same cycle. A hit needs
``lk_va[47:1]`` equal to the record's start, ``lk_end`` and ``lk_taken``
equal to the record's, and, when the
record is taken, ``lk_target[47:1]`` equal to its target. The skip flag is
not part of the lookup. The delivery stage compares it with the skip that
``hf_fetch`` expects, as it does for a micro-op cache line. The record's
target is the start of the next record, and that of the last record is the
start of record 0, which is the head.

Events are registered, so every ``ev_*`` output is high in the cycle after
the cycle it describes. Counters 14 and 18 count the loop-buffer blocks and
micro-ops written into the micro-op queue (Decode, Write queue), and
counter 15 counts ``HF_EVF_UC_MISS`` of ``hf_fetch``, as in P.

Cycle rules
~~~~~~~~~~~

A block in D1 is the set of valid lanes with one FTQ pointer. Its record
takes the start ``{pc[47:4], lane_start}`` of its first micro-op, the skip
flag when that micro-op's parcel (``pc[3:1]``) differs from
``lane_start``, the end parcel of its last micro-op (the parcel plus one
for a 32-bit instruction), or parcel 7 with the dangle flag when that end
lies in the next window, the taken flag from ``pred_taken`` of its last
micro-op when it does not dangle, a bit of ``cfi_end`` at the end parcel
of every micro-op with a control-transfer kind that ends in the window,
and the end of its first ``JAL`` or ``CALL`` that ends in the window. When
its last micro-op dangles and has ``pred_taken`` set, a second record
follows it at the next index, written in the same cycle: start
``{pc[47:4] + 1, 3'b0}`` (bits 47:1), skip flag set, end parcel 0, taken,
dangle flag clear, no ``cfi_end`` bit, no ``JAL`` and a count of zero. Its
pointer is the one after the block's. Each of the two blocks of a group can
have a second record, so up to four records are written in a cycle. A redirect that drops a block ends
it, so lanes with its pointer that arrive later form a new block. A block is
a trigger when its last micro-op has ``pred_taken`` set and is a ``BR`` or
``JAL`` with an immediate of zero or less, whether it dangles or not. Its
head is that micro-op's ``pc`` plus the immediate, and its tail is that
``pc``. A block completes the body when its last micro-op's ``pc`` is the
tail and has ``pred_taken`` set.

The capture side registers the four D1 lanes and appends them in the next
cycle (C). A body completed by lanes presented in cycle ``t`` is appended
in ``t + 1``, is in state captured with ``e`` = 0 from ``t + 2``, and can
hit from that cycle on. ``ev_capture`` is high in ``t + 2``. The slots
appended in C reach the banks in ``t + 2``, before any read of the body. A
D1 group
holds at most two blocks, the rest of one and the start of the next, and
they are appended in order within the cycle. A block whose start is
appended while an earlier block has no last micro-op abandons the capture.
A block is examined as a trigger in the cycle its last micro-op is
appended, after the effects of the older block of the same group and of its
own lanes. A block whose own lanes abandon the capture (an overflow or a
fault micro-op) is therefore examined in state empty, and a tail that
overflows counts its own trigger as the first barred one. A block that
completes a body is not a trigger.

A block is named by a redirect in a cycle from the one in which its first
lane is in D1 to the one in which its last lane is in C, including cycles
between its groups, when ``rd_valid`` is high with ``rd_all`` set or
``rd_ptr`` at the block's pointer or older. A second record belongs to the
capture from the C cycle of its block's last lane on, and in that cycle
``rd_ptr`` at its pointer names the block as well. A redirect of that
pointer before then is an early redirect from predecode, whose outcome
``pred_taken`` already carries. A capture is abandoned by a redirect with
``rd_all``, or with ``rd_ptr`` at or older than the pointer of the trigger
or of an appended block or second record, in any cycle before the body
completes. A named block starts no capture, except that a block named only
in the C cycle of its last lane starts a capture that is abandoned in the
same cycle, so a captured body is discarded. That redirect arrives too late
in the cycle to decide where the lanes go. ``ev_capture`` counts every body
completed in C whose completing block is not named in that cycle, also
when a younger block of the same group then starts a capture that replaces
it.

The lanes in C are checked in program order. The overflow is found at the
first lane of a block that would be record 17, at the last lane of a block
whose second record would be record 17 (after that lane's own checks), or
at the lane that would be the 49th micro-op. A lane abandons the capture before its own checks when a
redirect in its D1 cycle drops its block, or when its ``pc`` is the tail and
its ``pred_taken`` is clear. A redirect drops a block when ``rd_all`` is set,
when ``rd_ptr`` is older than the block's pointer, or when ``rd_ptr`` is the
block's pointer and ``rd_flush_self`` is set or ``rd_keep`` is clear. A lane
of a block that a redirect names and keeps, or a lane that holds a fault
micro-op, abandons the capture after its own checks. An overflow sets the
overflow tail only when neither its own lane nor an older lane of the cycle
has abandoned the capture before it. A redirect in the C cycle arrives too
late to steer the lanes, so a lane that it drops abandons the capture at
the end of the cycle. The lanes of that cycle are appended and examined as
triggers as without the redirect, and a lane that it names counts as
abandoned after its own checks for the overflow tail of the lanes after it.
When the redirect drops the lane at which the overflow is found (and with
it every younger lane), the overflow tail and its count of barred triggers
keep their values from before the cycle. The lanes of a
wrong path behind a redirect and the code after a loop's last iteration
therefore never set the overflow tail.

An overflow loads the capture's tail and head into the overflow tail and
head and clears the count of barred triggers, and so does a bar of the
enclosing rules. A trigger that is not named and not refused as fresh is
barred when the overflow tail is valid, its head is at or below the
overflow head and its tail at or above the overflow tail. It starts no
capture and counts one barred trigger, also while the loop buffer is
supplying and in a cycle with ``lk_issue_lb``, and the 16th barred trigger
clears the overflow tail. A later overflow or bar replaces the overflow tail
and head and restarts the count.

Head and tail are compared as addresses (bits 47:1), in the rules of Capture
and of Enclosing loops. Within a group the older block acts first and its
effects on the overflow tail, the candidate, the outer candidate and the
hold are seen by the younger block. A trigger in state captured that reaches
the overlap rule starts a capture when the candidate is valid and holds its
tail. Otherwise it sets the valid bit and loads its tail, so two triggers
with one tail in one group start a capture. Reset, a discard event, the
start of a capture and an issue with ``lk_issue_lb`` clear the valid bit. The
overlap rule comes after the supply rule, which refuses every trigger in a
cycle with ``lk_issue_lb``, so the clear and the load never meet.

The loop buffer is supplying, for the capture rules, while a loop-buffer
block that is younger than the trigger may still read its record. A
pointer register holds the FTQ pointer of the last block issued with
``lk_issue_lb``, with a valid bit. The valid bit is set by that issue and
cleared by a redirect with ``rd_all``, by ``fence_hold`` and by any lane in
C whose pointer is that pointer or younger. A redirect that drops the
pointer's block and not every block loads ``rd_ptr`` into the register.
Within a cycle the redirect and the lanes act first, and an issue with
``lk_issue_lb`` then loads the register, except that ``rd_all`` and
``fence_hold`` clear it (fetch issues no block with them).
A trigger starts no capture while the valid bit is set and the pointer is
younger than the trigger's, both as they stand at the start of the cycle,
nor in a cycle with ``lk_issue_lb``, because that block is younger than
every lane in C and holds an index into the body that the capture would
replace.

The newest pointer holds the pointer of the youngest block of the capture
(the trigger, an appended block or a second record). At completion the
watch flag is set, and the tail pointer takes the pointer of the completing
block, the one before its second record for a straddling tail. The loop
buffer registers ``be_rd_valid``, ``be_rd_kind``, ``be_rd_ptr``,
``be_rd_offset``, ``be_commit_valid`` and ``be_commit_ptr``. In the cycle
after a backend redirect, the registered redirect hits the body when the
watch flag is set and its kind is restart or its pointer is at or older
than the newest pointer, unless it is a mispredict whose pointer is the
tail pointer and whose offset is the tail's parcel (``tail[3:1]``). A
mispredict of a straddling tail names that block at parcel 7, before the
remap to the block after it. ``lk_hit`` is then low, and the body
is emptied at the end of that cycle unless a capture starts in it. A
registered commit of the newest pointer clears the watch flag at the end of
the cycle, after that check. Reset, a discard event, the start of a capture
and an emptying clear the flag. A backend redirect in the cycle a body
completes is therefore checked against the completing block.

A miss of the body is an IF0 issue without ``lk_issue_lb`` while ``lk_hit``
is low, a supply runs and the hold is clear, in a cycle without a redirect
that ends supply, ``pred_flush`` or ``dl_fail``, when the missed flag is clear or
the issued block starts at record 0's start (``lk_va[47:1]``, the head issue
of the fresh flag). It adds one to the miss count and sets the missed flag at
the end of its cycle. A head issue that is no miss clears the missed flag.
An issue with ``lk_issue_lb`` while ``e`` is the last
record, in a cycle without ``pred_flush`` or ``dl_fail``, is a clean pass
when the pass flag is set or ``e`` is 0. The pass flag is set by an issue
with ``lk_issue_lb`` while ``e`` is 0, and it is cleared, with priority, by
an issue without ``lk_issue_lb``, ``dl_fail``, ``pred_flush``, reset and the
loss events below. A redirect does not clear it. Reset, a discard event, the
start or completion of a capture, an emptying, the setting of the hold and a
clean pass clear the count, which saturates at 3, and the missed flag. These
clears win over a miss in the same cycle. A miss while the count is 3, in a cycle without a discard event or
the start of a capture, is registered, and in the next cycle ``lk_hit`` is low and the
body is emptied at the end of the cycle unless a capture starts in it. Both kinds of emptying set the state to empty without a
discard event. The lanes in C of that cycle are appended and examined as
usual.

``e`` changes at the end of a cycle, with the first matching row, where
the state is the state at the start of the cycle:

==============================================  =========================================
Condition                                       Next ``e``
==============================================  =========================================
Reset, a discard event, a body completed,       0
state not captured, the hold set in the cycle
``lk_issue`` with ``lk_issue_lb``               The record compared plus 1, or 0 after
                                                the last record
``lk_issue`` without ``lk_issue_lb``            The first record whose start equals
                                                ``lk_target[47:1]``, or 0 when none does
An end of supply by ``rd_valid``, by            0
``pred_flush`` or by ``dl_fail``
A conversion in IF1                             The first record whose start equals the
                                                override's target, or 0 when none does
Otherwise                                       ``e``
==============================================  =========================================

The search for ``lk_target`` covers records 0 to the last record of the
body and ends at the register of ``e``. It does not reach ``lk_hit``, which
compares record ``e``, or the record that a second search finds for the
override's target in the cycle of a conversion in IF1 or of a rejoin
(``rejoin_valid`` while at most one record starts at ``convert_target``).
That search starts from the override's registers and the records, and its
result only selects the record that the lookup compares. A rejoin does not
change ``e`` in a cycle without an IF0 issue.

The ends of supply are ``rd_valid`` (unless ``rd_keep`` and not ``rd_all``
with ``rd_ahead`` or a conversion in IF1), ``pred_flush`` and ``dl_fail`` in
a cycle, and ``lk_issue`` without ``lk_issue_lb``. The discard events are
``fence_hold``, ``inv_all``, ``enable`` low and, in state capturing or
captured, a registered context that differs from the body's. The context is ``{ASID, priv, MODE}`` registered
from ``priv`` and ``satp`` every cycle, with ASID and MODE zero in machine
mode and in Bare mode, so a change in cycle ``t`` stops hits from
``t + 1`` and empties the body at the end of ``t + 1``. A discard event
empties a body that is captured or capturing, and the lanes in C in its
cycle are neither appended nor examined as triggers.

A supply runs from an issue with ``lk_issue_lb`` to the next end of supply,
discard event, start of a capture, emptying or setting of the hold, which
counts one end of supply by the first matching cause: discard (a discard
event, the start of a capture, which replaces the body, an emptying, or the
setting of the hold), predictor flush, redirect,
mismatch (``dl_fail`` or an issue without ``lk_issue_lb``). An event in a
cycle with no supply running counts nothing. An issue with ``lk_issue_lb`` in a cycle with an end of
supply, a discard event or another of these events starts no supply. Counter 17 counts a discard event
that empties a captured body. A capture that replaces a captured body and
an emptying by a backend redirect or by misses are not counted there.

IF1 reads the slots of ``read_index`` in state captured, and IF2 presents
them in the next cycle. ``cmp_ok`` is high when the read was made in state
captured and the state is still captured. The slots appended in C, in
state capturing or in the cycle a capture starts, are written into the
banks in the next cycle, and no read is made in a cycle with such a write
(``cmp_ok`` is then low in the cycle after). A read therefore never meets a
write. The assertions of the unit are in
``dv/lbuf/hf_lbuf_checker.sv``, which binds itself to every ``hf_lbuf``.

Connection
~~~~~~~~~~

In E, ``hf_uopc`` instantiates ``hf_lbuf`` in place of ``hf_uopc_cache``
and ``hf_uopc_fill``, selected by a generate block on ``HF_LB_UOPS``. The
connections are these:

=========================================  ===========================================
``hf_lbuf``                                Source or sink in E
=========================================  ===========================================
``lane_*``                                 ``d1_live``, ``d1_uop``, ``d1_last_reg``,
                                           ``d1_start_reg``, as ``hf_uopc_fill``
``lk_va``, ``lk_end``, ``lk_hit``          ``uc_lk_va``, ``uc_lk_end``, ``uc_lk_hit``
``lk_index``                               ``uc_lk_way``; ``uc_lk_pair`` is low
``read_valid``, ``read_index``             ``uc_rd_valid``, ``uc_rd_way``
``cmp_ok``                                 ``uc_cmp_ok``
``cmp_mask`` to ``cmp_jal_end``            ``line_*`` of ``hf_uopc_deliver``
``cmp_taken``, ``cmp_target``              Record check of ``hf_uopc_deliver``
``dl_fail``                                ``fail`` of ``hf_uopc_deliver``
``rd_ahead``                               ``lb_rd_ahead`` of ``hf_uopc``, from
                                           ``rd_ahead`` of ``hf_ftq``
``lk_taken``, ``lk_target``, ``lk_ptr``,   New ``uc_lk_*`` ports of ``hf_uopc`` and
``lk_issue``, ``lk_issue_lb``              ``hf_fetch``
``convert_valid``                          ``uc_lk_convert`` of ``hf_uopc``, from
                                           ``if1_convert`` of ``hf_fetch_issue``
``convert_target``                         ``uc_lk_convert_target`` of ``hf_uopc``,
                                           the override target of ``hf_bpu``
``rejoin_valid``                           ``uc_lk_rejoin`` of ``hf_uopc``, from
                                           ``uc_lk_rejoin`` of ``hf_fetch_issue``
``supply_running``                         ``uc_supply`` of ``hf_uopc``, to
                                           ``hf_fetch``
``pred_flush``                             New port, the predictor-flush start of
                                           ``hf_ctl``, wired in ``hf_ifu``
``be_rd_*``, ``be_commit_*``               Ports of ``hf_uopc`` of the same names,
                                           wired in ``hf_ifu`` to ``s_redirect_valid``,
                                           ``s_redirect_kind``, ``s_redirect_ptr``,
                                           ``s_redirect_offset``, ``s_commit_valid``
                                           and ``s_commit_ptr``
``ev_*``                                   ``events`` bits ``HF_EVD_UC_FILL``
                                           (captures), ``HF_EVD_UC_INVAL`` (discards)
                                           and ``HF_EVD_LB_END_*``
=========================================  ===========================================

In E ``uc_lk_pair_way`` is zero, and ``uc_rd_set``, ``uc_rd_pair`` and
``uc_rd_pair_way`` are not used. The integration also needs the following
outside ``hf_lbuf``. ``hf_fetch``
presents the FTQ head's direction and target at IF0, raises ``lk_issue``
and ``lk_issue_lb`` from its IF0 issue, keeps the record index of a
loop-buffer block in its fetch-buffer entry and issues a buffered block
with that index and without a lookup. ``hf_uopc_deliver`` fails a block
whose final end, direction or target (when taken) differs from
``cmp_end``, ``cmp_taken`` and ``cmp_target``. ``hf_ftq`` drives the final flag of its
head (``fq_final``) and its F2 flag (``fq_in_f2``), which ``hf_fetch``
combines with ``uc_supply`` for the wait of Supply, and ``rd_ahead``, which
``hf_uopc`` passes to ``hf_lbuf``. ``hf_ctl`` maps the four
end events to counters 24 to 27, reads CONFIG bit 24 from
``HF_CONFIG_UOP_CACHE`` and SIZES from ``HF_SIZES_VALUE``.

Registers and counters of E
~~~~~~~~~~~~~~~~~~~~~~~~~~~

CONFIG reads decode width 4, fetch bytes 16, icache 32 KiB and bit 24 clear
(loop buffer). A new register at 0x014, SIZES, present in both builds, gives
[3:0] tagged tables, [7:4] log2 of tagged entries a table, [11:8] ITTAGE
tables and [23:12] the micro-ops of the micro-op store. P reads 0x006005A8
(8 tables of 2^10 entries, 5 ITTAGE tables, 1,536 micro-ops) and E reads
0x00030094 (4 tables of 2^9 entries, no ITTAGE, 48 micro-ops). In E, CTRL[0] enables the loop buffer, and
counters 14 to 18 count the loop buffer's blocks supplied, blocks through the
icache while CTRL[0] is set, captures completed, bodies discarded and
micro-ops supplied. Counters 24 to 27 exist in E only and count ends of
supply by cause: mismatch, redirect, predictor flush, discard.

Timing
~~~~~~

The loop buffer does not meet the clock when it is synthesized alone
(Synthesis document, Loop buffer of build E). Its IF0 lookup compares one
record chosen by a registered index, so no path to ``lk_hit`` searches the
records. The exception is the cycle of a conversion in IF1 or of a rejoin,
in which the search of the override's target, from the override registers
and the records, selects the record compared. The select of a rejoin also
waits for the flag of several records at the target and for
``rejoin_valid``, which comes from registers. The select of a conversion
waits for the fetch broadcast through the drop of a failed trial
(``uc_lk_convert``). The search of the record starts for ``lk_target`` after a miss
runs beside that compare and ends at the register of ``e``. The capture
side takes the block leaving D1 from the decode registers. The backend
redirect and commit ports are registered before their compare with the
newest pointer, and a miss is registered before it empties the body, so
the gate that these add to ``lk_hit`` starts from flops. The hold is a
register as well. The FTQ distance of the outer candidate is formed in C
from the registered lane pointers, beside the overflow checks, and the
compare of ``lk_ptr`` with the candidate's pointer at IF0 drives only the
candidate's valid bit.

The IF0 issue and the drop broadcast are known late in the cycle, after
the lookup of ``hf_lbuf`` and the issue decision of ``hf_fetch_issue`` and
after the redirect merge, so no rule of C waits for them. Within the rules
the redirect of the C cycle only decides whether an overflow sets the
overflow tail. It names a lane when it points at the lane's block or an
older one. A D1 group holds at most two blocks, so a redirect names both,
only the second or neither, and it is given by two bits, one per block. The
rules are formed from flops for four cases: a cycle without an issue with
``lk_issue_lb`` and without a redirect, the same cycle with a redirect that
names both blocks, the same cycle with one that names only the second
block, and a cycle with such an issue. In the case with an issue every
trigger is refused by the supply rule, and because that issue needs
``lk_hit`` the body is captured, the hold is clear and no emptying is under
way. The two redirect bits select among the first three outcomes and
``lk_issue_lb`` then selects at the registers. The redirect checks at the
end of the cycle (a capture named by the redirect, the drop of the
overflowing lane) act on the selected outcome as before.

The case with an issue appends nothing and starts, completes, overflows or
empties no capture. A select by ``lk_issue_lb`` is therefore needed only for
the state, the overflow tail, the hold, the outer candidate and the around
flag. The other body registers, the slot writes and the writes of records 0
and 1 take the case without an issue with ``lk_issue_lb`` in their enables.
Those two are the only records that the block after a trigger in the same
group can write. The slot rows and data are loaded from every valid lane in
C, because the lanes of a cycle lie in different banks, and only the bank
enables follow the appends.

The candidate and the pointer of the last loop-buffer block issued take the
issue one cycle later, with the same outcome. The candidate loads as if the
cycle had no issue and counts as clear in the cycle after an issue, because
no trigger reaches the overlap rule in a cycle with ``lk_issue_lb``. The
issue and its ``lk_ptr`` are registered apart and stand for the pointer in
the next cycle, and the pointer register takes the lane and redirect
updates from that combined value. The two blocks of a D1 group are still
examined one after the other, from flops.

Redirect timeline of E
~~~~~~~~~~~~~~~~~~~~~~

Stages are those of P. The first correct micro-op reaches rename in the
same cycle as in P on an icache hit, and a loop-buffer hit is counted as a
micro-op cache hit. ``make test-top`` prints both figures for E beside the
targets of P.
