Build E
=======

Build E is the front end of the efficiency core: four-wide, with 16-byte
fetch windows, a 32 KiB icache, four tagged tables, no ITTAGE and a 48
micro-op loop buffer in place of the micro-op cache. It is built from the
same RTL as build P. Its RTL, its file list and its tests are not written
yet, except for the transaction-level predictor models, which run with E's
sizes in ``make test-pred-models``. This document fixes the sizes, the index
rules and the loop buffer, and was read by a reviewer with no part in it
(design review cases T14 to T17, all applied below).

Build selection
---------------

``rtl/include/hf_defs.vh`` will select every size from one macro,
``HF_BUILD_E``, which ``rtl/hf_ifu_e.f`` defines and ``rtl/hf_ifu_p.f`` does
not. No unit exists in two copies. Units whose
structure differs between the builds (no ITTAGE, loop buffer in place of the
micro-op cache) will be selected by a generate block on a size macro, not by a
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
BTB set            ``a[13:4] ^ {a[3:1], 7'b0}``
Bimodal row        ``b[11:0]``
Row of ``Ti``      ``b[7:0] ^ b[15:8] ^ fold(Li, 8) ^ p8(i)``, where
                   ``p8 = p[7:0] ^ p[15:8]`` of the path history with bits at and
                   above ``min(Li, 16)`` cleared
Tag of ``Ti``      as in P, with E's ``Li`` and ``Wi``
Row of ``S0``      ``b[6:0] ^ b[13:7]``
Row of ``Sj``      ``b[6:0] ^ b[13:7] ^ Fj[6:0] ^ {6'b0, Fj[7]}``, with the 8-bit
                   index folds of ``T1`` to ``T3`` (4, 13 and 40 branches)
=================  ===============================================================

A window of E holds at most eight instructions, so a block never needs more than one delivery group of
eight micro-ops and two groups of four at rename.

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
               without ``pc``, ``ftq`` and ``pred_taken``, and its window parcel)
Block records  Up to 16 records in flops: start address (bits 47:1), skip flag,
               end parcel, taken flag, target, dangle flag, the mask of parcels
               at which a control transfer ends, the end of the first ``JAL`` or
               ``CALL``, first slot and micro-op count
Body state     Record count, expected record index, state (empty, capturing,
               captured), and the context of the capture (privilege, translation
               mode, ASID)
=============  ==================================================================

Capture
~~~~~~~

Blocks leave the decoders in FTQ order. The loop buffer watches the block
that leaves D1 with its last micro-op.

* A trigger is a block that is not a loop-buffer block, whose final exit is
  a predicted-taken conditional branch or ``JAL`` (not a call, return or
  indirect jump) whose target is at or below the exit instruction's
  address. The trigger's target is the loop head and its exit is the loop
  tail.
* A trigger in state empty or captured, while the loop buffer is not
  supplying, starts a capture unless its tail equals the tail of the last
  capture that overflowed. The old body is discarded.
* In state capturing, every block that leaves the decoders is appended, the
  first of them only if it starts at the head. A block that is appended and
  ends at the tail, taken to the head, completes the body (state captured).
  Calls and returns inside the body are appended like any other block.
* A capture is abandoned (state empty) when the next block does not start at
  the head, when the body would exceed 48 micro-ops or 16 blocks (its tail is
  then kept as the overflow tail), when a block contains a fault micro-op,
  when a redirect names or discards a block of the capture before it
  completes, and on every event that discards the body (below).

Supply
~~~~~~

In state captured the loop buffer expects record ``e``, which is record 0
when the body completes and after every end of supply.

* IF0 looks the block up: a hit needs the block's start address and skip to
  equal record ``e`` and its current FTQ end, taken flag and target to equal
  the record's. A hit is a loop-buffer block. It issues into IF1 with the
  ITLB, the icache arrays, predecode and the decoders idle, and ``e``
  advances, wrapping to 0 after the last record. A miss goes through the
  icache and sets ``e`` to 0. The lookup takes the fetch head from the
  registered FTQ read of the fetch pipeline, so it starts from flops.
* The fetch-buffer entry of a loop-buffer block keeps its record index. A
  block issued again from the fetch buffer (behind a delivery-stage head
  that waits, or after a replay) reads that record, is not looked up
  against ``e`` and does not move ``e``.
* IF1 reads the record's slots. IF2 has no tag to check.
* The delivery stage delivers the block as a micro-op cache block once it is
  final, with the same checks. A block whose final end, direction or target
  differs from the record fails, goes through the icache as a failed
  micro-op cache block does, and ends supply.
* On delivery the record's first two control transfers are written into the
  block's FTQ entry, as predecode would.

Supply ends (``e`` = 0, the body is kept) on a mismatch at IF0 or in the
delivery stage, on every redirect (backend, early, delivery-stage or
override, whether or not it discards a loop-buffer block), and on a
predictor flush. The body is discarded (state empty) on acceptance of
``fence.i`` or ``sfence.vma``, on a change of ``satp`` MODE or ASID or of
``priv``, and on clearing CTRL[0]. No block is lost, duplicated or
reordered at an end of supply, because every loop-buffer block is a
micro-op cache block to fetch and to the delivery stage, and those rules
already hold for them.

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

The loop buffer follows the timing budget. Its IF0 lookup compares one
record chosen by a registered index, so no path searches the records. The
capture side takes the block leaving D1 from the decode registers.

Redirect timeline of E
~~~~~~~~~~~~~~~~~~~~~~

Stages are those of P. The first correct micro-op reaches rename in the
same cycle as in P on an icache hit, and a loop-buffer hit is counted as a
micro-op cache hit. ``make test-top`` prints both figures for E beside the
targets of P.
